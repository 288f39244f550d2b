// Multiply-accumulate of the acoustic path's sequenced filters, with the sum rounded and
// saturated. The operand and coefficient are registered, multiplied in the next stage and
// added in the one after, so a product issued with first_i starts a new sum.

module blw_ac_mac #(
    parameter int unsigned OperandW = 30,
    parameter int unsigned CoefW = 24,
    parameter int unsigned GuardW = 3,
    parameter int unsigned FracW = 22,
    parameter int unsigned ResultW = 30
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       first_i,
    input  logic signed [OperandW-1:0] operand_i,
    input  logic signed [   CoefW-1:0] coefficient_i,
    output logic signed [ ResultW-1:0] result_o
);

  localparam int unsigned ProductW = OperandW + CoefW;
  localparam int unsigned AccW = ProductW + GuardW;

  localparam logic signed [AccW-1:0] Half = AccW'(1) <<< (FracW - 1);
  localparam logic signed [AccW-1:0] ResultMax = AccW'({1'b0, {(ResultW - 1) {1'b1}}});
  localparam logic signed [AccW-1:0] ResultMin = -ResultMax - AccW'(1);

  // Operands, product and sum
  logic signed [OperandW-1:0] operand_q;
  logic signed [   CoefW-1:0] coefficient_q;
  logic                       operand_first_q;
  logic signed [ProductW-1:0] product_q;
  logic                       product_first_q;
  logic signed [    AccW-1:0] acc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      operand_q       <= '0;
      coefficient_q   <= '0;
      operand_first_q <= 1'b0;
      product_q       <= '0;
      product_first_q <= 1'b0;
      acc_q           <= '0;
    end else begin
      operand_q       <= operand_i;
      coefficient_q   <= coefficient_i;
      operand_first_q <= first_i;
      product_q       <= operand_q * coefficient_q;
      product_first_q <= operand_first_q;
      acc_q           <= product_first_q ? AccW'(product_q) : acc_q + AccW'(product_q);
    end
  end

  // Round and saturate
  logic signed [AccW-1:0] rounded;

  assign rounded = (acc_q + Half) >>> FracW;

  always_comb begin
    if (rounded > ResultMax) begin
      result_o = ResultW'(ResultMax);
    end else if (rounded < ResultMin) begin
      result_o = ResultW'(ResultMin);
    end else begin
      result_o = ResultW'(rounded);
    end
  end

endmodule
