// PDM receiver strobes and clock pin

module blw_pdm_rx_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic pdm_clk_i,
    input logic pdm_clk_o,
    input logic front_valid_o,
    input logic rear_valid_o
);

  localparam int unsigned PdmDiv = blw_pkg::PdmDiv;

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(front_valid_o && rear_valid_o));
  // Strobes alternate at least half a period less one cycle apart. A binaural follower
  // holds or skips single slot phases and holds whole steps, so the exact spacing is left
  // to the timebase checker.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    front_valid_o |=> !rear_valid_o [* (PdmDiv / 2 - 2)]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rear_valid_o |=> !front_valid_o [* (PdmDiv / 2 - 2)]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    front_valid_o |=> (!front_valid_o until rear_valid_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rear_valid_o |=> (!rear_valid_o until front_valid_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni |=> pdm_clk_o == $past(pdm_clk_i));

endmodule

bind blw_pdm_rx blw_pdm_rx_chk u_blw_pdm_rx_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pdm_clk_i    (pdm_clk_i),
    .pdm_clk_o    (pdm_clk_o),
    .front_valid_o(front_valid_o),
    .rear_valid_o (rear_valid_o)
);
