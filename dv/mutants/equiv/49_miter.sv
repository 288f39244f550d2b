// Both copies of the compressor fed from the same reduction stage

module comp_miter (
    input logic         clk,
    input logic         rst_n,
    input logic         valid,
    input logic [119:0] bands,
    input logic [199:0] params,
    input logic [ 26:0] reduction,
    input logic [  1:0] reduction_band,
    input logic         reduction_valid
);

  logic [17:0] gold_gain, gate_gain;
  logic gold_gain_valid, gate_gain_valid;
  logic init = 1'b1;

  gold_comp u_gold (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .valid_i          (valid),
      .bands_i          (bands),
      .params_i         (params),
      .valid_o          (),
      .bands_o          (),
      .reduction_q      (reduction),
      .reduction_band_q (reduction_band),
      .reduction_valid_q(reduction_valid),
      .gain_q           (gold_gain),
      .gain_valid_q     (gold_gain_valid)
  );

  gate_comp u_gate (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .valid_i          (valid),
      .bands_i          (bands),
      .params_i         (params),
      .valid_o          (),
      .bands_o          (),
      .reduction_q      (reduction),
      .reduction_band_q (reduction_band),
      .reduction_valid_q(reduction_valid),
      .gain_q           (gate_gain),
      .gain_valid_q     (gate_gain_valid)
  );

  always @(posedge clk) init <= 1'b0;

  always @* begin
    if (init) assume (!rst_n);
    if (!init) begin
      assert (gold_gain == gate_gain);
      assert (gold_gain_valid == gate_gain_valid);
    end
  end

endmodule
