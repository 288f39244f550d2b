// Pipelined 2^x of a signed Q6.12 value, split into a mantissa and a shift.
// The integer part of x goes out as the shift. The 12 fraction bits give a
// 6-bit segment index and a 6-bit position, and the mantissa is interpolated
// linearly between the table points 2^(k/64).

module blw_exp2 (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             valid_i,
    input  logic signed [                 blw_pkg::LogW-1:0] x_i,
    output logic                                             valid_o,
    output logic        [                              15:0] mant_o,
    output logic signed [blw_pkg::LogW-blw_pkg::LogFrac-1:0] shift_o
);

  localparam int unsigned Latency = 3;
  localparam int unsigned LogW = blw_pkg::LogW;
  localparam int unsigned LogFrac = blw_pkg::LogFrac;
  localparam int unsigned ShiftW = LogW - LogFrac;
  localparam int unsigned IndexW = 6;
  localparam int unsigned PosW = LogFrac - IndexW;
  localparam int unsigned TableFrac = 20;
  localparam int unsigned BaseW = 20;
  localparam int unsigned DeltaW = 15;
  localparam int unsigned ProductW = DeltaW + PosW;
  localparam int unsigned MantW = 16;
  localparam int unsigned RoundBits = TableFrac - (MantW - 1);
  localparam logic [BaseW:0] One = (BaseW + 1)'(1 << TableFrac);
  localparam logic [BaseW:0] Half = (BaseW + 1)'(1 << (RoundBits - 1));

  logic [Latency-1:0] valid_q;

  // Stage 1: segment table
  logic [  BaseW-1:0] table_base;
  logic [ DeltaW-1:0] table_delta;

  blw_exp2_rom u_rom (
      .index_i(x_i[LogFrac-1-:IndexW]),
      .base_o (table_base),
      .delta_o(table_delta)
  );

  logic signed [ShiftW-1:0] s1_shift_q;
  logic        [ BaseW-1:0] s1_base_q;
  logic        [DeltaW-1:0] s1_delta_q;
  logic        [  PosW-1:0] s1_position_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_shift_q    <= x_i[LogW-1:LogFrac];
      s1_base_q     <= table_base;
      s1_delta_q    <= table_delta;
      s1_position_q <= x_i[PosW-1:0];
    end
  end

  // Stage 2: interpolation product
  logic signed [  ShiftW-1:0] s2_shift_q;
  logic        [   BaseW-1:0] s2_base_q;
  logic        [ProductW-1:0] s2_product_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s2_shift_q   <= s1_shift_q;
      s2_base_q    <= s1_base_q;
      s2_product_q <= ProductW'(s1_delta_q) * ProductW'(s1_position_q);
    end
  end

  // Stage 3: sum and round to Q1.15
  logic        [   BaseW:0] mantissa_wide;
  logic        [   BaseW:0] rounded;
  logic        [ MantW-1:0] mant_q;
  logic signed [ShiftW-1:0] shift_q;

  always_comb begin
    mantissa_wide = One + (BaseW + 1)'(s2_base_q) + (BaseW + 1)'(s2_product_q >> PosW);
    rounded = (mantissa_wide + Half) >> RoundBits;
  end

  // The table never rounds up to 2.0, so the top bits of rounded are always zero
  logic unused_rounded;
  assign unused_rounded = ^rounded[BaseW:MantW];

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      mant_q  <= rounded[MantW-1:0];
      shift_q <= s2_shift_q;
    end
  end

  // Valid pipeline
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign mant_o  = mant_q;
  assign shift_o = shift_q;

endmodule
