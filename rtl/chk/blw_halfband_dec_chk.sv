// Half-band sequencer: every input taken, bounded busy time

module blw_halfband_dec_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic compute_i,
    input logic idle_i,
    input logic valid_o
);

  localparam int unsigned MaxBusy = blw_coef_pkg::DecHb1Taps + blw_coef_pkg::DecHb2Taps + 16;

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> idle_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && compute_i |=> ##[0:MaxBusy] idle_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !compute_i |=> idle_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |=> !valid_o);

endmodule

bind blw_halfband_dec blw_halfband_dec_chk u_blw_halfband_dec_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (valid_i),
    .compute_i(compute_i),
    .idle_i   (state_q == StIdle),
    .valid_o  (valid_o)
);
