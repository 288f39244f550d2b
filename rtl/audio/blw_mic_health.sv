// Microphone health monitor. Stuck counts PDM bits without a transition, saturated
// counts slots with a sample at or above the map level, and mismatch compares the
// two smoothed levels on a coarse log2 scale (16 steps per octave). Every flag is
// evaluated once per slot, set at once and cleared after the recovery hold, and a
// mismatch excludes only the quieter microphone.

module blw_mic_health
  import blw_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           front_bit_valid_i,
    input  logic                           front_bit_i,
    input  logic                           rear_bit_valid_i,
    input  logic                           rear_bit_i,
    input  logic                           sample_valid_i,
    input  logic signed    [  SampleW-1:0] front_i,
    input  logic signed    [  SampleW-1:0] rear_i,
           blw_map_if.unit                 map,
    output logic           [          1:0] excluded_o,
    output logic                           event_valid_o,
    output logic           [EventArgW-1:0] event_arg_o
);

  localparam int unsigned NumMics = 2;
  localparam int unsigned CountW = 16;
  localparam int unsigned LevelShift = 8;
  // mic_sat_level counts two LSBs of an 18-bit sample
  localparam int unsigned SatShift = SampleW - 17;
  localparam int unsigned LevelAccW = SampleW + LevelShift;
  localparam int unsigned MsbW = $clog2(LevelAccW);
  localparam int unsigned LogFracW = 4;
  localparam int unsigned CoarseLogW = MsbW + LogFracW;
  localparam int unsigned FlagsW = 6;

  typedef logic [CountW-1:0] count_t;

  logic [NumMics-1:0] bit_valid;
  logic [NumMics-1:0] bit_value;
  logic signed [SampleW-1:0] sample[NumMics];

  logic [NumMics-1:0] last_bit_q;
  count_t stuck_run_q[NumMics];
  count_t sat_run_q[NumMics];
  count_t healthy_run_q[NumMics];
  logic [LevelAccW-1:0] level_acc_q[NumMics];
  logic [CoarseLogW-1:0] coarse_log_q[NumMics];
  logic [NumMics-1:0] stuck_cond_q;
  logic [NumMics-1:0] sat_cond_q;
  logic [NumMics-1:0] stuck_flag_q;
  logic [NumMics-1:0] sat_flag_q;
  count_t mismatch_run_q;
  count_t mismatch_clear_q;
  logic mismatch_flag_q;
  logic quiet_rear_q;
  logic [1:0] eval_q;
  logic [FlagsW-1:0] flags_q;
  logic event_q;

  logic checks_on;
  logic [SampleW-1:0] magnitude[NumMics];
  logic [CoarseLogW-1:0] coarse_log[NumMics];
  logic [CoarseLogW:0] log_distance;
  logic mismatch_cond;
  logic [FlagsW-1:0] flags;
  logic [NumMics-1:0] excluded;

  function automatic count_t count_up(input count_t value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  assign checks_on = map.valid;
  assign bit_valid = {rear_bit_valid_i, front_bit_valid_i};
  assign bit_value = {rear_bit_i, front_bit_i};
  assign sample[0] = front_i;
  assign sample[1] = rear_i;

  // Stuck detection on the PDM bits
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_bit_q <= '0;
      for (int unsigned m = 0; m < NumMics; m++) begin
        stuck_run_q[m] <= '0;
      end
    end else begin
      for (int unsigned m = 0; m < NumMics; m++) begin
        if (bit_valid[m]) begin
          last_bit_q[m] <= bit_value[m];
          if (bit_value[m] != last_bit_q[m]) begin
            stuck_run_q[m] <= '0;
          end else begin
            stuck_run_q[m] <= count_up(stuck_run_q[m]);
          end
        end
      end
    end
  end

  // Sample statistics, first cycle after the sample
  always_comb begin
    for (int unsigned m = 0; m < NumMics; m++) begin
      magnitude[m] = sample[m][SampleW-1] ? SampleW'(-sample[m]) : SampleW'(sample[m]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      eval_q <= '0;
      stuck_cond_q <= '0;
      sat_cond_q <= '0;
      for (int unsigned m = 0; m < NumMics; m++) begin
        sat_run_q[m]   <= '0;
        level_acc_q[m] <= '0;
      end
    end else begin
      eval_q <= {eval_q[0], sample_valid_i};
      if (sample_valid_i) begin
        for (int unsigned m = 0; m < NumMics; m++) begin
          level_acc_q[m] <= level_acc_q[m] - (level_acc_q[m] >> LevelShift)
              + LevelAccW'(magnitude[m]);
          if (magnitude[m] >= SampleW'({map.fields.mic_sat_level, SatShift'(0)})) begin
            sat_run_q[m] <= count_up(sat_run_q[m]);
            sat_cond_q[m] <= checks_on && (map.fields.mic_sat_count != '0) && (count_up(
                sat_run_q[m]
            ) >= map.fields.mic_sat_count);
          end else begin
            sat_run_q[m]  <= '0;
            sat_cond_q[m] <= 1'b0;
          end
          stuck_cond_q[m] <= checks_on && (map.fields.mic_stuck_clocks != '0)
              && (stuck_run_q[m] >= map.fields.mic_stuck_clocks);
        end
      end
    end
  end

  // Coarse log2 of the smoothed levels, second cycle
  always_comb begin
    for (int unsigned m = 0; m < NumMics; m++) begin
      logic [MsbW-1:0] msb;
      logic [LogFracW-1:0] fraction;
      msb = '0;
      for (int unsigned b = 0; b < LevelAccW; b++) begin
        if (level_acc_q[m][b]) begin
          msb = MsbW'(b);
        end
      end
      fraction = LogFracW'({level_acc_q[m], {LogFracW{1'b0}}} >> msb);
      coarse_log[m] = {msb, fraction};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned m = 0; m < NumMics; m++) begin
        coarse_log_q[m] <= '0;
      end
    end else if (eval_q[0]) begin
      for (int unsigned m = 0; m < NumMics; m++) begin
        coarse_log_q[m] <= coarse_log[m];
      end
    end
  end

  // Flags, third cycle
  // A stuck or saturated microphone is not compared, because the other one would
  // then look quiet and be excluded as well.
  always_comb begin
    if (coarse_log_q[0] >= coarse_log_q[1]) begin
      log_distance = {1'b0, coarse_log_q[0]} - {1'b0, coarse_log_q[1]};
    end else begin
      log_distance = {1'b0, coarse_log_q[1]} - {1'b0, coarse_log_q[0]};
    end
    mismatch_cond = checks_on && (map.fields.mic_mismatch != '0)
        && (stuck_flag_q == '0) && (sat_flag_q == '0)
        && (log_distance > (CoarseLogW + 1)'(map.fields.mic_mismatch));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stuck_flag_q <= '0;
      sat_flag_q <= '0;
      mismatch_run_q <= '0;
      mismatch_clear_q <= '0;
      mismatch_flag_q <= 1'b0;
      quiet_rear_q <= 1'b0;
      for (int unsigned m = 0; m < NumMics; m++) begin
        healthy_run_q[m] <= '0;
      end
    end else if (eval_q[1]) begin
      for (int unsigned m = 0; m < NumMics; m++) begin
        if (stuck_cond_q[m] || sat_cond_q[m]) begin
          healthy_run_q[m] <= '0;
          stuck_flag_q[m] <= stuck_flag_q[m] || stuck_cond_q[m];
          sat_flag_q[m] <= sat_flag_q[m] || sat_cond_q[m];
        end else begin
          healthy_run_q[m] <= count_up(healthy_run_q[m]);
          if (count_up(healthy_run_q[m]) >= map.fields.mic_recovery_hold) begin
            stuck_flag_q[m] <= 1'b0;
            sat_flag_q[m]   <= 1'b0;
          end
        end
      end
      if (mismatch_cond) begin
        mismatch_run_q   <= count_up(mismatch_run_q);
        mismatch_clear_q <= '0;
        if (!mismatch_flag_q && (count_up(mismatch_run_q) >= map.fields.mic_mismatch_hold)) begin
          mismatch_flag_q <= 1'b1;
          quiet_rear_q <= (coarse_log_q[1] < coarse_log_q[0]);
        end
      end else begin
        mismatch_run_q   <= '0;
        mismatch_clear_q <= count_up(mismatch_clear_q);
        if (count_up(mismatch_clear_q) >= map.fields.mic_recovery_hold) begin
          mismatch_flag_q <= 1'b0;
        end
      end
    end
  end

  // Exclusion and change events
  assign excluded[0] = stuck_flag_q[0] || sat_flag_q[0] || (mismatch_flag_q && !quiet_rear_q);
  assign excluded[1] = stuck_flag_q[1] || sat_flag_q[1] || (mismatch_flag_q && quiet_rear_q);
  assign flags = {
    mismatch_flag_q && quiet_rear_q,
    mismatch_flag_q,
    sat_flag_q[1],
    stuck_flag_q[1],
    sat_flag_q[0],
    stuck_flag_q[0]
  };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flags_q <= '0;
      event_q <= 1'b0;
    end else begin
      flags_q <= flags;
      event_q <= (flags != flags_q);
    end
  end

  assign excluded_o = excluded;
  assign event_valid_o = event_q;
  assign event_arg_o = EventArgW'({excluded, flags_q});

endmodule
