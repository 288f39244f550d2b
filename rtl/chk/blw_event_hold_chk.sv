// Event place: hold until taken, and every event kept or counted

module blw_event_hold_chk #(
    parameter int unsigned ArgW   = 24,
    parameter int unsigned CountW = 3
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [CountW-1:0] raise_count_i,
    input logic [  ArgW-1:0] arg_i,
    input logic              take_i,
    input logic              held_o,
    input logic [  ArgW-1:0] arg_o,
    input logic [CountW-1:0] lost_o
);

  // Only a held event can be taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> held_o);

  // A held event stays, unchanged, until it is taken. The sampled reset is part of each
  // start condition below, because the simulator starts an attempt in the cycle in which
  // a one-cycle reset pulse ends, and the place is empty after it.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && held_o && !take_i |=> !rst_ni || (held_o && $stable(
      arg_o
  )));

  // A new event takes a free place, and every other one is counted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && raise_count_i != '0 && (!held_o || take_i) |=> !rst_ni ||
      (held_o && arg_o == $past(
      arg_i
  )));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lost_o == raise_count_i - CountW'(raise_count_i != '0 && (!held_o || take_i)));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && raise_count_i == '0 && take_i |=> !rst_ni || !held_o);

endmodule

bind blw_event_hold blw_event_hold_chk #(
    .ArgW  (ArgW),
    .CountW(CountW)
) u_blw_event_hold_chk (.*);
