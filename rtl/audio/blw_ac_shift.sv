// Band sum and frequency shift of the acoustic path. The sum goes into a 47-word
// history, a Hilbert FIR on it gives the quadrature signal, and the centre word times
// cos minus the quadrature times sin moves every frequency up by the map's shift. The
// FIR and the mix share one multiplier, and a pair of small multipliers interpolates
// the quarter-wave table for sin and cos. With the shift at zero the centre word passes
// unchanged, so the delay through the unit does not depend on the shift.

module blw_ac_shift
  import blw_pkg::*;
  import blw_ac_pkg::*;
  import blw_ac_rom_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      valid_i,
    input  logic signed [   AcBands-1:0][AcWideW-1:0] bands_i,
    input  logic        [AcShiftHzW-1:0]              shift_hz_i,
    output logic                                      valid_o,
    output logic signed [   AcWideW-1:0]              sample_o
);

  localparam int unsigned Centre = AcHilbertTaps / 2;
  localparam int unsigned StepW = 5;
  localparam int unsigned PairW = AcWideW + 1;
  localparam int unsigned GuardW = 5;
  localparam int unsigned SumW = AcWideW + 2;
  localparam int unsigned IndexW = 9;
  localparam int unsigned RestW = 14;
  localparam int unsigned DeltaW = 16;
  localparam int unsigned InterpW = DeltaW + RestW + 1;
  localparam int unsigned QuadrantW = 2;
  localparam int unsigned PositionW = AcPhaseW - QuadrantW;

  typedef logic signed [AcWideW-1:0] wide_t;
  typedef logic [StepW-1:0] step_t;
  typedef logic [AcPhaseW-1:0] phase_t;

  // Step numbers of the schedule
  localparam step_t StepSumA = step_t'(0);
  localparam step_t StepSumB = step_t'(1);
  localparam step_t StepFirFirst = step_t'(2);
  localparam step_t StepFirLast = step_t'(2 + AcHilbertPairs - 1);
  localparam step_t StepTable = step_t'(2);
  localparam step_t StepInterp = step_t'(3);
  localparam step_t StepRound = step_t'(4);
  localparam step_t StepSine = step_t'(5);
  localparam step_t StepSign = step_t'(6);
  localparam step_t StepMixCos = step_t'(14);
  localparam step_t StepQuadrature = step_t'(16);
  localparam step_t StepMixSin = step_t'(17);
  localparam step_t StepOut = step_t'(20);

  localparam logic signed [SumW-1:0] WideMax = SumW'({1'b0, {(AcWideW - 1) {1'b1}}});
  localparam logic signed [SumW-1:0] WideMin = -WideMax - SumW'(1);

  // Sequencer
  logic                         busy_q;
  step_t                        step_q;
  logic signed [   AcWideW-1:0] band_q     [AcBands];
  logic        [AcShiftHzW-1:0] shift_hz_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      step_q     <= '0;
      shift_hz_q <= '0;
      for (int b = 0; b < AcBands; b++) begin
        band_q[b] <= '0;
      end
    end else if (valid_i) begin
      busy_q     <= 1'b1;
      step_q     <= '0;
      shift_hz_q <= shift_hz_i;
      for (int b = 0; b < AcBands; b++) begin
        band_q[b] <= bands_i[b];
      end
    end else if (busy_q) begin
      step_q <= step_q + step_t'(1);
      if (step_q == StepOut) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Band sum into the history
  logic signed [SumW-1:0] sum_low_q;
  logic signed [SumW-1:0] sum_high_q;
  logic signed [SumW-1:0] sum;
  wide_t                  history_q  [AcHilbertTaps];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sum_low_q  <= '0;
      sum_high_q <= '0;
    end else if (busy_q && step_q == StepSumA) begin
      sum_low_q  <= SumW'(band_q[0]) + SumW'(band_q[1]);
      sum_high_q <= SumW'(band_q[2]) + SumW'(band_q[3]);
    end
  end

  wide_t sum_saturated;

  assign sum = sum_low_q + sum_high_q;

  always_comb begin
    if (sum > WideMax) begin
      sum_saturated = wide_t'(WideMax);
    end else if (sum < WideMin) begin
      sum_saturated = wide_t'(WideMin);
    end else begin
      sum_saturated = wide_t'(sum);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < AcHilbertTaps; k++) begin
        history_q[k] <= '0;
      end
    end else if (busy_q && step_q == StepSumB) begin
      history_q[0] <= sum_saturated;
      for (int k = 1; k < AcHilbertTaps; k++) begin
        history_q[k] <= history_q[k-1];
      end
    end
  end

  // Oscillator: quarter-wave table with linear interpolation
  phase_t phase_q;
  logic   shift_on;

  assign shift_on = (shift_hz_q != '0);

  typedef struct packed {
    logic [IndexW-1:0] index;
    logic [RestW-1:0]  rest;
    logic              negative;
  } lookup_t;

  function automatic lookup_t locate(input phase_t phase);
    logic    [QuadrantW-1:0] quadrant;
    logic    [  PositionW:0] position;
    lookup_t                 result;
    quadrant = phase[AcPhaseW-1-:QuadrantW];
    position = {1'b0, phase[PositionW-1:0]};
    if (quadrant[0]) begin
      position = (PositionW + 1)'(1 << PositionW) - position;
    end
    result.index = position[PositionW-:IndexW];
    result.rest = position[RestW-1:0];
    result.negative = quadrant[1];
    return result;
  endfunction

  lookup_t                   sin_at;
  lookup_t                   cos_at;
  logic        [  RestW-1:0] sin_rest_q;
  logic        [  RestW-1:0] cos_rest_q;
  logic                      sin_negative_q;
  logic                      cos_negative_q;
  logic signed [AcCoefW-1:0] sin_base_q;
  logic signed [AcCoefW-1:0] cos_base_q;
  logic signed [ DeltaW-1:0] sin_delta_q;
  logic signed [ DeltaW-1:0] cos_delta_q;
  logic signed [InterpW-1:0] sin_interp_q;
  logic signed [InterpW-1:0] cos_interp_q;
  logic signed [AcCoefW-1:0] sin_step_q;
  logic signed [AcCoefW-1:0] cos_step_q;
  logic signed [AcCoefW-1:0] sin_value_q;
  logic signed [AcCoefW-1:0] cos_value_q;
  logic signed [AcCoefW-1:0] minus_sine_q;
  logic signed [AcCoefW-1:0] cosine_q;

  assign sin_at = locate(phase_q);
  assign cos_at = locate(phase_q + phase_t'(1 << PositionW));

  localparam logic signed [InterpW-1:0] InterpHalf = InterpW'(1 << (RestW - 1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sin_rest_q     <= '0;
      cos_rest_q     <= '0;
      sin_negative_q <= 1'b0;
      cos_negative_q <= 1'b0;
      sin_base_q     <= '0;
      cos_base_q     <= '0;
      sin_delta_q    <= '0;
      cos_delta_q    <= '0;
      sin_interp_q   <= '0;
      cos_interp_q   <= '0;
      sin_step_q     <= '0;
      cos_step_q     <= '0;
      sin_value_q    <= '0;
      cos_value_q    <= '0;
      minus_sine_q   <= '0;
      cosine_q       <= '0;
    end else if (busy_q) begin
      if (step_q == StepTable) begin
        sin_rest_q <= sin_at.rest;
        cos_rest_q <= cos_at.rest;
        sin_negative_q <= sin_at.negative;
        cos_negative_q <= cos_at.negative;
        sin_base_q <= sin_at.index[IndexW-1] ? AcSineTop : AcSine[sin_at.index[IndexW-2:0]];
        cos_base_q <= cos_at.index[IndexW-1] ? AcSineTop : AcSine[cos_at.index[IndexW-2:0]];
        sin_delta_q <= sin_at.index[IndexW-1] ? '0 : DeltaW'(AcSineStep[sin_at.index[IndexW-2:0]]);
        cos_delta_q <= cos_at.index[IndexW-1] ? '0 : DeltaW'(AcSineStep[cos_at.index[IndexW-2:0]]);
      end
      if (step_q == StepInterp) begin
        sin_interp_q <= sin_delta_q * signed'({1'b0, sin_rest_q});
        cos_interp_q <= cos_delta_q * signed'({1'b0, cos_rest_q});
      end
      if (step_q == StepRound) begin
        sin_step_q <= AcCoefW'((sin_interp_q + InterpHalf) >>> RestW);
        cos_step_q <= AcCoefW'((cos_interp_q + InterpHalf) >>> RestW);
      end
      if (step_q == StepSine) begin
        sin_value_q <= sin_base_q + sin_step_q;
        cos_value_q <= cos_base_q + cos_step_q;
      end
      if (step_q == StepSign) begin
        minus_sine_q <= sin_negative_q ? sin_value_q : -sin_value_q;
        cosine_q     <= cos_negative_q ? -cos_value_q : cos_value_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (busy_q && step_q == StepOut) begin
      phase_q <= shift_on ? phase_q + phase_t'(AcPhaseStep[shift_hz_q]) : '0;
    end
  end

  // Shared multiplier: Hilbert pairs, then centre times cos and quadrature times -sin
  logic signed [  PairW-1:0] operand;
  logic signed [AcCoefW-1:0] coefficient;
  logic                      issue_first;
  wide_t                     quadrature_q;
  logic        [  StepW-1:0] pair;
  wide_t                     older;
  wide_t                     newer;
  logic signed [AcCoefW-1:0] tap;

  // Pair of history words and its tap, selected with constant indices
  always_comb begin
    pair  = step_q - StepFirFirst;
    older = '0;
    newer = '0;
    tap   = '0;
    for (int i = 0; i < AcHilbertPairs; i++) begin
      if (pair == StepW'(i)) begin
        older = history_q[Centre+2*i+1];
        newer = history_q[Centre-2*i-1];
        tap   = AcHilbert[i];
      end
    end
  end

  always_comb begin
    operand = '0;
    coefficient = '0;
    issue_first = 1'b0;
    if (busy_q && step_q >= StepFirFirst && step_q <= StepFirLast) begin
      operand = PairW'(older) - PairW'(newer);
      coefficient = tap;
      issue_first = (step_q == StepFirFirst);
    end else if (busy_q && step_q == StepMixCos) begin
      operand = PairW'(history_q[Centre]);
      coefficient = cosine_q;
      issue_first = 1'b1;
    end else if (busy_q && step_q == StepMixSin) begin
      operand = PairW'(quadrature_q);
      coefficient = minus_sine_q;
    end
  end

  // Multiply, accumulate, round and saturate, for the FIR sum and for the mix
  wide_t acc_saturated;

  blw_ac_mac #(
      .OperandW(PairW),
      .CoefW   (AcCoefW),
      .GuardW  (GuardW),
      .FracW   (AcCoefFrac),
      .ResultW (AcWideW)
  ) u_mac (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .first_i      (issue_first),
      .operand_i    (operand),
      .coefficient_i(coefficient),
      .result_o     (acc_saturated)
  );

  // The FIR sum is complete at StepQuadrature, one cycle before the mix products
  // restart the accumulator
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quadrature_q <= '0;
    end else if (busy_q && step_q == StepQuadrature) begin
      quadrature_q <= acc_saturated;
    end
  end

  // Output
  logic  valid_q;
  wide_t sample_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      sample_q <= '0;
    end else begin
      valid_q <= busy_q && step_q == StepOut;
      if (busy_q && step_q == StepOut) begin
        sample_q <= shift_on ? acc_saturated : history_q[Centre];
      end
    end
  end

  assign valid_o  = valid_q;
  assign sample_o = sample_q;

endmodule
