// Poisoned lists and map bank ownership of the pulse scheduler

module blw_scheduler_formal_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic compute_tick_i,
    input logic playout_tick_i,
    input logic fault_pulse_i,
    input logic compute_valid_i,
    input logic compute_bank_i,
    input logic playout_valid_i,
    input logic playout_bank_i,
    input logic slot_stim_i
);

  // Poison and map bank of the list being filled and of the list playing
  logic compute_tick_q;
  logic fill_poisoned_q;
  logic fill_bank_q;
  logic frame_poisoned_q;
  logic frame_bank_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      compute_tick_q   <= 1'b0;
      fill_poisoned_q  <= 1'b0;
      fill_bank_q      <= 1'b0;
      frame_poisoned_q <= 1'b0;
      frame_bank_q     <= 1'b0;
    end else begin
      compute_tick_q <= compute_tick_i;
      if (compute_tick_i) begin
        fill_poisoned_q <= fault_pulse_i;
      end else if (fault_pulse_i) begin
        fill_poisoned_q <= 1'b1;
      end
      if (compute_tick_q) begin
        fill_bank_q <= compute_bank_i;
      end
      if (playout_tick_i) begin
        frame_poisoned_q <= fill_poisoned_q;
        frame_bank_q     <= fill_bank_q;
      end
    end
  end

  logic stim_poisoned;
  logic stim_bank;
  logic view_valid;
  logic view_bank;

  assign stim_poisoned = playout_tick_i ? fill_poisoned_q : frame_poisoned_q;
  assign stim_bank     = playout_tick_i ? fill_bank_q : frame_bank_q;

  // The boundary slot is checked against the compute view, which already shows the
  // playing list's map, because the playout view switches a cycle later
  assign view_valid    = playout_tick_i ? compute_valid_i : playout_valid_i;
  assign view_bank     = playout_tick_i ? compute_bank_i : playout_bank_i;

  sched_poisoned_silent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_stim_i |-> !stim_poisoned)
  else $error("%m: pulse from a poisoned list");

  sched_bank_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_stim_i |-> view_valid && view_bank == stim_bank)
  else $error("%m: pulse under map bank %0d, list computed with bank %0d", view_bank, stim_bank);

endmodule

bind blw_scheduler blw_scheduler_formal_chk u_scheduler_formal_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .compute_tick_i (tick.compute_tick),
    .playout_tick_i (tick.playout_tick),
    .fault_pulse_i  (mute.fault_pulse),
    .compute_valid_i(compute_map.valid),
    .compute_bank_i (compute_map.bank),
    .playout_valid_i(playout_map.valid),
    .playout_bank_i (playout_map.bank),
    .slot_stim_i    (slot.stim)
);
