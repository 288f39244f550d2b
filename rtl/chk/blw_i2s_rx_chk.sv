// I2S elastic buffer level and slip reporting

module blw_i2s_rx_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_i,
    input logic       pop_i,
    input logic       overflow_i,
    input logic       underflow_i,
    input logic [1:0] level_i,
    input logic       slip_o,
    input logic       slip_drop_o
);

  assert property (@(posedge clk_i) disable iff (!rst_ni) level_i <= 2'd2);
  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow_i |-> level_i == 2'd2);
  assert property (@(posedge clk_i) disable iff (!rst_ni) underflow_i |-> level_i == 2'd0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && push_i && !pop_i && !overflow_i |=> level_i == $past(
      level_i
  ) + 2'd1);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && pop_i && !push_i && !underflow_i |=> level_i == $past(
      level_i
  ) - 2'd1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) slip_o |-> overflow_i || underflow_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) slip_drop_o |-> slip_o);

endmodule

bind blw_i2s_rx blw_i2s_rx_chk u_blw_i2s_rx_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (push),
    .pop_i      (pop),
    .overflow_i (overflow),
    .underflow_i(underflow),
    .level_i    (level_q),
    .slip_o     (slip_o),
    .slip_drop_o(slip_drop_o)
);
