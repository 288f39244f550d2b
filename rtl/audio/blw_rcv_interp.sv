// Receiver interpolator, 24 kHz to one sample per PDM period. At each slot tick we
// take the held receiver sample and run a short fixed schedule: an 11-tap half-band on
// one shared multiplier, a linear stage and the four CIC combs, which leaves four comb
// outputs for the slot. The CIC integrators then run at the PDM rise enables and take
// one comb output every 32 enables. Clear holds everything but the enable index at its
// reset value, which is how a mute keeps the interpolator silent.

module blw_rcv_interp
  import blw_pkg::*;
  import blw_rcv_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      slot_tick_i,
    input  logic                      rise_en_i,
    input  logic                      sample_valid_i,
    input  logic signed [SampleW-1:0] sample_i,
    output logic                      valid_o,
    output logic signed [SampleW-1:0] data_o
);

  localparam int unsigned HbHistDepth = 2 * RcvHbPairs;
  localparam int unsigned PairW = SampleW + 1;
  localparam int unsigned ProductW = PairW + RcvHbCoefW;
  localparam int unsigned AccW = ProductW + 2;
  localparam int unsigned WordsPerSlot = 4;
  localparam int unsigned IndexW = $clog2(SlotCycles / PdmDiv);
  localparam int unsigned PhaseW = $clog2(RcvCicRate);
  localparam int unsigned CicInputPhase = 4;
  localparam logic signed [SampleW:0] RoundHalf = 1;

  // Schedule after the slot tick
  typedef enum logic [3:0] {
    StepIdle   = 4'd0,
    StepPair0  = 4'd1,
    StepPair1  = 4'd2,
    StepPair2  = 4'd3,
    StepAcc1   = 4'd4,
    StepAcc2   = 4'd5,
    StepRound  = 4'd6,
    StepWord0  = 4'd7,
    StepWord1  = 4'd8,
    StepWord2  = 4'd9,
    StepWord3  = 4'd10,
    StepCombIn = 4'd11,
    StepComb0  = 4'd12,
    StepComb1  = 4'd13,
    StepComb2  = 4'd14,
    StepComb3  = 4'd15
  } step_e;

  if (RcvHbTaps != 4 * RcvHbPairs - 1) begin : gen_taps_check
    $error("the schedule assumes a half-band of 4 x pairs - 1 taps");
  end

  step_e step_q;

  logic signed [SampleW-1:0] held_q;
  logic fresh_q;
  logic signed [SampleW-1:0] hist_q[HbHistDepth];
  logic signed [PairW-1:0] pair_q;
  logic signed [RcvHbCoefW-1:0] coef_q;
  logic signed [ProductW-1:0] product_q;
  logic signed [AccW-1:0] acc_q;
  logic signed [SampleW-1:0] even_q;
  logic signed [SampleW-1:0] last_odd_q;
  logic signed [SampleW-1:0] word_q;
  logic word_valid_q;
  logic signed [RcvCicW-1:0] comb_q[RcvCicOrder];
  logic signed [RcvCicW-1:0] comb_prev_q[RcvCicOrder];
  logic [RcvCicOrder-1:0] comb_valid_q;
  logic signed [RcvCicW-1:0] comb_out_q[WordsPerSlot];
  logic signed [RcvCicW-1:0] integ_q[RcvCicOrder];
  logic [IndexW-1:0] index_q;
  logic signed [SampleW-1:0] out_q;
  logic out_valid_q;
  logic integ_new_q;

  logic signed [SampleW-1:0] take;
  logic signed [PairW-1:0] pair_sum;
  logic signed [RcvHbCoefW-1:0] coef;
  logic signed [SampleW:0] average;
  logic signed [SampleW-1:0] word_next;
  logic word_next_valid;
  logic signed [AccW-1:0] rounded;
  logic signed [RcvCicW-1:0] cic_in;
  logic signed [SampleW-1:0] cic_out;

  assign take = fresh_q ? held_q : '0;

  // Sample intake
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      held_q  <= '0;
      fresh_q <= 1'b0;
    end else if (sample_valid_i) begin
      held_q  <= sample_i;
      fresh_q <= 1'b1;
    end else if (slot_tick_i) begin
      fresh_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      for (int i = 0; i < HbHistDepth; i++) begin
        hist_q[i] <= '0;
      end
    end else if (slot_tick_i) begin
      hist_q[0] <= take;
      for (int i = 1; i < HbHistDepth; i++) begin
        hist_q[i] <= hist_q[i-1];
      end
    end
  end

  // Schedule
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      step_q <= StepIdle;
    end else if (slot_tick_i) begin
      step_q <= StepPair0;
    end else if (step_q == StepComb3) begin
      step_q <= StepIdle;
    end else if (step_q != StepIdle) begin
      step_q <= step_e'(step_q + 1'b1);
    end
  end

  // Half-band pairs
  always_comb begin
    unique case (step_q)
      StepPair0: pair_sum = PairW'(hist_q[2]) + PairW'(hist_q[3]);
      StepPair1: pair_sum = PairW'(hist_q[1]) + PairW'(hist_q[4]);
      StepPair2: pair_sum = PairW'(hist_q[0]) + PairW'(hist_q[5]);
      default:   pair_sum = '0;
    endcase
  end

  always_comb begin
    unique case (step_q)
      StepPair0: coef = RcvHbCoef[0];
      StepPair1: coef = RcvHbCoef[1];
      StepPair2: coef = RcvHbCoef[2];
      default:   coef = '0;
    endcase
  end

  assign rounded = (acc_q + (AccW'(1) <<< (RcvHbCoefFrac - 1))) >>> RcvHbCoefFrac;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      pair_q    <= '0;
      coef_q    <= '0;
      product_q <= '0;
      acc_q     <= '0;
      even_q    <= '0;
    end else begin
      pair_q <= pair_sum;
      coef_q <= coef;
      product_q <= pair_q * coef_q;

      if (step_q == StepPair2) begin
        acc_q <= AccW'(product_q);
      end else if (step_q == StepAcc1 || step_q == StepAcc2) begin
        acc_q <= acc_q + AccW'(product_q);
      end

      if (step_q == StepRound) begin
        if (rounded > AccW'(2 ** (SampleW - 1) - 1)) begin
          even_q <= SampleW'(2 ** (SampleW - 1) - 1);
        end else if (rounded < -AccW'(2 ** (SampleW - 1))) begin
          even_q <= SampleW'(-(2 ** (SampleW - 1)));
        end else begin
          even_q <= SampleW'(rounded);
        end
      end
    end
  end

  // Linear stage
  always_comb begin
    average = '0;
    word_next = '0;
    word_next_valid = 1'b1;
    unique case (step_q)
      StepWord0: begin
        average   = (SampleW + 1)'(even_q) + (SampleW + 1)'(last_odd_q) + RoundHalf;
        word_next = SampleW'(average >>> 1);
      end
      StepWord1: word_next = even_q;
      StepWord2: begin
        average   = (SampleW + 1)'(hist_q[2]) + (SampleW + 1)'(even_q) + RoundHalf;
        word_next = SampleW'(average >>> 1);
      end
      StepWord3: word_next = hist_q[2];
      default:   word_next_valid = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      word_q       <= '0;
      word_valid_q <= 1'b0;
      last_odd_q   <= '0;
    end else begin
      word_q       <= word_next;
      word_valid_q <= word_next_valid;
      if (step_q == StepWord3) begin
        last_odd_q <= hist_q[2];
      end
    end
  end

  // Combs
  // The comb and integrator words wrap. That is exact, because the CIC output needs
  // no more than RcvCicW bits.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      for (int k = 0; k < RcvCicOrder; k++) begin
        comb_q[k]      <= '0;
        comb_prev_q[k] <= '0;
      end
      comb_valid_q <= '0;
    end else begin
      comb_valid_q <= {comb_valid_q[RcvCicOrder-2:0], word_valid_q};
      if (word_valid_q) begin
        comb_q[0]      <= RcvCicW'(word_q) - comb_prev_q[0];
        comb_prev_q[0] <= RcvCicW'(word_q);
      end
      for (int k = 1; k < RcvCicOrder; k++) begin
        if (comb_valid_q[k-1]) begin
          comb_q[k]      <= comb_q[k-1] - comb_prev_q[k];
          comb_prev_q[k] <= comb_q[k-1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      for (int j = 0; j < WordsPerSlot; j++) begin
        comb_out_q[j] <= '0;
      end
    end else if (comb_valid_q[RcvCicOrder-1]) begin
      comb_out_q[2'(step_q-StepComb0)] <= comb_q[RcvCicOrder-1];
    end
  end

  // Enable index within the slot
  // It is not cleared with the datapath, so a release between slot ticks keeps the
  // CIC input on its enables.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (slot_tick_i) begin
      index_q <= '0;
    end else if (rise_en_i) begin
      index_q <= index_q + 1'b1;
    end
  end

  // Integrators
  assign cic_in = (index_q[PhaseW-1:0] == PhaseW'(CicInputPhase))
      ? comb_out_q[index_q[IndexW-1:PhaseW]] : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      for (int k = 0; k < RcvCicOrder; k++) begin
        integ_q[k] <= '0;
      end
    end else if (rise_en_i) begin
      integ_q[0] <= integ_q[0] + cic_in;
      for (int k = 1; k < RcvCicOrder; k++) begin
        integ_q[k] <= integ_q[k] + integ_q[k-1];
      end
    end
  end

  // Output
  // The CIC taps are positive and every polyphase branch sums to 2^RcvCicShift, so the
  // rounded output stays within the range of its input and needs no saturation.
  assign cic_out = SampleW'((integ_q[RcvCicOrder-1] + (RcvCicW'(1) <<< (RcvCicShift - 1)))
      >>> RcvCicShift);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      integ_new_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else begin
      integ_new_q <= rise_en_i;
      out_valid_q <= integ_new_q;
      if (integ_new_q) begin
        out_q <= cic_out;
      end
    end
  end

  assign valid_o = out_valid_q;
  assign data_o  = out_q;

endmodule
