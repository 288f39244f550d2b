// Mute at the modulator input, on the modulator alone with a free sample stream

module blw_rcv_sdm_mute_formal
  import blw_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      clear_i,
    input logic                      mute_i,
    input logic                      rise_en_i,
    input logic                      sample_valid_i,
    input logic signed [SampleW-1:0] sample_i
);

  logic signed [SampleW-1:0] modulator_input;
  logic modulator_bit;
  logic overload;

  blw_rcv_sdm u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .mute_i        (mute_i),
      .rise_en_i     (rise_en_i),
      .sample_valid_i(sample_valid_i),
      .sample_i      (sample_i),
      .input_o       (modulator_input),
      .bit_o         (modulator_bit),
      .overload_o    (overload)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  logic past_valid_q = 1'b0;
  logic past_muted_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= started_q;
    past_muted_q <= rst_ni && mute_i;
  end

  // A mute zeroes the modulator input in the next cycle, whatever sample arrives with it
  always_ff @(posedge clk_i) begin
    if (past_valid_q && past_muted_q) begin
      sdm_mute_input_a : assert (modulator_input == '0);
    end
  end

  // Cover: a sample taken, then a mute with a sample arriving in the same cycle
  always_ff @(posedge clk_i) begin
    if (past_valid_q && rst_ni) begin
      cover (modulator_input != '0 && mute_i && sample_valid_i);
    end
  end

endmodule
