// AGC pairing: outputs held over the slot, one frame per slot, the linked value bound

module blw_bin_agc_pair_chk
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 enable_i,
    input logic                 slot_tick_i,
    input logic                 frame_start_i,
    input logic                 pair_i,
    input logic                 far_fresh_i,
    input logic [BinAttenW-1:0] own_pair_i,
    input logic [BinAttenW-1:0] far_code_i,
    input logic [BinIndexW-1:0] sample_index_i,
    input logic                 link_active_i,
    input logic [AgcAttenW-1:0] linked_atten_i,
    input logic [AgcAttenW-1:0] remote_atten_i
);

  // Outputs to the AGC move only at the slot tick
  // The reset and the tick are taken through flops here, as the unit sees them, because
  // a testbench that drives the reset on the clock edge gives the sampled value too late.
  logic                 reset_seen_q;
  logic                 tick_seen_q;
  logic [BinIndexW-1:0] sample_index_q;
  logic                 link_active_q;
  logic [AgcAttenW-1:0] linked_atten_q;
  logic [AgcAttenW-1:0] remote_atten_q;

  always_ff @(posedge clk_i) begin
    reset_seen_q <= !rst_ni;
    tick_seen_q <= slot_tick_i;
    sample_index_q <= sample_index_i;
    link_active_q <= link_active_i;
    linked_atten_q <= linked_atten_i;
    remote_atten_q <= remote_atten_i;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !reset_seen_q && !tick_seen_q |-> link_active_i == link_active_q &&
      linked_atten_i == linked_atten_q && remote_atten_i == remote_atten_q &&
      sample_index_i == sample_index_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_tick_i && !enable_i ##1 !reset_seen_q |-> !link_active_i);

  // The linked value is never below either code of its pair
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_tick_i && pair_i ##1 !reset_seen_q |-> link_active_i &&
      linked_atten_i >= bin_atten_decode(
      $past(own_pair_i)
  ) && linked_atten_i >= bin_atten_decode(
      $past(far_code_i)
  ));

  // The pipe of our own frames takes one frame per slot, away from the tick
  logic frame_in_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frame_in_slot_q <= 1'b0;
    end else if (slot_tick_i) begin
      frame_in_slot_q <= 1'b0;
    end else if (frame_start_i) begin
      frame_in_slot_q <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(frame_start_i && slot_tick_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_start_i |-> !frame_in_slot_q);

  pair_start_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_tick_i && pair_i && !link_active_i);
  pair_repeated_far_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_tick_i && pair_i && !far_fresh_i);

endmodule

bind blw_bin_agc_pair blw_bin_agc_pair_chk u_blw_bin_agc_pair_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enable_i      (enable_i),
    .slot_tick_i   (slot_tick_i),
    .frame_start_i (frame_start_i),
    .pair_i        (pair),
    .far_fresh_i   (far_fresh),
    .own_pair_i    (own_pair),
    .far_code_i    (far_code),
    .sample_index_i(sample_index_o),
    .link_active_i (link_active_o),
    .linked_atten_i(linked_atten_o),
    .remote_atten_i(remote_atten_o)
);
