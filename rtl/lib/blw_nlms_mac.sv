// Multiply-accumulate pipeline shared by the NLMS sequencers. An operation issues one
// product a cycle up to its last index and then drains for two cycles, so that its last
// product has been summed before the next operation reads the result. A sum starts
// from the value that the user gives with the operation's first product.

module blw_nlms_mac #(
    parameter  int unsigned OpW       = 4,
    parameter  int unsigned IdxW      = 6,
    parameter  int unsigned AW        = 25,
    parameter  int unsigned BW        = 25,
    parameter  int unsigned AccExtraW = 6,
    localparam int unsigned ProdW     = AW + BW,
    localparam int unsigned AccW      = ProdW + AccExtraW
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    product_op_i,
    input  logic        [  OpW-1:0] op_i,
    input  logic        [ IdxW-1:0] idx_i,
    input  logic                    last_i,
    input  logic signed [   AW-1:0] a_i,
    input  logic signed [   BW-1:0] b_i,
    output logic                    drain_o,
    output logic                    advance_o,
    output logic                    prod_valid_o,
    output logic        [  OpW-1:0] prod_op_o,
    output logic        [ IdxW-1:0] prod_idx_o,
    output logic                    prod_last_o,
    output logic signed [ProdW-1:0] prod_o,
    input  logic signed [ AccW-1:0] acc_start_i,
    output logic signed [ AccW-1:0] acc_sum_o,
    output logic signed [ AccW-1:0] acc_o
);

  localparam int unsigned DrainCycles = 2;

  logic drain_q;
  logic [1:0] drain_count_q;
  logic issue_valid_q;
  logic [OpW-1:0] issue_op_q;
  logic [IdxW-1:0] issue_idx_q;
  logic issue_first_q;
  logic issue_last_q;
  logic signed [AW-1:0] mul_a_q;
  logic signed [BW-1:0] mul_b_q;
  logic prod_valid_q;
  logic [OpW-1:0] prod_op_q;
  logic [IdxW-1:0] prod_idx_q;
  logic prod_first_q;
  logic prod_last_q;
  logic signed [ProdW-1:0] prod_q;
  logic signed [AccW-1:0] acc_q;

  // Drain after the last index
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
      drain_count_q <= '0;
    end else if (product_op_i) begin
      if (drain_q) begin
        if (drain_count_q == 2'd1) begin
          drain_q <= 1'b0;
        end
        drain_count_q <= drain_count_q - 1'b1;
      end else if (last_i) begin
        drain_q <= 1'b1;
        drain_count_q <= 2'(DrainCycles);
      end
    end
  end

  assign drain_o   = drain_q;
  assign advance_o = product_op_i && drain_q && (drain_count_q == 2'd1);

  // Issue and multiply
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_op_q <= '0;
      issue_idx_q <= '0;
      issue_first_q <= 1'b0;
      issue_last_q <= 1'b0;
      mul_a_q <= '0;
      mul_b_q <= '0;
      prod_valid_q <= 1'b0;
      prod_op_q <= '0;
      prod_idx_q <= '0;
      prod_first_q <= 1'b0;
      prod_last_q <= 1'b0;
      prod_q <= '0;
    end else begin
      issue_valid_q <= product_op_i && !drain_q;
      issue_op_q <= op_i;
      issue_idx_q <= idx_i;
      issue_first_q <= (idx_i == '0);
      issue_last_q <= last_i;
      mul_a_q <= a_i;
      mul_b_q <= b_i;
      prod_valid_q <= issue_valid_q;
      prod_op_q <= issue_op_q;
      prod_idx_q <= issue_idx_q;
      prod_first_q <= issue_first_q;
      prod_last_q <= issue_last_q;
      prod_q <= mul_a_q * mul_b_q;
    end
  end

  // Accumulate
  assign acc_sum_o = (prod_first_q ? acc_start_i : acc_q) + AccW'(prod_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (prod_valid_q) begin
      acc_q <= acc_sum_o;
    end
  end

  assign prod_valid_o = prod_valid_q;
  assign prod_op_o    = prod_op_q;
  assign prod_idx_o   = prod_idx_q;
  assign prod_last_o  = prod_last_q;
  assign prod_o       = prod_q;
  assign acc_o        = acc_q;

endmodule
