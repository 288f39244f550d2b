// CIC dump and output timing

module blw_cic_chk #(
    parameter int unsigned Order = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic dump_i,
    input logic valid_o
);

  // A dump must not meet a bit, or the block boundary moves by one
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_i && dump_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) dump_i |-> ##(Order+1) valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $past(dump_i, Order + 1));

endmodule

bind blw_cic blw_cic_chk #(
    .Order(Order)
) u_blw_cic_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .dump_i (dump_i),
    .valid_o(valid_o)
);
