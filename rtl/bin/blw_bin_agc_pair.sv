// Binaural AGC pairing
//
// Both sides keep their own attenuations and the far side's, indexed by the shared
// count of the sample's slot, in two small tables. At every slot tick we look up the
// pair of the sample K slots back and hand the AGC the larger of the two, each
// rounded through the link code so that both sides compare exactly the same values.

module blw_bin_agc_pair
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    slot_tick_i,
    input  logic [   BinIndexW-1:0] shared_low_i,
    input  logic                    pair_enable_i,
    // Own attenuation, once per sample
    input  logic                    own_valid_i,
    input  logic [   AgcAttenW-1:0] own_atten_i,
    output logic [   BinAttenW-1:0] own_code_o,
    // Far attenuation from a good frame, for the sample of its count minus one
    input  logic                    remote_valid_i,
    input  logic [BinCountLowW-1:0] remote_count_i,
    input  logic [   BinAttenW-1:0] remote_code_i,
    // To the AGC, changed at the slot tick only
    output logic [   BinIndexW-1:0] sample_index_o,
    output logic                    link_active_o,
    output logic [   AgcAttenW-1:0] linked_atten_o,
    output logic [   AgcAttenW-1:0] remote_atten_o
);

  localparam int unsigned Entries = 1 << BinIndexW;

  logic [Entries-1:0][BinAttenW-1:0] own_table_q;
  logic [Entries-1:0]                own_written_q;
  logic [Entries-1:0][BinAttenW-1:0] remote_table_q;
  logic [Entries-1:0]                remote_written_q;
  logic [BinAttenW-1:0]              own_code_q;

  logic [BinIndexW-1:0]              own_index;
  logic [BinIndexW-1:0]              remote_index;
  logic [BinIndexW-1:0]              pair_index;
  logic                              pair_complete;
  logic [BinAttenW-1:0]              own_pair;
  logic [BinAttenW-1:0]              remote_pair;
  logic [BinAttenW-1:0]              larger;

  logic [BinIndexW-1:0]              sample_index_q;
  logic                              link_active_q;
  logic [AgcAttenW-1:0]              linked_atten_q;
  logic [AgcAttenW-1:0]              remote_atten_q;

  // In the tick cycle the shared count still names the slot that ends, so the slot
  // that starts is one later and its pair K before that.
  assign own_index = shared_low_i;
  assign remote_index = remote_count_i[BinIndexW-1:0] - 1'b1;
  assign pair_index = shared_low_i + 1'b1 - BinIndexW'(BinAgcPairDelay);

  assign own_pair = own_table_q[pair_index];
  assign remote_pair = remote_table_q[pair_index];
  assign pair_complete = own_written_q[pair_index] && remote_written_q[pair_index];
  assign larger = (remote_pair > own_pair) ? remote_pair : own_pair;

  // Tables. An entry counts as written only until it has been paired, so a frame that
  // never arrived cannot pair a value sixteen slots old.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      own_table_q <= '0;
      own_written_q <= '0;
      remote_table_q <= '0;
      remote_written_q <= '0;
      own_code_q <= '0;
    end else begin
      if (slot_tick_i) begin
        own_written_q[pair_index] <= 1'b0;
        remote_written_q[pair_index] <= 1'b0;
      end
      if (own_valid_i) begin
        own_code_q <= bin_atten_encode(own_atten_i);
        own_table_q[own_index] <= bin_atten_encode(own_atten_i);
        own_written_q[own_index] <= 1'b1;
      end
      if (remote_valid_i) begin
        remote_table_q[remote_index] <= remote_code_i;
        remote_written_q[remote_index] <= 1'b1;
      end
    end
  end

  // AGC side
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sample_index_q <= '0;
      link_active_q <= 1'b0;
      linked_atten_q <= '0;
      remote_atten_q <= '0;
    end else if (slot_tick_i) begin
      sample_index_q <= pair_index;
      link_active_q <= pair_enable_i && pair_complete;
      if (pair_enable_i && pair_complete) begin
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
