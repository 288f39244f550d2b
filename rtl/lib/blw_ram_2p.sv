// Two-port RAM, flops up to 4096 bits and an SG13G2 macro above

module blw_ram_2p #(
    parameter int unsigned Depth      = 64,
    parameter int unsigned Width      = 32,
    // Port b writes only scrub write-backs of words it read two cycles earlier
    parameter bit          WritebackB = 1'b0
) (
    input  logic                     clk_i,
    input  logic                     a_req_i,
    input  logic                     a_we_i,
    input  logic [$clog2(Depth)-1:0] a_addr_i,
    input  logic [        Width-1:0] a_wdata_i,
    output logic [        Width-1:0] a_rdata_o,
    input  logic                     b_req_i,
    input  logic                     b_we_i,
    input  logic [$clog2(Depth)-1:0] b_addr_i,
    input  logic [        Width-1:0] b_wdata_i,
    output logic [        Width-1:0] b_rdata_o
);

  localparam int unsigned AddrW = $clog2(Depth);

  // WritebackB is read by the bound checker only
  logic unused_writeback;
  assign unused_writeback = WritebackB;
  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned MacroDepth = 1024;
  localparam int unsigned MacroW = 32;
  localparam int unsigned MacroAddrW = 10;

  if (Depth * Width <= FlopBitsMax) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] a_rdata_q;
    logic [Width-1:0] b_rdata_q;

    // Port b wins a write collision, which the checker rules out anyway
    always_ff @(posedge clk_i) begin
      if (a_req_i && a_we_i) begin
        mem_q[a_addr_i] <= a_wdata_i;
      end
      if (b_req_i && b_we_i) begin
        mem_q[b_addr_i] <= b_wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (a_req_i && !a_we_i) begin
        a_rdata_q <= mem_q[a_addr_i];
      end
      if (b_req_i && !b_we_i) begin
        b_rdata_q <= mem_q[b_addr_i];
      end
    end

    assign a_rdata_o = a_rdata_q;
    assign b_rdata_o = b_rdata_q;

  end else if (Depth <= MacroDepth && Width <= MacroW) begin : g_macro_1k

    logic [    MacroW-1:0] a_din;
    logic [    MacroW-1:0] b_din;
    logic [    MacroW-1:0] a_dout;
    logic [    MacroW-1:0] b_dout;
    logic [MacroAddrW-1:0] a_macro_addr;
    logic [MacroAddrW-1:0] b_macro_addr;

    always_comb begin
      a_din = '0;
      a_din[Width-1:0] = a_wdata_i;
      b_din = '0;
      b_din[Width-1:0] = b_wdata_i;
      a_macro_addr = '0;
      a_macro_addr[AddrW-1:0] = a_addr_i;
      b_macro_addr = '0;
      b_macro_addr[AddrW-1:0] = b_addr_i;
    end

    RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (a_req_i),
        .A_WEN      (a_we_i),
        .A_REN      (!a_we_i),
        .A_ADDR     (a_macro_addr),
        .A_DIN      (a_din),
        .A_DLY      (1'b1),
        .A_DOUT     (a_dout),
        .A_BM       ({MacroW{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({MacroAddrW{1'b0}}),
        .A_BIST_DIN ({MacroW{1'b0}}),
        .A_BIST_BM  ({MacroW{1'b0}}),
        .B_CLK      (clk_i),
        .B_MEN      (b_req_i),
        .B_WEN      (b_we_i),
        .B_REN      (!b_we_i),
        .B_ADDR     (b_macro_addr),
        .B_DIN      (b_din),
        .B_DLY      (1'b1),
        .B_DOUT     (b_dout),
        .B_BM       ({MacroW{1'b1}}),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR({MacroAddrW{1'b0}}),
        .B_BIST_DIN ({MacroW{1'b0}}),
        .B_BIST_BM  ({MacroW{1'b0}})
    );

    assign a_rdata_o = a_dout[Width-1:0];
    assign b_rdata_o = b_dout[Width-1:0];

    if (Width < MacroW) begin : g_unused
      logic unused_dout;
      assign unused_dout = ^{a_dout[MacroW-1:Width], b_dout[MacroW-1:Width]};
    end

  end else begin : g_no_macro
    $error("blw_ram_2p: no macro mapping for %0d x %0d", Depth, Width);
  end

endmodule
