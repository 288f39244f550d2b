// Binaural AGC pairing
//
// We keep our own last K - 1 frames (code, count and linking state) in a short pipe,
// and the far frames in a 16-entry table indexed by their count. At every slot tick we
// take our frame of K - 1 slots back and the far frame of the same count, and pair the
// slot's sample when both say locked with linking on, giving the AGC the larger of the
// two decoded codes. Both sides decide from the same two frames, so they pair the same
// samples even if a count moves meanwhile. A far frame that never arrived is replaced
// by the far value that the previous tick used.

module blw_bin_agc_pair
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    enable_i,
    input  logic                    slot_tick_i,
    input  logic [   BinIndexW-1:0] shared_low_i,
    // Own attenuation, once per sample
    input  logic                    own_valid_i,
    input  logic [   AgcAttenW-1:0] own_atten_i,
    output logic [   BinAttenW-1:0] own_code_o,
    // Our frame as the transmitter takes it
    input  logic                    frame_start_i,
    input  logic [BinCountLowW-1:0] frame_count_i,
    input  logic                    frame_linked_i,
    // Far frame, good, of the sample of its count minus one
    input  logic                    remote_valid_i,
    input  logic                    remote_linked_i,
    input  logic [BinCountLowW-1:0] remote_count_i,
    input  logic [   BinAttenW-1:0] remote_code_i,
    // To the AGC, changed at the slot tick only
    output logic [   BinIndexW-1:0] sample_index_o,
    output logic                    link_active_o,
    output logic [   AgcAttenW-1:0] linked_atten_o,
    output logic [   AgcAttenW-1:0] remote_atten_o
);

  localparam int unsigned Entries = 1 << BinCountLowW;
  localparam int unsigned OwnDepth = BinAgcPairDelay - 1;

  logic [    OwnDepth-1:0][   BinAttenW-1:0] own_code_q;
  logic [    OwnDepth-1:0][BinCountLowW-1:0] own_count_q;
  logic [    OwnDepth-1:0]                   own_sent_q;
  logic [    OwnDepth-1:0]                   own_linked_q;
  logic [     Entries-1:0][   BinAttenW-1:0] remote_table_q;
  logic [     Entries-1:0]                   remote_linked_q;
  logic [     Entries-1:0]                   remote_fresh_q;
  logic [   BinAttenW-1:0]                   next_code_q;
  logic [   BinAttenW-1:0]                   far_code_q;
  logic                                      far_linked_q;

  logic [BinCountLowW-1:0]                   remote_index;
  logic [BinCountLowW-1:0]                   stale_index;
  logic [BinCountLowW-1:0]                   pair_index;
  logic [   BinAttenW-1:0]                   own_pair;
  logic                                      own_sent;
  logic                                      own_linked;
  logic                                      remote_late;
  logic                                      far_fresh;
  logic [   BinAttenW-1:0]                   far_code;
  logic                                      far_linked;
  logic                                      pair;
  logic [   BinAttenW-1:0]                   larger;

  logic [   BinIndexW-1:0]                   sample_index_q;
  logic                                      link_active_q;
  logic [   AgcAttenW-1:0]                   linked_atten_q;
  logic [   AgcAttenW-1:0]                   remote_atten_q;

  // Our frame of K - 1 slots back and the far entry of its count
  assign own_pair = own_code_q[OwnDepth-1];
  assign own_sent = own_sent_q[OwnDepth-1];
  assign own_linked = own_linked_q[OwnDepth-1];
  assign pair_index = own_count_q[OwnDepth-1] - 1'b1;
  assign remote_index = remote_count_i - 1'b1;
  assign stale_index = remote_index + BinCountLowW'(Entries / 2);

  // A far frame decided in the tick that reads its entry is too late for this pairing.
  // It is stored but not marked fresh, so it cannot be paired sixteen slots later.
  assign remote_late = slot_tick_i && own_sent && (remote_index == pair_index);

  assign far_fresh = remote_fresh_q[pair_index];
  assign far_code = far_fresh ? remote_table_q[pair_index] : far_code_q;
  assign far_linked = far_fresh ? remote_linked_q[pair_index] : far_linked_q;
  assign pair = enable_i && own_sent && own_linked && far_linked;
  assign larger = (far_code > own_pair) ? far_code : own_pair;

  // Own code, as it goes into our next frame
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_code_q <= '0;
    end else if (own_valid_i) begin
      next_code_q <= bin_atten_encode(own_atten_i);
    end
  end

  // Own frames. The tick uses the oldest one up, so a slot without a frame start cannot
  // pair the same frame twice, and without a frame of ours no far entry is read.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      own_code_q   <= '0;
      own_count_q  <= '0;
      own_sent_q   <= '0;
      own_linked_q <= '0;
    end else if (!enable_i) begin
      own_sent_q <= '0;
    end else if (frame_start_i) begin
      own_code_q   <= {own_code_q[OwnDepth-2:0], next_code_q};
      own_count_q  <= {own_count_q[OwnDepth-2:0], frame_count_i};
      own_sent_q   <= {own_sent_q[OwnDepth-2:0], 1'b1};
      own_linked_q <= {own_linked_q[OwnDepth-2:0], frame_linked_i};
    end else if (slot_tick_i) begin
      own_sent_q[OwnDepth-1] <= 1'b0;
    end
  end

  // Far frames. Every entry is paired once, so an entry that no frame refreshed counts
  // as missing sixteen slots later. A far frame also retires the entry eight counts back,
  // which was due long ago, because one that our moved count skipped is never read.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      remote_table_q  <= '0;
      remote_linked_q <= '0;
      remote_fresh_q  <= '0;
    end else if (!enable_i) begin
      remote_fresh_q <= '0;
    end else begin
      if (slot_tick_i && own_sent) begin
        remote_fresh_q[pair_index] <= 1'b0;
      end
      if (remote_valid_i) begin
        remote_fresh_q[stale_index]   <= 1'b0;
        remote_table_q[remote_index]  <= remote_code_i;
        remote_linked_q[remote_index] <= remote_linked_i;
        remote_fresh_q[remote_index]  <= !remote_late;
      end
    end
  end

  // Far value of the last pairing, repeated for a missing frame
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      far_code_q   <= '0;
      far_linked_q <= 1'b0;
    end else if (!enable_i) begin
      far_code_q   <= '0;
      far_linked_q <= 1'b0;
    end else if (slot_tick_i && own_sent) begin
      far_code_q   <= far_code;
      far_linked_q <= far_linked;
    end
  end

  // AGC side. In the tick cycle the shared count still names the slot that ends.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sample_index_q <= '0;
      link_active_q  <= 1'b0;
      linked_atten_q <= '0;
      remote_atten_q <= '0;
    end else if (slot_tick_i) begin
      sample_index_q <= shared_low_i + 1'b1;
      link_active_q  <= pair;
      if (own_sent) begin
        remote_atten_q <= bin_atten_decode(far_code);
      end
      if (pair) begin
        linked_atten_q <= bin_atten_decode(larger);
      end
    end
  end

  assign own_code_o = next_code_q;
  assign sample_index_o = sample_index_q;
  assign link_active_o = link_active_q;
  assign linked_atten_o = linked_atten_q;
  assign remote_atten_o = remote_atten_q;

endmodule
