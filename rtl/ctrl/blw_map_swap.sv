// Bank roles and the pending swap.
// A passing commit marks the staging bank pending. The compute side takes it on the
// next compute tick and the playout side on the playout boundary that follows, so the
// list already playing finishes under its own map. With no map in use both sides switch
// together on the compute tick. A timed commit holds the compute tick off until its
// slot comes, and a cancelled one drops the pending swap before the compute side moves.

module blw_map_swap (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic compute_tick_i,
    input  logic playout_tick_i,
    input  logic commit_pass_i,
    input  logic swap_allow_i,
    input  logic cancel_i,
    output logic staging_bank_o,
    output logic compute_bank_o,
    output logic playout_bank_o,
    output logic compute_valid_o,
    output logic playout_valid_o,
    output logic swap_pending_o,
    output logic compute_switch_o,
    output logic playout_switch_o
);

  logic compute_bank_q;
  logic playout_bank_q;
  logic compute_valid_q;
  logic playout_valid_q;
  logic pending_q;
  logic playout_wait_q;
  logic compute_switch;
  logic playout_switch;

  assign compute_switch = compute_tick_i && pending_q && !playout_wait_q && swap_allow_i;
  assign playout_switch = (playout_tick_i && playout_wait_q) ||
      (compute_switch && !compute_valid_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      compute_bank_q  <= 1'b0;
      playout_bank_q  <= 1'b0;
      compute_valid_q <= 1'b0;
      playout_valid_q <= 1'b0;
      pending_q       <= 1'b0;
      playout_wait_q  <= 1'b0;
    end else begin
      if (commit_pass_i) begin
        pending_q <= 1'b1;
      end else if (cancel_i) begin
        pending_q <= 1'b0;
      end

      if (compute_switch) begin
        compute_bank_q  <= !compute_bank_q;
        compute_valid_q <= 1'b1;
        if (compute_valid_q) begin
          playout_wait_q <= 1'b1;
        end else begin
          // No map was in use, so nothing is playing and both sides move now
          playout_bank_q  <= !compute_bank_q;
          playout_valid_q <= 1'b1;
          pending_q       <= 1'b0;
        end
      end

      if (playout_tick_i && playout_wait_q) begin
        playout_bank_q  <= compute_bank_q;
        playout_valid_q <= 1'b1;
        playout_wait_q  <= 1'b0;
        pending_q       <= 1'b0;
      end
    end
  end

  assign staging_bank_o   = !compute_bank_q;
  assign compute_bank_o   = compute_bank_q;
  assign playout_bank_o   = playout_bank_q;
  assign compute_valid_o  = compute_valid_q;
  assign playout_valid_o  = playout_valid_q;
  assign swap_pending_o   = pending_q;
  assign compute_switch_o = compute_switch;
  assign playout_switch_o = playout_switch;

endmodule
