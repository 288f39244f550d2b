// Map checker start, busy and verdict

module blw_map_checker_chk
  import blw_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       start_i,
    input map_image_t image_i,
    input logic       busy_o,
    input logic       done_o
);

  // The staging bank must hold still while it is checked
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o && !done_o |=> $stable(image_i));

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> busy_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i && !busy_o |=> busy_o);

endmodule

bind blw_map_checker blw_map_checker_chk u_blw_map_checker_chk (.*);
