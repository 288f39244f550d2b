// Single-port RAM, flops up to 4096 bits and the smallest SG13G2 macro that fits above

module blw_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned SmallDepth = 256;
  localparam int unsigned SmallW = 32;
  localparam int unsigned SmallAddrW = 8;
  localparam int unsigned MacroDepth = 2048;
  localparam int unsigned MacroW = 64;
  localparam int unsigned MacroAddrW = 11;

  if (Depth * Width <= FlopBitsMax) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else if (Depth <= SmallDepth && Width <= SmallW) begin : g_macro_256

    logic [    SmallW-1:0] din;
    logic [    SmallW-1:0] dout;
    logic [SmallAddrW-1:0] macro_addr;

    always_comb begin
      din = '0;
      din[Width-1:0] = wdata_i;
      macro_addr = '0;
      macro_addr[AddrW-1:0] = addr_i;
    end

    RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (we_i),
        .A_REN      (!we_i),
        .A_ADDR     (macro_addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       ({SmallW{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({SmallAddrW{1'b0}}),
        .A_BIST_DIN ({SmallW{1'b0}}),
        .A_BIST_BM  ({SmallW{1'b0}})
    );

    assign rdata_o = dout[Width-1:0];

    if (Width < SmallW) begin : g_unused
      logic unused_dout;
      assign unused_dout = ^dout[SmallW-1:Width];
    end

  end else if (Depth <= MacroDepth && Width <= MacroW) begin : g_macro_2k

    logic [    MacroW-1:0] din;
    logic [    MacroW-1:0] dout;
    logic [MacroAddrW-1:0] macro_addr;

    always_comb begin
      din = '0;
      din[Width-1:0] = wdata_i;
      macro_addr = '0;
      macro_addr[AddrW-1:0] = addr_i;
    end

    RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (we_i),
        .A_REN      (!we_i),
        .A_ADDR     (macro_addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       ({MacroW{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({MacroAddrW{1'b0}}),
        .A_BIST_DIN ({MacroW{1'b0}}),
        .A_BIST_BM  ({MacroW{1'b0}})
    );

    assign rdata_o = dout[Width-1:0];

    if (Width < MacroW) begin : g_unused
      logic unused_dout;
      assign unused_dout = ^dout[MacroW-1:Width];
    end

  end else begin : g_no_macro
    $error("blw_ram_1p: no macro mapping for %0d x %0d", Depth, Width);
  end

endmodule
