// Band gains and compressors of the acoustic path. The four bands stream one per cycle
// through a shared log2, a level detector per band that moves by a right shift toward
// the band's log level, the excess over the threshold times the slope, and a shared
// exp2 whose mantissa and shift scale the band. The detectors are read and written one
// stage apart, and every band uses its own detector, so the stream needs no stall.

module blw_ac_comp
  import blw_pkg::*;
  import blw_ac_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     valid_i,
    input  logic signed  [AcBands-1:0][AcXoverW-1:0] bands_i,
    input  map_ac_band_t [AcBands-1:0]               params_i,
    output logic                                     valid_o,
    output logic signed  [AcBands-1:0][ AcWideW-1:0] bands_o
);

  localparam int unsigned BandW = $clog2(AcBands);
  localparam int unsigned MagW = AcXoverW;
  localparam int unsigned LogLevelW = LogW + 1;
  localparam int unsigned DetW = LogLevelW + AcStateFrac + 1;
  localparam int unsigned OverW = GainW + 3;
  localparam int unsigned SlopeW = 8;
  localparam int unsigned SlopeFrac = 8;
  localparam int unsigned ReductionW = OverW + SlopeW;
  localparam int unsigned ShiftW = LogW - LogFrac;
  localparam int unsigned MantW = 16;
  localparam int unsigned MantFrac = 15;
  localparam int unsigned ProductW = AcXoverW + MantW + 1;
  localparam int unsigned RoundW = ProductW + 1;
  localparam int unsigned KW = 6;
  localparam int unsigned LogLatency = 4;
  localparam int unsigned ExpLatency = 3;

  typedef logic [BandW-1:0] band_t;
  typedef logic signed [DetW-1:0] det_t;

  localparam logic signed [LogLevelW-1:0] FullScale = LogLevelW'(AcFullScaleLog << LogFrac);
  localparam logic signed [AcWideW-1:0] WideMax = {1'b0, {(AcWideW - 1) {1'b1}}};
  localparam logic signed [AcWideW-1:0] WideMin = {1'b1, {(AcWideW - 1) {1'b0}}};

  // Band capture and issue
  logic signed [AcXoverW-1:0] band_q       [AcBands];
  logic signed [   OverW-1:0] threshold_q  [AcBands];
  logic                       issue_q;
  band_t                      issue_band_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_q      <= 1'b0;
      issue_band_q <= '0;
      for (int b = 0; b < AcBands; b++) begin
        band_q[b]      <= '0;
        threshold_q[b] <= '0;
      end
    end else begin
      if (valid_i) begin
        issue_q      <= 1'b1;
        issue_band_q <= '0;
        for (int b = 0; b < AcBands; b++) begin
          band_q[b]      <= bands_i[b];
          threshold_q[b] <= OverW'(params_i[b].threshold) + OverW'(FullScale);
        end
      end else if (issue_q) begin
        issue_band_q <= issue_band_q + band_t'(1);
        if (issue_band_q == band_t'(AcBands - 1)) begin
          issue_q <= 1'b0;
        end
      end
    end
  end

  // Log level
  logic signed [AcXoverW-1:0] issue_word;
  logic        [    MagW-1:0] magnitude;
  logic                       level_valid;
  logic        [    LogW-1:0] level_log;
  band_t                      log_band_q  [LogLatency];

  assign issue_word = band_q[issue_band_q];
  assign magnitude  = issue_word[AcXoverW-1] ? MagW'(-issue_word) : MagW'(issue_word);

  blw_log2 #(
      .InW(MagW)
  ) u_log2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(issue_q),
      .x_i    (magnitude),
      .valid_o(level_valid),
      .y_o    (level_log)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < LogLatency; s++) begin
        log_band_q[s] <= '0;
      end
    end else begin
      log_band_q[0] <= issue_band_q;
      for (int s = 1; s < LogLatency; s++) begin
        log_band_q[s] <= log_band_q[s-1];
      end
    end
  end

  // Detector difference. The detectors hold log2 of the crossover word, so zero is
  // silence, and the thresholds are moved to that scale when the bands arrive.
  det_t detector_q[AcBands];
  det_t diff_q;
  band_t diff_band_q;
  logic diff_valid_q;
  det_t level_wide;

  assign level_wide = det_t'({1'b0, level_log}) <<< AcStateFrac;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      diff_q       <= '0;
      diff_band_q  <= '0;
      diff_valid_q <= 1'b0;
    end else begin
      diff_valid_q <= level_valid;
      if (level_valid) begin
        diff_q      <= level_wide - detector_q[log_band_q[LogLatency-1]];
        diff_band_q <= log_band_q[LogLatency-1];
      end
    end
  end

  // Detector step
  det_t  detector_step;
  det_t  det_new_q;
  band_t det_band_q;
  logic  det_valid_q;

  always_comb begin
    if (diff_q > 0) begin
      detector_step = diff_q >>> params_i[diff_band_q].attack_shift;
    end else begin
      detector_step = diff_q >>> params_i[diff_band_q].release_shift;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int b = 0; b < AcBands; b++) begin
        detector_q[b] <= '0;
      end
      det_new_q   <= '0;
      det_band_q  <= '0;
      det_valid_q <= 1'b0;
    end else begin
      det_valid_q <= diff_valid_q;
      if (diff_valid_q) begin
        detector_q[diff_band_q] <= detector_q[diff_band_q] + detector_step;
        det_new_q               <= detector_q[diff_band_q] + detector_step;
        det_band_q              <= diff_band_q;
      end
    end
  end

  // Excess over the threshold
  logic signed [OverW-1:0] over;
  logic        [OverW-1:0] excess_q;
  band_t                   excess_band_q;
  logic                    excess_valid_q;

  assign over = OverW'(det_new_q >>> AcStateFrac) - threshold_q[det_band_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      excess_q       <= '0;
      excess_band_q  <= '0;
      excess_valid_q <= 1'b0;
    end else begin
      excess_valid_q <= det_valid_q;
      if (det_valid_q) begin
        excess_q      <= (over > 0) ? unsigned'(over) : '0;
        excess_band_q <= det_band_q;
      end
    end
  end

  // Slope times excess
  logic  [ReductionW-1:0] product_q;
  band_t                  product_band_q;
  logic                   product_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      product_q       <= '0;
      product_band_q  <= '0;
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= excess_valid_q;
      if (excess_valid_q) begin
        product_q      <= ReductionW'(excess_q) * ReductionW'(params_i[excess_band_q].slope);
        product_band_q <= excess_band_q;
      end
    end
  end

  logic  [ReductionW-1:0] reduction_q;
  band_t                  reduction_band_q;
  logic                   reduction_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reduction_q       <= '0;
      reduction_band_q  <= '0;
      reduction_valid_q <= 1'b0;
    end else begin
      reduction_valid_q <= product_valid_q;
      if (product_valid_q) begin
        reduction_q      <= (product_q + ReductionW'(1 << (SlopeFrac - 1))) >> SlopeFrac;
        reduction_band_q <= product_band_q;
      end
    end
  end

  // Band gain in the log domain. The reduction is at most about 11 log2 units, so the
  // gain always fits the exp2 input.
  logic signed [ReductionW:0] gain_wide;
  logic signed [    LogW-1:0] gain_q;
  logic                       gain_valid_q;
  band_t                      exp_band_q   [ExpLatency+1];

  always_comb begin
    gain_wide = (ReductionW + 1)'(params_i[reduction_band_q].gain) - signed'({1'b0, reduction_q});
  end

  logic unused_gain_top;
  assign unused_gain_top = ^gain_wide[ReductionW:LogW];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gain_q       <= '0;
      gain_valid_q <= 1'b0;
    end else begin
      gain_valid_q <= reduction_valid_q;
      if (reduction_valid_q) begin
        gain_q <= LogW'(gain_wide);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s <= ExpLatency; s++) begin
        exp_band_q[s] <= '0;
      end
    end else begin
      exp_band_q[0] <= reduction_band_q;
      for (int s = 1; s <= ExpLatency; s++) begin
        exp_band_q[s] <= exp_band_q[s-1];
      end
    end
  end

  logic                     mant_valid;
  logic        [ MantW-1:0] mant;
  logic signed [ShiftW-1:0] exponent;

  blw_exp2 u_exp2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(gain_valid_q),
      .x_i    (gain_q),
      .valid_o(mant_valid),
      .mant_o (mant),
      .shift_o(exponent)
  );

  // Scale the band
  logic signed [ProductW-1:0] scaled_q;
  logic        [      KW-1:0] scale_shift_q;
  band_t                      scaled_band_q;
  logic                       scaled_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scaled_q       <= '0;
      scale_shift_q  <= '0;
      scaled_band_q  <= '0;
      scaled_valid_q <= 1'b0;
    end else begin
      scaled_valid_q <= mant_valid;
      if (mant_valid) begin
        scaled_q      <= band_q[exp_band_q[ExpLatency]] * signed'({1'b0, mant});
        scale_shift_q <= KW'(MantFrac - int'(exponent));
        scaled_band_q <= exp_band_q[ExpLatency];
      end
    end
  end

  logic signed [RoundW-1:0] rounded_q;
  logic        [    KW-1:0] round_shift_q;
  band_t                    rounded_band_q;
  logic                     rounded_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rounded_q       <= '0;
      round_shift_q   <= '0;
      rounded_band_q  <= '0;
      rounded_valid_q <= 1'b0;
    end else begin
      rounded_valid_q <= scaled_valid_q;
      if (scaled_valid_q) begin
        rounded_q      <= RoundW'(scaled_q) + (RoundW'(1) <<< (scale_shift_q - KW'(1)));
        round_shift_q  <= scale_shift_q;
        rounded_band_q <= scaled_band_q;
      end
    end
  end

  // Saturate into the wide word
  logic signed [ RoundW-1:0] shifted;
  logic signed [AcWideW-1:0] out_q   [AcBands];
  logic                      valid_q;

  assign shifted = rounded_q >>> round_shift_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      for (int b = 0; b < AcBands; b++) begin
        out_q[b] <= '0;
      end
    end else begin
      valid_q <= rounded_valid_q && (rounded_band_q == band_t'(AcBands - 1));
      if (rounded_valid_q) begin
        if (shifted > RoundW'(WideMax)) begin
          out_q[rounded_band_q] <= WideMax;
        end else if (shifted < RoundW'(WideMin)) begin
          out_q[rounded_band_q] <= WideMin;
        end else begin
          out_q[rounded_band_q] <= AcWideW'(shifted);
        end
      end
    end
  end

  assign valid_o = valid_q;
  assign bands_o = {out_q[3], out_q[2], out_q[1], out_q[0]};

endmodule
