// Switching order and progress of the map bank roles

module blw_map_swap_formal_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic compute_tick_i,
    input logic playout_tick_i,
    input logic commit_pass_i,
    input logic swap_allow_i,
    input logic cancel_i,
    input logic compute_bank_o,
    input logic playout_bank_o,
    input logic compute_valid_o,
    input logic playout_valid_o,
    input logic swap_pending_o
);

  logic compute_bank_q;
  logic compute_valid_q;
  logic playout_bank_q;
  logic playout_valid_q;
  logic compute_moved;
  logic playout_moved;

  always_ff @(posedge clk_i) begin
    compute_bank_q  <= compute_bank_o;
    compute_valid_q <= compute_valid_o;
    playout_bank_q  <= playout_bank_o;
    playout_valid_q <= playout_valid_o;
  end

  assign compute_moved = compute_bank_o != compute_bank_q || compute_valid_o != compute_valid_q;
  assign playout_moved = playout_bank_o != playout_bank_q || playout_valid_o != playout_valid_q;

  // The compute side has taken the pending swap and the playout side has not
  logic compute_taken_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || playout_tick_i) begin
      compute_taken_q <= 1'b0;
    end else if (compute_tick_i && swap_pending_o && swap_allow_i && compute_valid_o) begin
      compute_taken_q <= 1'b1;
    end
  end

  swap_roles_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !compute_taken_q |-> compute_bank_o == playout_bank_o && compute_valid_o == playout_valid_o)
  else $error("%m: sides on different banks with no swap in progress");

  swap_compute_at_tick_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) compute_moved |-> $past(
      compute_tick_i && swap_pending_o && swap_allow_i
  ))
  else $error("%m: compute side switched outside a compute tick");

  swap_playout_at_tick_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) playout_moved |-> ($past(
      playout_tick_i && compute_valid_o
  ) && $past(
      compute_bank_o
  ) == playout_bank_o) || $past(
      compute_tick_i && !compute_valid_o
  ))
  else $error("%m: playout side switched outside a playout tick or ahead of the compute side");

  swap_playout_follows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      playout_moved |-> playout_bank_o == compute_bank_o && playout_valid_o == compute_valid_o)
  else $error("%m: playout side switched to a bank the compute side does not use");

  swap_pending_set_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_pass_i |=> swap_pending_o)
  else $error("%m: passing commit left no swap pending");

  swap_compute_progress_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      compute_tick_i && swap_pending_o && swap_allow_i && !compute_taken_q |=> compute_moved)
  else $error("%m: compute side missed a pending swap");

  swap_cancel_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cancel_i |-> !compute_taken_q ##1 !swap_pending_o && !compute_moved)
  else $error("%m: a cancelled swap stayed pending or moved a bank");

  swap_playout_progress_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      playout_tick_i && compute_taken_q |=> !swap_pending_o && playout_moved)
  else $error("%m: playout side missed the swap at the boundary");

endmodule

bind blw_map_swap blw_map_swap_formal_chk u_map_swap_formal_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .compute_tick_i (compute_tick_i),
    .playout_tick_i (playout_tick_i),
    .commit_pass_i  (commit_pass_i),
    .swap_allow_i   (swap_allow_i),
    .cancel_i       (cancel_i),
    .compute_bank_o (compute_bank_o),
    .playout_bank_o (playout_bank_o),
    .compute_valid_o(compute_valid_o),
    .playout_valid_o(playout_valid_o),
    .swap_pending_o (swap_pending_o)
);
