// Volume, limiter and MPO clamp of the acoustic path. The applied volume follows the
// host's volume by a fixed step per sample and drops to zero at once on a mute. The
// limiter compares log2 of the sample with log2 of the clamp level, takes a larger
// reduction in the same sample and releases by a right shift, and applies it through
// exp2. The clamp then bounds the 24-bit sample by the clamp level whatever came before.

module blw_ac_limit
  import blw_pkg::*;
  import blw_ac_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  logic signed [AcWideW-1:0] sample_i,
    input  logic        [ AcMpoW-1:0] mpo_i,
    input  logic        [        4:0] release_i,
    input  logic                      mute_i,
    input  logic        [ AcVolW-1:0] volume_i,
    output logic                      valid_o,
    output logic signed [SampleW-1:0] sample_o,
    output logic        [SampleW-1:0] clamp_o,
    output logic                      ramping_o,
    output logic                      limiting_o
);

  localparam int unsigned AppliedW = AcVolW + 1;
  localparam int unsigned VolumeFrac = AcVolW - 1;
  localparam int unsigned ClampProductW = 2 * AcMpoW;
  localparam int unsigned VolumeProductW = AcWideW + AppliedW + 1;
  localparam int unsigned ReductionW = LogW + AcStateFrac + 1;
  localparam int unsigned MantW = 16;
  localparam int unsigned MantFrac = 15;
  localparam int unsigned ShiftW = LogW - LogFrac;
  localparam int unsigned ProductW = AcWideW + MantW + 1;
  localparam int unsigned RoundW = ProductW + 1;
  localparam int unsigned KW = 6;
  localparam int unsigned OutW = AcWideW - AcWordFrac + 1;
  localparam int unsigned LogLatency = 4;
  localparam int unsigned ExpLatency = 3;

  typedef logic [AppliedW-1:0] applied_t;
  typedef logic signed [AcWideW-1:0] wide_t;
  typedef logic [ReductionW-1:0] reduction_t;

  localparam applied_t VolumeOne = applied_t'(AcVolOne);
  localparam applied_t VolumeStep = applied_t'(AcVolStep);
  localparam logic [ClampProductW-1:0] ClampScale = ClampProductW'(AcClampScale);
  localparam logic signed [VolumeProductW-1:0] VolumeHalf = VolumeProductW'(1 << (VolumeFrac - 1));

  // Stage valids. The sample's log2 leaves the shared unit at LevelStage and the
  // limit's one cycle later, and exp2 answers at ApplyStage.
  localparam int unsigned LevelStage = 2 + LogLatency;
  localparam int unsigned ApplyStage = LevelStage + 5 + ExpLatency;
  localparam int unsigned Stages = 2 + LogLatency + 5 + ExpLatency + 5;
  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], valid_i};
    end
  end

  // Volume ramp and clamp level
  applied_t                     target;
  applied_t                     applied_q;
  applied_t                     applied_next;
  wide_t                        input_q;
  logic     [ClampProductW-1:0] clamp_product_q;

  assign target = (volume_i > AcVolW'(AcVolOne)) ? VolumeOne : applied_t'(volume_i);

  always_comb begin
    applied_next = applied_q;
    if (mute_i) begin
      applied_next = '0;
    end else if (applied_q < target) begin
      applied_next = (target - applied_q > VolumeStep) ? applied_q + VolumeStep : target;
    end else if (applied_q > target) begin
      applied_next = (applied_q - target > VolumeStep) ? applied_q - VolumeStep : target;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      applied_q       <= '0;
      input_q         <= '0;
      clamp_product_q <= '0;
    end else if (valid_i) begin
      applied_q       <= applied_next;
      input_q         <= sample_i;
      clamp_product_q <= ClampProductW'(mpo_i) * ClampScale;
    end
  end

  // Volume product
  logic signed [VolumeProductW-1:0] volume_product_q;
  logic        [       SampleW-1:0] clamp_q;
  wide_t                            limit_word_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      volume_product_q <= '0;
      clamp_q          <= '0;
      limit_word_q     <= '0;
    end else if (stage_q[0]) begin
      volume_product_q <= input_q * signed'({1'b0, applied_q});
      clamp_q          <= SampleW'(clamp_product_q >> AcClampShift);
      limit_word_q     <= wide_t'(clamp_product_q >> AcClampShift) <<< AcWordFrac;
    end
  end

  // The volume is at most unity, so the scaled sample never leaves the wide word
  logic signed [VolumeProductW-1:0] volume_shifted;
  wide_t                            scaled_q;

  assign volume_shifted = (volume_product_q + VolumeHalf) >>> VolumeFrac;

  logic unused_volume_top;
  assign unused_volume_top = ^volume_shifted[VolumeProductW-1:AcWideW];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scaled_q <= '0;
    end else if (stage_q[1]) begin
      scaled_q <= wide_t'(volume_shifted);
    end
  end

  // log2 of the sample (stage 2) and of the limit (stage 3) through one unit
  logic [AcWideW-1:0] log_in;
  logic               log_valid;
  logic [   LogW-1:0] log_out;
  logic [   LogW-1:0] level_q;

  always_comb begin
    if (stage_q[2]) begin
      log_in = scaled_q[AcWideW-1] ? AcWideW'(-scaled_q) : AcWideW'(scaled_q);
    end else begin
      log_in = AcWideW'(limit_word_q);
    end
  end

  blw_log2 #(
      .InW(AcWideW)
  ) u_log2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(stage_q[2] || stage_q[3]),
      .x_i    (log_in),
      .valid_o(log_valid),
      .y_o    (log_out)
  );


  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (stage_q[LevelStage]) begin
      level_q <= log_out;
    end
  end

  // Needed reduction
  logic signed [LogW:0] over;
  reduction_t           needed_q;

  assign over = signed'({1'b0, level_q}) - signed'({1'b0, log_out});

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      needed_q <= '0;
    end else if (stage_q[LevelStage+1]) begin
      needed_q <= (over > 0) ? reduction_t'(unsigned'(over)) << AcStateFrac : '0;
    end
  end

  // Reduction state: instant attack, release by a right shift
  reduction_t reduction_q;
  reduction_t gap_q;
  logic       attack_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gap_q       <= '0;
      attack_q    <= 1'b0;
      reduction_q <= '0;
    end else begin
      if (stage_q[LevelStage+2]) begin
        attack_q <= needed_q > reduction_q;
        gap_q    <= reduction_q - needed_q;
      end
      if (stage_q[LevelStage+3]) begin
        reduction_q <= attack_q ? needed_q : reduction_q - (gap_q >> release_i);
      end
    end
  end

  // Apply through exp2
  logic signed [  LogW-1:0] exp_in_q;
  logic                     mant_valid;
  logic        [ MantW-1:0] mant;
  logic signed [ShiftW-1:0] exponent;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      exp_in_q <= '0;
    end else if (stage_q[LevelStage+4]) begin
      exp_in_q <= -signed'(LogW'(reduction_q >> AcStateFrac));
    end
  end

  blw_exp2 u_exp2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(stage_q[LevelStage+5]),
      .x_i    (exp_in_q),
      .valid_o(mant_valid),
      .mant_o (mant),
      .shift_o(exponent)
  );

  logic signed [ProductW-1:0] limited_q;
  logic        [      KW-1:0] limit_shift_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      limited_q     <= '0;
      limit_shift_q <= '0;
    end else if (mant_valid) begin
      limited_q     <= scaled_q * signed'({1'b0, mant});
      limit_shift_q <= KW'(MantFrac - int'(exponent));
    end
  end

  logic signed [RoundW-1:0] limit_round_q;
  logic        [    KW-1:0] limit_round_shift_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      limit_round_q       <= '0;
      limit_round_shift_q <= '0;
    end else if (stage_q[ApplyStage+1]) begin
      limit_round_q       <= RoundW'(limited_q) + (RoundW'(1) <<< (limit_shift_q - KW'(1)));
      limit_round_shift_q <= limit_shift_q;
    end
  end

  // The limiter gain is at most unity, so no saturation is needed here
  logic signed [RoundW-1:0] limit_shifted;
  wide_t                    limited_word_q;

  assign limit_shifted = limit_round_q >>> limit_round_shift_q;

  logic unused_limit_top;
  assign unused_limit_top = ^limit_shifted[RoundW-1:AcWideW];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      limited_word_q <= '0;
    end else if (stage_q[ApplyStage+2]) begin
      limited_word_q <= wide_t'(limit_shifted);
    end
  end

  // Back to sample units, then clamp and mute
  logic signed [   OutW-1:0] out_wide_q;
  logic signed [   OutW-1:0] clamp_wide;
  logic signed [   OutW-1:0] clamp_low_q;
  logic signed [SampleW-1:0] sample_q;
  logic                      valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_wide_q <= '0;
    end else if (stage_q[ApplyStage+3]) begin
      out_wide_q <= OutW'((AcWideW + 1)'(limited_word_q) + (AcWideW + 1)'(1 << (AcWordFrac - 1)) >>>
                          AcWordFrac);
    end
  end

  assign clamp_wide = signed'(OutW'(clamp_q));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clamp_low_q <= '0;
    end else if (stage_q[1]) begin
      clamp_low_q <= -clamp_wide;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      sample_q <= '0;
    end else begin
      valid_q <= stage_q[ApplyStage+4];
      if (stage_q[ApplyStage+4]) begin
        if (mute_i) begin
          sample_q <= '0;
        end else if (out_wide_q > clamp_wide) begin
          sample_q <= SampleW'(clamp_wide);
        end else if (out_wide_q < clamp_low_q) begin
          sample_q <= SampleW'(clamp_low_q);
        end else begin
          sample_q <= SampleW'(out_wide_q);
        end
      end
    end
  end

  // Status
  logic ramping_q;
  logic limiting_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ramping_q  <= 1'b0;
      limiting_q <= 1'b0;
    end else begin
      ramping_q  <= applied_q < target;
      limiting_q <= reduction_q != '0;
    end
  end

  // The stage counter already times the log2 results
  logic unused_log_valid;
  assign unused_log_valid = log_valid;

  assign valid_o    = valid_q;
  assign sample_o   = sample_q;
  assign clamp_o    = clamp_q;
  assign ramping_o  = ramping_q;
  assign limiting_o = limiting_q;

endmodule
