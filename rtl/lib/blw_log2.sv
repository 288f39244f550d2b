// Pipelined log2 of an unsigned integer in Q6.12.
// The leading one gives the integer part. The 18 bits below it are split into a
// 6-bit segment index and a 12-bit position, and the fraction is interpolated
// linearly between the table points log2(1 + k/64).

module blw_log2 #(
    parameter int unsigned InW = 48
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic [          InW-1:0] x_i,
    output logic                     valid_o,
    output logic [blw_pkg::LogW-1:0] y_o
);

  localparam int unsigned LogW = blw_pkg::LogW;
  localparam int unsigned LogFrac = blw_pkg::LogFrac;
  localparam int unsigned Latency = 4;
  localparam int unsigned MantW = 18;
  localparam int unsigned IndexW = 6;
  localparam int unsigned PosW = MantW - IndexW;
  localparam int unsigned ExpW = 6;
  localparam int unsigned TableFrac = 16;
  localparam int unsigned BaseW = 16;
  localparam int unsigned DeltaW = 11;
  localparam int unsigned ProductW = DeltaW + PosW;
  localparam int unsigned RoundBits = TableFrac - LogFrac;

  if (InW < 2 || InW > 63) begin : g_bad_width
    $error("blw_log2: InW must be 2..63");
  end

  logic [  Latency-1:0] valid_q;

  // Stage 1: leading one and normalization
  logic [     ExpW-1:0] exponent;
  logic [InW+MantW-1:0] normalized;
  logic [    MantW-1:0] mantissa;
  logic                 zero;

  always_comb begin
    exponent = '0;
    for (int unsigned b = 1; b < InW; b++) begin
      if (x_i[b]) begin
        exponent = ExpW'(b);
      end
    end
    zero = (x_i == '0);
    normalized = {x_i, MantW'(0)} << (InW - 1 - int'(exponent));
    mantissa = normalized[InW+MantW-2-:MantW];
  end

  // Only the bits below the leading one are kept
  logic unused_normalized;
  assign unused_normalized = ^{normalized[InW+MantW-1], normalized[InW-2:0]};

  logic [ ExpW-1:0] s1_exponent_q;
  logic [MantW-1:0] s1_mantissa_q;
  logic             s1_zero_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_exponent_q <= exponent;
      s1_mantissa_q <= mantissa;
      s1_zero_q     <= zero;
    end
  end

  // Stage 2: segment table
  logic [ BaseW-1:0] table_base;
  logic [DeltaW-1:0] table_delta;

  blw_log2_rom u_rom (
      .index_i(s1_mantissa_q[MantW-1-:IndexW]),
      .base_o (table_base),
      .delta_o(table_delta)
  );

  logic [  ExpW-1:0] s2_exponent_q;
  logic [ BaseW-1:0] s2_base_q;
  logic [DeltaW-1:0] s2_delta_q;
  logic [  PosW-1:0] s2_position_q;
  logic              s2_zero_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s2_exponent_q <= s1_exponent_q;
      s2_base_q     <= table_base;
      s2_delta_q    <= table_delta;
      s2_position_q <= s1_mantissa_q[PosW-1:0];
      s2_zero_q     <= s1_zero_q;
    end
  end

  // Stage 3: interpolation product
  logic [    ExpW-1:0] s3_exponent_q;
  logic [   BaseW-1:0] s3_base_q;
  logic [ProductW-1:0] s3_product_q;
  logic                s3_zero_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      s3_exponent_q <= s2_exponent_q;
      s3_base_q     <= s2_base_q;
      s3_product_q  <= ProductW'(s2_delta_q) * ProductW'(s2_position_q);
      s3_zero_q     <= s2_zero_q;
    end
  end

  // Stage 4: sum, round to 12 fraction bits, add the integer part
  localparam logic [BaseW:0] Half = (BaseW + 1)'(1 << (RoundBits - 1));

  logic [ BaseW:0] fraction;
  logic [ BaseW:0] rounded;
  logic [LogW-1:0] y_d;
  logic [LogW-1:0] y_q;

  always_comb begin
    fraction = (BaseW + 1)'(s3_base_q) + (BaseW + 1)'(s3_product_q >> PosW);
    rounded = (fraction + Half) >> RoundBits;
    y_d = {s3_exponent_q, LogFrac'(0)} + LogW'(rounded);
    if (s3_zero_q) begin
      y_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      y_q <= y_d;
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
  assign y_o = y_q;

endmodule
