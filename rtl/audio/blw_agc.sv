// Broadband AGC with a fast and a slow level detector in the log2 domain. The
// selected input's magnitude goes through blw_log2, each detector moves toward it
// by a right shift (attack when rising, release when falling), and each detector
// level above the threshold gives an attenuation of slope times the excess. The
// larger attenuation is applied through blw_exp2 and one multiplier. While the
// binaural link pairs our sample we apply the linked attenuation instead, and after
// the pairing ends we hold the last linked value and let it decay, applying whichever
// of it and our own attenuation is larger until ours reaches it.

module blw_agc
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    blw_map_if.unit map,
    blw_sample_if.rx mic,
    blw_sample_if.rx aux,
    blw_bin_if.agc bin,
    blw_sample_if.tx out
);

  localparam int unsigned WeightW = 8;
  localparam int unsigned MixW = SampleW + WeightW + 2;
  localparam int unsigned DetFrac = 16;
  localparam int unsigned DetW = LogW + DetFrac + 2;
  localparam int unsigned OverW = LogW + 2;
  localparam int unsigned SlopeFrac = 8;
  localparam int unsigned SlopeW = 8;
  localparam int unsigned ExcessW = OverW + SlopeW;
  localparam int unsigned ShiftW = LogW - LogFrac;
  localparam int unsigned MantW = 16;
  localparam int unsigned MantFrac = 15;
  localparam int unsigned ScaledW = SampleW + MantW + 1;
  localparam int unsigned MaxShift = ScaledW + 1;
  localparam int unsigned OutShiftW = $clog2(MaxShift + 1);
  localparam int unsigned RoundW = MaxShift + 1;
  localparam int MinGainShift = int'(MantFrac) - int'(MaxShift);
  localparam int unsigned LevelIntW = LogW - LogFrac;
  localparam int unsigned LevelOffset = SampleW - 18;
  localparam logic [AgcAttenW-1:0] AttenMax = AgcAttenW'(AgcAttenMax);

  typedef logic signed [DetW-1:0] det_t;
  typedef logic signed [OverW-1:0] over_t;
  typedef logic [ExcessW-1:0] excess_t;
  typedef logic [AgcAttenW-1:0] atten_t;

  logic signed [SampleW-1:0] aux_q;
  logic signed [SampleW-1:0] input_q;
  logic input_valid_q;
  logic [SampleW-1:0] magnitude;
  logic level_valid;
  logic [LogW-1:0] level;
  logic [LogW-1:0] level_scaled;
  det_t level_wide;

  det_t fast_diff_q;
  det_t slow_diff_q;
  logic diff_valid_q;
  det_t fast_q;
  det_t slow_q;
  logic detect_valid_q;
  over_t fast_over_q;
  over_t slow_over_q;
  logic over_valid_q;
  excess_t fast_excess_q;
  excess_t slow_excess_q;
  logic excess_valid_q;
  atten_t fast_atten_q;
  atten_t slow_atten_q;
  logic fast_larger_q;
  logic atten_valid_q;

  atten_t own_atten;
  atten_t hold_q;
  logic hold_active_q;
  logic linked;
  logic hold_larger;
  atten_t hold_shifted;
  atten_t hold_step;
  logic signed [LogW-1:0] applied_gain_q;
  logic gain_in_valid_q;

  logic gain_valid;
  logic [MantW-1:0] gain_mant;
  logic signed [ShiftW-1:0] gain_shift;
  logic signed [ScaledW-1:0] scaled_q;
  logic [OutShiftW-1:0] out_shift_q;
  logic scaled_valid_q;
  logic signed [RoundW-1:0] rounded_q;
  logic [OutShiftW-1:0] round_shift_q;
  logic rounded_valid_q;
  logic out_valid_q;
  logic signed [SampleW-1:0] out_q;

  logic signed [MixW-1:0] mix_sum;
  logic signed [SampleW-1:0] selected;

  function automatic det_t track_step(input det_t state, input det_t diff, input logic [4:0] attack,
                                      input logic [4:0] release_shift);
    if (diff > 0) begin
      return state + (diff >>> attack);
    end
    return state + (diff >>> release_shift);
  endfunction

  function automatic excess_t excess(input over_t over, input logic [SlopeW-1:0] slope);
    if (over <= 0) begin
      return '0;
    end
    return ExcessW'(unsigned'(over)) * ExcessW'(slope);
  endfunction

  function automatic atten_t attenuation(input excess_t value);
    excess_t rounded;
    rounded = (value + ExcessW'(1 << (SlopeFrac - 1))) >> SlopeFrac;
    if (rounded >= ExcessW'(AttenMax)) begin
      return AttenMax;
    end
    return AgcAttenW'(rounded);
  endfunction

  function automatic logic signed [SampleW-1:0] saturate(input logic signed [RoundW-1:0] value);
    if (value > RoundW'(2 ** (SampleW - 1) - 1)) begin
      return {1'b0, {(SampleW - 1) {1'b1}}};
    end else if (value < -RoundW'(2 ** (SampleW - 1))) begin
      return {1'b1, {(SampleW - 1) {1'b0}}};
    end
    return value[SampleW-1:0];
  endfunction

  // Auxiliary sample, latest one
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aux_q <= '0;
    end else if (aux.valid) begin
      aux_q <= aux.data;
    end
  end

  // Input select
  assign mix_sum = MixW'(mic.data) * MixW'($signed(
      {1'b0, 9'(256 - map.fields.mix_aux_weight)}
  )) + MixW'(aux_q) * MixW'($signed(
      {1'b0, map.fields.mix_aux_weight}
  ));

  always_comb begin
    unique case (map.fields.input_src)
      SrcAux:  selected = aux_q;
      SrcMix:  selected = SampleW'((mix_sum + MixW'(1 << (WeightW - 1))) >>> WeightW);
      default: selected = mic.data;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      input_valid_q <= 1'b0;
      input_q <= '0;
    end else begin
      input_valid_q <= mic.valid;
      if (mic.valid) begin
        input_q <= selected;
      end
    end
  end

  // Level in log2
  assign magnitude = input_q[SampleW-1] ? SampleW'(-input_q) : SampleW'(input_q);

  blw_log2 #(
      .InW(SampleW)
  ) u_log2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(input_valid_q),
      .x_i    (magnitude),
      .valid_o(level_valid),
      .y_o    (level)
  );

  // Level at the 18-bit sample scale
  // The map's threshold and the detectors keep their meaning from 18-bit samples,
  // so the level drops by the added bits and stays at zero below one old LSB.
  always_comb begin
    if (level[LogW-1:LogFrac] >= LevelIntW'(LevelOffset)) begin
      level_scaled = {level[LogW-1:LogFrac] - LevelIntW'(LevelOffset), level[LogFrac-1:0]};
    end else begin
      level_scaled = '0;
    end
  end

  assign level_wide = det_t'({level_scaled, {DetFrac{1'b0}}});

  // Detector distance to the level
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fast_diff_q  <= '0;
      slow_diff_q  <= '0;
      diff_valid_q <= 1'b0;
    end else begin
      diff_valid_q <= level_valid;
      if (level_valid) begin
        fast_diff_q <= level_wide - fast_q;
        slow_diff_q <= level_wide - slow_q;
      end
    end
  end

  // Detector step
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fast_q <= '0;
      slow_q <= '0;
      detect_valid_q <= 1'b0;
    end else begin
      detect_valid_q <= diff_valid_q;
      if (diff_valid_q) begin
        fast_q <= track_step(
            fast_q, fast_diff_q, map.fields.agc_fast_attack, map.fields.agc_fast_release
        );
        slow_q <= track_step(
            slow_q, slow_diff_q, map.fields.agc_slow_attack, map.fields.agc_slow_release
        );
      end
    end
  end

  // Excess over the threshold
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fast_over_q  <= '0;
      slow_over_q  <= '0;
      over_valid_q <= 1'b0;
    end else begin
      over_valid_q <= detect_valid_q;
      if (detect_valid_q) begin
        fast_over_q <= OverW'(fast_q >>> DetFrac) - OverW'(map.fields.agc_threshold);
        slow_over_q <= OverW'(slow_q >>> DetFrac) - OverW'(map.fields.agc_threshold);
      end
    end
  end

  // Compression
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fast_excess_q  <= '0;
      slow_excess_q  <= '0;
      excess_valid_q <= 1'b0;
    end else begin
      excess_valid_q <= over_valid_q;
      if (over_valid_q) begin
        fast_excess_q <= excess(fast_over_q, map.fields.agc_slope);
        slow_excess_q <= excess(slow_over_q, map.fields.agc_slope);
      end
    end
  end

  // Attenuation of each detector
  // Rounding keeps the order of the two excesses, so comparing them beside the
  // rounding adds picks the same detector as comparing the rounded values would.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fast_atten_q  <= '0;
      slow_atten_q  <= '0;
      fast_larger_q <= 1'b0;
      atten_valid_q <= 1'b0;
    end else begin
      atten_valid_q <= excess_valid_q;
      if (excess_valid_q) begin
        fast_atten_q  <= attenuation(fast_excess_q);
        slow_atten_q  <= attenuation(slow_excess_q);
        fast_larger_q <= fast_excess_q > slow_excess_q;
      end
    end
  end

  assign own_atten = fast_larger_q ? fast_atten_q : slow_atten_q;

  // Linked, held or own attenuation
  assign linked = bin.link_active;
  assign hold_larger = hold_active_q && map.fields.agc_link && (hold_q > own_atten);

  // The step never drops below one, so a hold that our own attenuation does not reach
  // still runs down to zero and ends.
  assign hold_shifted = hold_q >> map.fields.agc_slow_release;
  assign hold_step = (hold_shifted == '0) ? AgcAttenW'(1) : hold_shifted;

  // The three negations sit beside the compare, not behind it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      applied_gain_q <= '0;
      gain_in_valid_q <= 1'b0;
      hold_q <= '0;
      hold_active_q <= 1'b0;
    end else begin
      gain_in_valid_q <= atten_valid_q;
      if (atten_valid_q) begin
        if (linked) begin
          applied_gain_q <= -LogW'(bin.linked_atten);
          hold_q <= bin.linked_atten;
          hold_active_q <= 1'b1;
        end else if (hold_larger) begin
          applied_gain_q <= -LogW'(hold_q);
          hold_q <= hold_q - hold_step;
        end else begin
          applied_gain_q <= -LogW'(own_atten);
          hold_q <= '0;
          hold_active_q <= 1'b0;
        end
      end
    end
  end

  blw_exp2 u_exp2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(gain_in_valid_q),
      .x_i    (applied_gain_q),
      .valid_o(gain_valid),
      .mant_o (gain_mant),
      .shift_o(gain_shift)
  );

  // Apply the gain
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scaled_valid_q <= 1'b0;
      scaled_q <= '0;
      out_shift_q <= '0;
    end else begin
      scaled_valid_q <= gain_valid;
      if (gain_valid) begin
        scaled_q <= ScaledW'(input_q) * ScaledW'($signed({1'b0, gain_mant}));
        if (int'(gain_shift) < MinGainShift) begin
          out_shift_q <= OutShiftW'(MaxShift);
        end else begin
          out_shift_q <= OutShiftW'(MantFrac - gain_shift);
        end
      end
    end
  end

  // Round half up, the shift being at least 15
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rounded_valid_q <= 1'b0;
      rounded_q <= '0;
      round_shift_q <= '0;
    end else begin
      rounded_valid_q <= scaled_valid_q;
      if (scaled_valid_q) begin
        rounded_q <= RoundW'(scaled_q) + ((RoundW'(1) << out_shift_q) >> 1);
        round_shift_q <= out_shift_q;
      end
    end
  end

  // Shift and saturate
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else begin
      out_valid_q <= rounded_valid_q;
      if (rounded_valid_q) begin
        out_q <= saturate(rounded_q >>> round_shift_q);
      end
    end
  end

  // Own attenuation to the binaural link
  assign bin.own_valid = atten_valid_q;
  assign bin.own_atten = own_atten;
  assign bin.agc_link = map.fields.agc_link;

  assign out.valid = out_valid_q;
  assign out.data = out_q;

endmodule
