// Binaural AGC pairing
//
// We keep our own attenuation codes and the far side's, indexed by the shared count
// of the sample's slot, in two small tables. At every slot tick we look up the pair of
// the sample K slots back and hand the AGC the larger of the two decoded codes. Both
// sides take their own attenuation through the link code, so they compare the same two
// values. A far code that never arrived is replaced by the last one received. Pairing
// waits K + 1 slots after the shared count starts or moves, so that no own code stored
// under the old count is paired.

module blw_bin_agc_pair
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    slot_tick_i,
    input  logic [   BinIndexW-1:0] shared_low_i,
    input  logic                    pair_enable_i,
    input  logic                    count_restart_i,
    // Own attenuation, once per sample
    input  logic                    own_valid_i,
    input  logic [   AgcAttenW-1:0] own_atten_i,
    output logic [   BinAttenW-1:0] own_code_o,
    // Far attenuation from a good frame, of the sample of its count minus one
    input  logic                    remote_valid_i,
    input  logic                    remote_shared_i,
    input  logic [BinCountLowW-1:0] remote_count_i,
    input  logic [   BinAttenW-1:0] remote_code_i,
    // To the AGC, changed at the slot tick only
    output logic [   BinIndexW-1:0] sample_index_o,
    output logic                    link_active_o,
    output logic [   AgcAttenW-1:0] linked_atten_o,
    output logic [   AgcAttenW-1:0] remote_atten_o
);

  localparam int unsigned Entries = 1 << BinIndexW;
  localparam int unsigned WarmW = $clog2(BinAgcPairDelay + 2);
  localparam logic [WarmW-1:0] WarmSlots = WarmW'(BinAgcPairDelay + 1);

  logic [  Entries-1:0][BinAttenW-1:0] own_table_q;
  logic [  Entries-1:0][BinAttenW-1:0] remote_table_q;
  logic [  Entries-1:0]                remote_fresh_q;
  logic [BinAttenW-1:0]                own_code_q;
  logic [BinAttenW-1:0]                last_remote_q;
  logic [BinAttenW-1:0]                own_code_d;

  logic [BinIndexW-1:0]                remote_index;
  logic [BinIndexW-1:0]                next_index;
  logic [BinIndexW-1:0]                pair_index;
  logic [BinAttenW-1:0]                own_pair;
  logic [BinAttenW-1:0]                remote_pair;
  logic [BinAttenW-1:0]                larger;

  logic [BinIndexW-1:0]                sample_index_q;
  logic                                link_active_q;
  logic [AgcAttenW-1:0]                linked_atten_q;
  logic [AgcAttenW-1:0]                remote_atten_q;
  logic [    WarmW-1:0]                warm_q;
  logic                                pair_active;

  // In the tick cycle the shared count still names the slot that ends
  assign own_code_d = bin_atten_encode(own_atten_i);
  assign remote_index = remote_count_i[BinIndexW-1:0] - 1'b1;
  assign next_index = shared_low_i + 1'b1;
  assign pair_index = next_index - BinIndexW'(BinAgcPairDelay);

  assign own_pair = own_table_q[pair_index];
  assign remote_pair = remote_fresh_q[pair_index] ? remote_table_q[pair_index] : last_remote_q;
  assign larger = (remote_pair > own_pair) ? remote_pair : own_pair;

  // A far entry is fresh from its frame until it has been paired, so a frame that never
  // arrived cannot pair a code sixteen slots old.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      own_table_q <= '0;
      remote_table_q <= '0;
      remote_fresh_q <= '0;
      own_code_q <= '0;
      last_remote_q <= '0;
    end else begin
      if (slot_tick_i) begin
        remote_fresh_q[pair_index] <= 1'b0;
      end
      if (own_valid_i) begin
        own_code_q <= own_code_d;
        own_table_q[shared_low_i] <= own_code_d;
      end
      if (remote_valid_i) begin
        remote_table_q[remote_index] <= remote_code_i;
        remote_fresh_q[remote_index] <= remote_shared_i;
        last_remote_q <= remote_code_i;
      end
    end
  end

  // Warm-up after the count starts or moves
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      warm_q <= '0;
    end else if (!pair_enable_i || count_restart_i) begin
      warm_q <= '0;
    end else if (slot_tick_i && warm_q != WarmSlots) begin
      warm_q <= warm_q + 1'b1;
    end
  end

  assign pair_active = pair_enable_i && (warm_q == WarmSlots);

  // AGC side
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sample_index_q <= '0;
      link_active_q  <= 1'b0;
      linked_atten_q <= '0;
      remote_atten_q <= '0;
    end else if (slot_tick_i) begin
      sample_index_q <= next_index;
      link_active_q  <= pair_active;
      if (pair_active) begin
        linked_atten_q <= bin_atten_decode(larger);
        remote_atten_q <= bin_atten_decode(remote_pair);
      end
    end
  end

  assign own_code_o = own_code_q;
  assign sample_index_o = sample_index_q;
  assign link_active_o = link_active_q;
  assign linked_atten_o = linked_atten_q;
  assign remote_atten_o = remote_atten_q;

endmodule
