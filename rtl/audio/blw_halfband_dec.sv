// Two cascaded half-band decimators for one microphone, 96 to 24 kHz, on one serial
// multiplier. Every CIC sample is shifted into the first history. When the frontend
// flags an input as the second of a pair, the first stage computes one output over
// all its taps and shifts it into the second history, and on the second output of
// a pair the second stage runs the same way and presents the sample. The first
// stage keeps three fraction bits more than the sample, so its rounding stays well
// below the sample's own.

module blw_halfband_dec
  import blw_pkg::*;
  import blw_coef_pkg::*;
#(
    parameter int unsigned InW = 22
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  logic signed [    InW-1:0] data_i,
    input  logic                      compute_i,
    input  logic                      last_i,
    output logic                      valid_o,
    output logic signed [SampleW-1:0] data_o
);

  localparam int unsigned FirstFrac = SampleW + 4 - InW;
  localparam int unsigned FirstW = InW + FirstFrac;
  localparam int unsigned ProdW = FirstW + HbCoefW;
  localparam int unsigned AccW = ProdW + 4;
  localparam int unsigned TapIdxW = $clog2(DecHb2Taps);
  localparam int unsigned Tap1IdxW = $clog2(DecHb1Taps);
  localparam int unsigned Tap1Span = 2 ** Tap1IdxW;
  localparam int unsigned Tap2Span = 2 ** TapIdxW;
  localparam int unsigned Stage1Shift = HbCoefFrac - FirstFrac;
  localparam int unsigned Stage2Shift = HbCoefFrac + FirstFrac + (InW - 2) - (SampleW - 1);

  typedef enum logic [1:0] {
    StIdle,
    StStage1,
    StStage2,
    StDrain
  } state_e;

  state_e state_q;
  logic [TapIdxW-1:0] tap_q;
  logic stage2_pending_q;

  logic signed [InW-1:0] hist1_q[DecHb1Taps];
  logic signed [FirstW-1:0] hist2_q[DecHb2Taps];
  logic signed [InW-1:0] hist1_span[Tap1Span];
  logic signed [FirstW-1:0] hist2_span[Tap2Span];
  logic signed [HbCoefW-1:0] coef1_span[Tap1Span];
  logic signed [HbCoefW-1:0] coef2_span[Tap2Span];

  logic issue_valid_q;
  logic issue_first_q;
  logic issue_last_q;
  logic issue_stage2_q;
  logic signed [FirstW-1:0] mul_a_q;
  logic signed [HbCoefW-1:0] mul_b_q;

  logic prod_valid_q;
  logic prod_first_q;
  logic prod_last_q;
  logic prod_stage2_q;
  logic signed [ProdW-1:0] prod_q;

  logic signed [AccW-1:0] acc_q;
  logic done_q;
  logic done_stage2_q;

  logic signed [AccW-1:0] acc_sum;
  logic signed [AccW-1:0] stage1_rounded;
  logic signed [AccW-1:0] stage2_rounded;
  logic signed [FirstW-1:0] stage1_result;
  logic signed [SampleW-1:0] stage2_result;
  logic last_tap;

  if (DecHb1Taps > DecHb2Taps) begin : gen_tap_check
    $error("tap counter is sized for the second stage");
  end

  if (SampleW + 4 < InW || FirstFrac > HbCoefFrac) begin : gen_width_check
    $error("first stage fraction out of range");
  end

  // Sequencer
  always_comb begin
    if (state_q == StStage1) begin
      last_tap = (tap_q == TapIdxW'(DecHb1Taps - 1));
    end else begin
      last_tap = (tap_q == TapIdxW'(DecHb2Taps - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      tap_q <= '0;
      stage2_pending_q <= 1'b0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (valid_i && compute_i) begin
            state_q <= StStage1;
            tap_q <= '0;
            stage2_pending_q <= last_i;
          end
        end
        StStage1, StStage2: begin
          if (last_tap) begin
            state_q <= StDrain;
          end else begin
            tap_q <= tap_q + 1'b1;
          end
        end
        StDrain: begin
          if (done_q && !done_stage2_q && stage2_pending_q) begin
            state_q <= StStage2;
            tap_q <= '0;
            stage2_pending_q <= 1'b0;
          end else if (done_q) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Histories
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < DecHb1Taps; k++) begin
        hist1_q[k] <= '0;
      end
      for (int unsigned k = 0; k < DecHb2Taps; k++) begin
        hist2_q[k] <= '0;
      end
    end else begin
      if (valid_i) begin
        hist1_q[0] <= data_i;
        for (int unsigned k = 1; k < DecHb1Taps; k++) begin
          hist1_q[k] <= hist1_q[k-1];
        end
      end
      if (done_q && !done_stage2_q) begin
        hist2_q[0] <= stage1_result;
        for (int unsigned k = 1; k < DecHb2Taps; k++) begin
          hist2_q[k] <= hist2_q[k-1];
        end
      end
    end
  end

  // Operand fetch
  // Histories and coefficients are read through copies padded with zeros to a
  // power of two, so a tap index past the end gives zero instead of an x.
  always_comb begin
    hist1_span = '{default: '0};
    coef1_span = '{default: '0};
    for (int unsigned k = 0; k < DecHb1Taps; k++) begin
      hist1_span[k] = hist1_q[k];
      coef1_span[k] = DecHb1[k];
    end
    hist2_span = '{default: '0};
    coef2_span = '{default: '0};
    for (int unsigned k = 0; k < DecHb2Taps; k++) begin
      hist2_span[k] = hist2_q[k];
      coef2_span[k] = DecHb2[k];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_first_q <= 1'b0;
      issue_last_q <= 1'b0;
      issue_stage2_q <= 1'b0;
      mul_a_q <= '0;
      mul_b_q <= '0;
    end else begin
      issue_valid_q  <= (state_q == StStage1) || (state_q == StStage2);
      issue_first_q  <= (tap_q == '0);
      issue_last_q   <= last_tap;
      issue_stage2_q <= (state_q == StStage2);
      if (state_q == StStage1) begin
        mul_a_q <= FirstW'(hist1_span[tap_q[Tap1IdxW-1:0]]);
        mul_b_q <= coef1_span[tap_q[Tap1IdxW-1:0]];
      end else begin
        mul_a_q <= hist2_span[tap_q];
        mul_b_q <= coef2_span[tap_q];
      end
    end
  end

  // Multiply
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
      prod_first_q <= 1'b0;
      prod_last_q <= 1'b0;
      prod_stage2_q <= 1'b0;
      prod_q <= '0;
    end else begin
      prod_valid_q <= issue_valid_q;
      prod_first_q <= issue_first_q;
      prod_last_q <= issue_last_q;
      prod_stage2_q <= issue_stage2_q;
      prod_q <= mul_a_q * mul_b_q;
    end
  end

  // Accumulate
  assign acc_sum = (prod_first_q ? AccW'(0) : acc_q) + AccW'(prod_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_q <= '0;
      done_q <= 1'b0;
      done_stage2_q <= 1'b0;
    end else begin
      done_q <= prod_valid_q && prod_last_q;
      done_stage2_q <= prod_stage2_q;
      if (prod_valid_q) begin
        acc_q <= acc_sum;
      end
    end
  end

  // Round half up and saturate
  assign stage1_rounded = (acc_q + (AccW'(1) <<< (Stage1Shift - 1))) >>> Stage1Shift;
  assign stage2_rounded = (acc_q + (AccW'(1) <<< (Stage2Shift - 1))) >>> Stage2Shift;

  always_comb begin
    if (stage1_rounded > AccW'((2 ** (FirstW - 1)) - 1)) begin
      stage1_result = {1'b0, {(FirstW - 1) {1'b1}}};
    end else if (stage1_rounded < -AccW'(2 ** (FirstW - 1))) begin
      stage1_result = {1'b1, {(FirstW - 1) {1'b0}}};
    end else begin
      stage1_result = stage1_rounded[FirstW-1:0];
    end
    if (stage2_rounded > AccW'((2 ** (SampleW - 1)) - 1)) begin
      stage2_result = {1'b0, {(SampleW - 1) {1'b1}}};
    end else if (stage2_rounded < -AccW'(2 ** (SampleW - 1))) begin
      stage2_result = {1'b1, {(SampleW - 1) {1'b0}}};
    end else begin
      stage2_result = stage2_rounded[SampleW-1:0];
    end
  end

  // Output
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      data_o  <= '0;
    end else begin
      valid_o <= done_q && done_stage2_q;
      if (done_q && done_stage2_q) begin
        data_o <= stage2_result;
      end
    end
  end

endmodule
