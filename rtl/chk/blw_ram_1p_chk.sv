// Assertions on blw_ram_1p

module blw_ram_1p_chk #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32
) (
    input logic                     clk_i,
    input logic                     req_i,
    input logic                     we_i,
    input logic [$clog2(Depth)-1:0] addr_i
);

  // The wrapper has no reset, so an unknown request before the user leaves reset passes vacuously
  a_addr_known :
  assert property (@(posedge clk_i) req_i |-> !$isunknown(addr_i))
  else $error("%m: unknown address on a request");

  a_we_known :
  assert property (@(posedge clk_i) req_i |-> !$isunknown(we_i))
  else $error("%m: unknown write enable on a request");

  a_addr_range :
  assert property (@(posedge clk_i) req_i |-> int'(addr_i) < Depth)
  else $error("%m: address %0d beyond depth %0d", addr_i, Depth);

  logic unused_width;
  assign unused_width = (Width == 0);

endmodule

bind blw_ram_1p blw_ram_1p_chk #(
    .Depth(Depth),
    .Width(Width)
) u_blw_ram_1p_chk (
    .clk_i (clk_i),
    .req_i (req_i),
    .we_i  (we_i),
    .addr_i(addr_i)
);
