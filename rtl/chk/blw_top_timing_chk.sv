// Slot budget at the top level: sample in the history RAM before the compute tick,
// list complete before its playout boundary

module blw_top_timing_chk
  import blw_pkg::*;
#(
    // Cycles of MAC hold in one pass that the budget absorbs. Scrub write-backs hold
    // the MAC for one cycle each, and a longer hold is a forced late pass.
    parameter int unsigned HoldAllowance = 32
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [SlotPhaseW-1:0] slot_phase_i,
    input logic                  compute_tick_i,
    input logic                  playout_tick_i,
    input logic                  sample_valid_i,
    input logic                  tree_busy_i,
    input logic                  pass_busy_i,
    input logic                  hold_i,
    input logic                  list_done_i
);

  logic                  after_tick_q;
  logic                  in_pass_q;
  int unsigned           held_q;
  int unsigned           pass_cycles_q;
  int unsigned           worst_done;
  int unsigned           worst_tree;
  int unsigned           passes;
  logic                  tree_busy_q;

  // Pass from the tick that started it to the list's done
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      after_tick_q <= 1'b0;
      in_pass_q <= 1'b0;
      held_q <= 0;
      pass_cycles_q <= 0;
      tree_busy_q <= 1'b0;
    end else begin
      after_tick_q <= compute_tick_i;
      tree_busy_q <= tree_busy_i;
      if (after_tick_q && pass_busy_i) begin
        in_pass_q <= 1'b1;
        held_q <= 0;
        pass_cycles_q <= 1;
      end else if (in_pass_q) begin
        pass_cycles_q <= pass_cycles_q + 1;
        if (hold_i) begin
          held_q <= held_q + 1;
        end
        if (list_done_i) begin
          in_pass_q <= 1'b0;
        end
      end
    end
  end

  // Latest phases seen, printed at the end of the run
  initial begin
    worst_done = 0;
    worst_tree = 0;
    passes = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (in_pass_q && list_done_i && held_q <= HoldAllowance) begin
        passes <= passes + 1;
        if (int'(slot_phase_i) > worst_done) begin
          worst_done <= int'(slot_phase_i);
        end
      end
      if (tree_busy_q && !tree_busy_i && int'(slot_phase_i) > worst_tree) begin
        worst_tree <= int'(slot_phase_i);
      end
    end
  end

  final begin
    if (passes != 0) begin
      $display("slot budget: %0d passes, list done by phase %0d, tree write done by phase %0d",
               passes, worst_done, worst_tree);
    end
  end

  // The newest sample is written by all three streams before the compute tick
  tree_idle_at_tick_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) compute_tick_i |-> !tree_busy_i)
  else $error("%m: compute tick while the half-band tree still writes the newest sample");

  sample_before_tick_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample_valid_i |-> int'(slot_phase_i) < ComputePhase)
  else $error("%m: filterbank input sample at phase %0d, after the compute tick", slot_phase_i);

  // The list of a pass that started on time is complete before its boundary
  list_deadline_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      playout_tick_i |-> !in_pass_q || held_q > HoldAllowance)
  else $error("%m: list not complete at its playout boundary, %0d cycles into the pass", pass_cycles_q);


  // A boundary that meets a pass still running, as a held pass gives
  late_list_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) playout_tick_i && in_pass_q);

endmodule

bind blw_top blw_top_timing_chk u_top_timing_chk (
    .clk_i(clk_i),
    .rst_ni(dp_rst_n),
    .slot_phase_i(tick.slot_phase),
    .compute_tick_i(tick.compute_tick),
    .playout_tick_i(tick.playout_tick),
    .sample_valid_i(agc_out.valid),
    .tree_busy_i(u_filterbank.tree_busy),
    .pass_busy_i(pass_busy),
    .hold_i(u_filterbank.hold),
    .list_done_i(pulse_list.done && pulse_list.ready)
);
