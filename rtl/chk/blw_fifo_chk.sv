// Assertions on blw_fifo

module blw_fifo_chk #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       push_i,
    input logic                       pop_i,
    input logic                       full_o,
    input logic                       empty_o,
    input logic [$clog2(Depth+1)-1:0] level_o
);

  // Use
  a_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && full_o |-> pop_i)
  else $error("%m: push into a full FIFO without a pop");

  a_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_i && empty_o))
  else $error("%m: pop from an empty FIFO");

  // Level
  a_level_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(level_o) <= Depth)
  else $error("%m: level %0d above depth", level_o);

  a_full_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o == (int'(level_o) == Depth))
  else $error("%m: full flag disagrees with level");

  a_empty_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o == (level_o == 0))
  else $error("%m: empty flag disagrees with level");

  a_level_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> level_o == $past(
      level_o
  ) + $past(
      push_i
  ) - $past(
      pop_i
  ))
  else $error("%m: level does not follow push and pop");

  logic unused_width;
  assign unused_width = (Width == 0);

endmodule

bind blw_fifo blw_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_blw_fifo_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .pop_i  (pop_i),
    .full_o (full_o),
    .empty_o(empty_o),
    .level_o(level_o)
);
