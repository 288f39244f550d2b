// Assertions on blw_ram_2p

module blw_ram_2p_chk #(
    parameter int unsigned Depth      = 64,
    parameter int unsigned Width      = 32,
    parameter bit          WritebackB = 1'b0
) (
    input logic                     clk_i,
    input logic                     a_req_i,
    input logic                     a_we_i,
    input logic [$clog2(Depth)-1:0] a_addr_i,
    input logic                     b_req_i,
    input logic                     b_we_i,
    input logic [$clog2(Depth)-1:0] b_addr_i
);

  // Known controls
  a_a_addr_known :
  assert property (@(posedge clk_i) a_req_i |-> !$isunknown({a_we_i, a_addr_i}))
  else $error("%m: unknown address or write enable on port a");

  a_b_addr_known :
  assert property (@(posedge clk_i) b_req_i |-> !$isunknown({b_we_i, b_addr_i}))
  else $error("%m: unknown address or write enable on port b");

  a_a_addr_range :
  assert property (@(posedge clk_i) a_req_i |-> int'(a_addr_i) < Depth)
  else $error("%m: port a address %0d beyond depth", a_addr_i);

  a_b_addr_range :
  assert property (@(posedge clk_i) b_req_i |-> int'(b_addr_i) < Depth)
  else $error("%m: port b address %0d beyond depth", b_addr_i);

  // The macro has no collision logic, so a write must never meet another access
  a_no_collision :
  assert property (@(posedge clk_i) a_req_i && b_req_i && (a_we_i || b_we_i) |-> a_addr_i != b_addr_i)
  else $error("%m: ports a and b access address %0d together with a write", a_addr_i);

  // With WritebackB, port b writes back a word that it read two cycles
  // earlier. A port a write in either of those cycles makes that word newer,
  // so it must have cancelled the write-back.
  if (WritebackB) begin : g_writeback
    logic                     a_write_q1;
    logic                     a_write_q2;
    logic [$clog2(Depth)-1:0] a_addr_q1;
    logic [$clog2(Depth)-1:0] a_addr_q2;

    always_ff @(posedge clk_i) begin
      a_write_q1 <= (a_req_i === 1'b1) && (a_we_i === 1'b1);
      a_write_q2 <= a_write_q1;
      a_addr_q1  <= a_addr_i;
      a_addr_q2  <= a_addr_q1;
    end

    a_no_stale_writeback :
    assert property (@(posedge clk_i) b_req_i && b_we_i |->
        !((a_write_q1 === 1'b1) && a_addr_q1 == b_addr_i)
        && !((a_write_q2 === 1'b1) && a_addr_q2 == b_addr_i))
    else $error("%m: port b writes back word %0d after port a wrote it", b_addr_i);
  end

  logic unused_width;
  assign unused_width = (Width == 0);

endmodule

bind blw_ram_2p blw_ram_2p_chk #(
    .Depth     (Depth),
    .Width     (Width),
    .WritebackB(WritebackB)
) u_blw_ram_2p_chk (
    .clk_i   (clk_i),
    .a_req_i (a_req_i),
    .a_we_i  (a_we_i),
    .a_addr_i(a_addr_i),
    .b_req_i (b_req_i),
    .b_we_i  (b_we_i),
    .b_addr_i(b_addr_i)
);
