// Acoustic forward path testbench: every receiver sample against the bit-true model,
// levels against the double-precision model, and the figures of the unit's targets

module tb_ac_path;
  import blw_pkg::*;

  localparam int unsigned MaxSamples = 65536;
  localparam int unsigned MaxParams = 64;
  localparam int unsigned MaxEvents = 64;
  localparam int unsigned MaxChecks = 128;
  localparam int unsigned ParamFields = 27;
  localparam int unsigned SampleFields = 18;
  localparam int unsigned SampleSpacing = 300;
  localparam int unsigned Latency = 179;
  localparam int unsigned LateMuteOffset = Latency - 5;
  localparam int unsigned ResetOffsetXover = 60;
  localparam int unsigned ResetOffsetLimit = Latency - 8;
  localparam int unsigned ResetOffsetError = 4;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned AlignClearCycles = 256;
  localparam int unsigned HilbertCentre = 23;
  localparam int unsigned AlignWindow = 100;
  localparam real LevelTolerance = 0.5;
  localparam real ShiftMinimum = 20.0;
  localparam longint unsigned MaxCycles = 64'd40_000_000;

  logic clk;
  logic rst_n;
  logic dp_rst_n;

  blw_tick_if tick ();
  blw_map_if map ();
  blw_sample_if beam ();
  blw_sample_if rcv_sample ();
  blw_ac_ctrl_if ac_ctrl ();
  blw_event_if events ();

  blw_ac_path u_dut (
      .clk_i     (clk),
      .rst_ni    (dp_rst_n),
      .blk_rst_ni(rst_n),
      .tick      (tick),
      .map       (map),
      .beam      (beam),
      .rcv_sample(rcv_sample),
      .ac_ctrl   (ac_ctrl),
      .events    (events)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Timebase and control inputs the unit does not use
  initial begin
    tick.pdm_clk = 1'b0;
    tick.pdm_fall_en = 1'b0;
    tick.pdm_rise_en = 1'b0;
    tick.slot_tick = 1'b0;
    tick.slot_phase = '0;
    tick.chip_en = 1'b0;
    tick.bit_en = 1'b0;
    tick.bt_sample_en = 1'b0;
    tick.compute_tick = 1'b0;
    tick.playout_tick = 1'b0;
    tick.slot_count = '0;
    tick.frame_count = '0;
    ac_ctrl.afc_freeze = 1'b0;
    ac_ctrl.afc_restart = 1'b0;
    ac_ctrl.tap_index = '0;
    map.valid = 1'b1;
    map.bank = 1'b0;
    map.derived = '0;
    map.elec_disable = '0;
  end

  // Stimulus and expectations from gen.py
  int param_table[MaxParams][ParamFields];
  int sample_table[MaxSamples][SampleFields];
  int event_code[MaxEvents];
  int event_arg[MaxEvents];
  string check_kind[MaxChecks];
  int check_a[MaxChecks];
  int check_b[MaxChecks];
  int check_c[MaxChecks];
  real check_level[MaxChecks];
  string check_label[MaxChecks];
  int num_samples;
  int num_params;
  int num_events;
  int num_checks;

  // Results
  int out_value[MaxSamples];
  bit out_seen[MaxSamples];
  bit out_ramping[MaxSamples];
  int errors;
  int checks;
  longint unsigned cycle;
  int current_index;
  int pending_index[$];
  longint unsigned pending_cycle[$];
  int events_seen;
  int lost_events;
  int double_strobes;
  int expected_doubles;
  real worst_clamp_ratio;
  real worst_level_error;
  int clamp_hits;
  int matched;

  function automatic map_ac_t to_map(input int pid);
    map_ac_t ac;
    ac = '0;
    ac.enable = 1'b1;
    ac.align_delay = AcAlignAddrW'(param_table[pid][0]);
    for (int x = 0; x < AcXovers; x++) begin
      ac.xover[x] = AcXoverCodeW'(param_table[pid][1+x]);
    end
    ac.shift_hz = 5'(param_table[pid][4]);
    ac.lim_release = 5'(param_table[pid][5]);
    ac.mpo = AcMpoW'(param_table[pid][6]);
    for (int b = 0; b < AcBands; b++) begin
      ac.band[b].gain = GainW'(param_table[pid][7+5*b]);
      ac.band[b].threshold = GainW'(param_table[pid][8+5*b]);
      ac.band[b].slope = 8'(param_table[pid][9+5*b]);
      ac.band[b].attack_shift = 5'(param_table[pid][10+5*b]);
      ac.band[b].release_shift = 5'(param_table[pid][11+5*b]);
    end
    return ac;
  endfunction

  function automatic int clamp_of(input int pid);
    longint product;
    product = longint'(param_table[pid][6]) * longint'(AcClampScale);
    return int'(product >>> 9);
  endfunction

  function automatic int sext24(input int value);
    return (value >= (1 << 23)) ? value - (1 << 24) : value;
  endfunction

  // Cycle count, output checks and latency
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    int index;
    int expected;
    int magnitude;
    int clamp;
    if (dp_rst_n && rcv_sample.valid) begin
      checks++;
      if (pending_index.size() == 0) begin
        errors++;
        $error("receiver sample without a beam sample");
      end else begin
        index = pending_index.pop_front();
        if (cycle - pending_cycle.pop_front() != Latency) begin
          errors++;
          $error("sample %0d: receiver sample not %0d cycles after its beam sample", index,
                 Latency);
        end
        out_value[index] = int'(rcv_sample.data);
        out_seen[index] = 1'b1;
        out_ramping[index] = ac_ctrl.ramping;
        expected = sext24(sample_table[index][14]);
        if (sample_table[index][13] == 0) begin
          errors++;
          $error("sample %0d: the model lost this sample to a reset", index);
        end else if (int'(rcv_sample.data) != expected) begin
          errors++;
          if (errors < 20) begin
            $error("sample %0d: receiver %0d, model %0d", index, rcv_sample.data, expected);
          end
        end else begin
          matched++;
        end
        if (ac_ctrl.ramping !== sample_table[index][15][0] ||
            ac_ctrl.limiting !== sample_table[index][16][0]) begin
          errors++;
          if (errors < 20) begin
            $error("sample %0d: ramping %0b limiting %0b, model %0d %0d", index, ac_ctrl.ramping,
                   ac_ctrl.limiting, sample_table[index][15], sample_table[index][16]);
          end
        end
        clamp = clamp_of(sample_table[index][1]);
        magnitude = (rcv_sample.data < 0) ? -int'(rcv_sample.data) : int'(rcv_sample.data);
        if (magnitude > clamp) begin
          errors++;
          $error("sample %0d: magnitude %0d above the clamp level %0d", index, magnitude, clamp);
        end
        if (clamp > 0 && real'(magnitude) / real'(clamp) > worst_clamp_ratio) begin
          worst_clamp_ratio = real'(magnitude) / real'(clamp);
        end
        if (clamp > 0 && magnitude == clamp) begin
          clamp_hits++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (dp_rst_n && beam.valid) begin
      pending_index.push_back(current_index);
      pending_cycle.push_back(cycle);
    end
  end

  // Events, taken in one cycle of three unless a sample holds the port. The log and the
  // AC_FAULT strobe count run on the block reset, through a soft reset.
  logic hold_events;

  assign events.ready = (cycle % 3 == 0) && !hold_events;

  always @(posedge clk) begin
    if (rst_n) begin
      lost_events += int'(events.lost);
      if (ac_ctrl.fault_align_ram) begin
        double_strobes++;
      end
      if (events.valid && events.ready) begin
        checks++;
        if (events_seen >= num_events) begin
          errors++;
          $error("unexpected event %02x arg %06x", events.evt.code, events.evt.arg);
        end else if (int'(events.evt.code) != event_code[events_seen] ||
                     int'(events.evt.arg) != event_arg[events_seen]) begin
          errors++;
          $error("event %0d: %02x arg %06x, model %02x arg %06x", events_seen, events.evt.code,
                 events.evt.arg, event_code[events_seen], event_arg[events_seen]);
        end
        events_seen++;
      end
    end
  end

  // A soft reset of kind 3 starts in the cycle that reports the read error of the sample
  // before, so its first cycle must carry that report
  logic dp_rst_q;
  int   error_resets;
  int   error_reset_hits;

  always @(posedge clk) begin
    dp_rst_q <= dp_rst_n;
    if (rst_n && !dp_rst_n && dp_rst_q && (ac_ctrl.fault_align_ram || u_dut.align_single)) begin
      error_reset_hits++;
    end
  end

  // RAM clear length after every reset
  int init_cycles;
  int init_runs;
  int resets_planned;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      init_cycles <= 0;
    end else if (ac_ctrl.align_init) begin
      init_cycles <= init_cycles + 1;
    end else if (init_cycles != 0) begin
      checks++;
      init_runs++;
      if (init_cycles != AlignClearCycles) begin
        errors++;
        $error("alignment RAM clear took %0d cycles", init_cycles);
      end
      init_cycles <= 0;
    end
  end

  task automatic apply_controls(input int n);
    map.fields.ac = to_map(sample_table[n][1]);
    ac_ctrl.rcv_mute = sample_table[n][2][0];
    ac_ctrl.volume = AcVolW'(sample_table[n][3]);
  endtask

  task automatic plant_flips(input int n);
    for (int f = 0; f < sample_table[n][6]; f++) begin
      u_dut.u_align.u_ram.g_macro_256.u_macro.flip_bit(sample_table[n][7+2*f],
                                                       sample_table[n][8+2*f]);
    end
  endtask

  task automatic send(input int n);
    hold_events <= sample_table[n][17][0];
    beam.valid  <= 1'b1;
    beam.data   <= SampleW'(sample_table[n][0]);
    @(posedge clk);
    beam.valid <= 1'b0;
  endtask

  // Measurements on the receiver samples
  task automatic measure_level(input int k);
    real sum;
    real level;
    real error;
    sum = 0.0;
    for (int n = check_a[k]; n < check_a[k] + check_b[k]; n++) begin
      sum += real'(out_value[n]) * real'(out_value[n]);
    end
    level = 10.0 * $log10(sum / real'(check_b[k]) / (2.0 ** 46) + 1.0e-30);
    error = level - check_level[k];
    if (error < 0) error = -error;
    if (error > worst_level_error) worst_level_error = error;
    checks++;
    if (error > LevelTolerance) begin
      errors++;
      $error("%s: %.3f dBFS, double-precision model %.3f dBFS", check_label[k], level,
             check_level[k]);
    end
    $display("level %s RTL %8.3f dBFS  model %8.3f dBFS  difference %.3f dB", check_label[k],
             level, check_level[k], error);
  endtask

  function automatic real tone_power(input int start, input int length, input real freq);
    real re;
    real im;
    re = 0.0;
    im = 0.0;
    for (int n = 0; n < length; n++) begin
      re += real'(out_value[start+n]) * $cos(2.0 * 3.14159265358979 * freq * n / 24000.0);
      im += real'(out_value[start+n]) * $sin(2.0 * 3.14159265358979 * freq * n / 24000.0);
    end
    return re * re + im * im;
  endfunction

  task automatic measure_shift(input int k);
    real unshifted;
    real shifted;
    real ratio;
    unshifted = tone_power(check_a[k], check_b[k], real'(check_c[k]));
    shifted = tone_power(check_a[k], check_b[k], check_level[k]);
    ratio = 10.0 * $log10((shifted + 1.0) / (unshifted + 1.0));
    checks++;
    if (ratio < ShiftMinimum) begin
      errors++;
      $error("shift %0d to %.0f Hz: shifted tone only %.1f dB above the input tone", check_c[k],
             check_level[k], ratio);
    end
    $display("frequency shift %0d Hz -> %.0f Hz: shifted tone %.1f dB above the input frequency",
             check_c[k], check_level[k], ratio);
  endtask

  // Offset of the largest receiver sample within a window after an impulse
  function automatic int peak_offset(input int start, input int window);
    int best;
    int best_value;
    int value;
    best = -1;
    best_value = 0;
    for (int n = start; n < start + window && n < num_samples; n++) begin
      value = (out_value[n] < 0) ? -out_value[n] : out_value[n];
      if (out_seen[n] && value > best_value) begin
        best = n - start;
        best_value = value;
      end
    end
    return best;
  endfunction

  task automatic measure_align(input int k);
    int first;
    int second;
    first  = peak_offset(check_a[k], AlignWindow);
    second = peak_offset(check_b[k], check_c[k] + AlignWindow);
    checks++;
    if (first < int'(HilbertCentre) || second - first != check_c[k]) begin
      errors++;
      $error("impulse peaks after %0d and %0d samples, delay %0d", first, second, check_c[k]);
    end
    $display("alignment delay %0d: impulse peak after %0d samples at delay 0 and %0d at %0d",
             check_c[k], first, second, check_c[k]);
  endtask

  task automatic measure_zero(input int k);
    int nonzero;
    nonzero = 0;
    for (int n = check_a[k]; n < check_a[k] + check_b[k]; n++) begin
      if (!out_seen[n] || out_value[n] != 0) nonzero++;
    end
    checks++;
    if (nonzero != 0) begin
      errors++;
      $error("%s: %0d receiver samples not zero", check_label[k], nonzero);
    end
    $display("mute %s %0d of %0d receiver samples zero from the first muted sample",
             check_label[k], check_b[k] - nonzero, check_b[k]);
  endtask

  task automatic measure_ramp(input int k);
    int count;
    count = 0;
    for (int n = check_a[k]; n < check_a[k] + check_b[k]; n++) begin
      if (out_ramping[n]) count++;
    end
    checks++;
    if (count != check_c[k]) begin
      errors++;
      $error("%s: ramping for %0d samples, model %0d", check_label[k], count, check_c[k]);
    end
    $display("volume %s ramping for %0d samples (%.2f ms)", check_label[k], count,
             real'(count) / 24.0);
  endtask

  // Read the files
  task automatic load();
    int fd;
    int got;
    string kind;
    fd = $fopen("counts.txt", "r");
    if (fd == 0) $fatal(1, "counts.txt missing, run gen.py first");
    got = $fscanf(fd, "%d %d %d %d", num_samples, num_params, num_events, num_checks);
    $fclose(fd);
    if (got != 4 || num_samples > MaxSamples || num_params > MaxParams ||
        num_events > MaxEvents || num_checks > MaxChecks) begin
      $fatal(1, "counts.txt unreadable or too large");
    end
    fd = $fopen("params.txt", "r");
    for (int p = 0; p < num_params; p++) begin
      for (int f = 0; f < ParamFields; f++) begin
        if ($fscanf(fd, "%d", param_table[p][f]) != 1) $fatal(1, "params.txt line %0d", p);
      end
    end
    $fclose(fd);
    fd = $fopen("samples.txt", "r");
    for (int n = 0; n < num_samples; n++) begin
      for (int f = 0; f < SampleFields; f++) begin
        if ($fscanf(fd, "%d", sample_table[n][f]) != 1) $fatal(1, "samples.txt line %0d", n);
      end
    end
    $fclose(fd);
    fd = $fopen("events.txt", "r");
    for (int e = 0; e < num_events; e++) begin
      if ($fscanf(fd, "%d %d", event_code[e], event_arg[e]) != 2)
        $fatal(1, "events.txt line %0d", e);
      if (event_code[e] == int'(EvFaultAcRam)) expected_doubles++;
    end
    $fclose(fd);
    fd = $fopen("checks.txt", "r");
    for (int k = 0; k < num_checks; k++) begin
      got = $fscanf(fd, "%s", kind);
      check_kind[k] = kind;
      check_label[k] = "";
      if (kind == "level") begin
        got += $fscanf(fd, "%d %d %f %s", check_a[k], check_b[k], check_level[k], check_label[k]);
      end else if (kind == "shift") begin
        got += $fscanf(fd, "%d %d %d %f", check_a[k], check_b[k], check_c[k], check_level[k]);
      end else if (kind == "align") begin
        got += $fscanf(fd, "%d %d %d", check_a[k], check_b[k], check_c[k]);
      end else if (kind == "zero") begin
        got += $fscanf(fd, "%d %d %s", check_a[k], check_b[k], check_label[k]);
      end else if (kind == "ramp") begin
        got += $fscanf(fd, "%d %d %d %s", check_a[k], check_b[k], check_c[k], check_label[k]);
      end else begin
        $fatal(1, "checks.txt line %0d: unknown kind %s", k, kind);
      end
      if (got < 4) $fatal(1, "checks.txt line %0d unreadable", k);
    end
    $fclose(fd);
  endtask

  // Reset in the slot of the sample before n, at the offset its flag names. Kinds 1 and 2
  // are block resets, kind 3 is a soft reset that leaves the event port running.
  task automatic reset_during(input int kind);
    int offset;
    unique case (kind)
      1: offset = ResetOffsetXover;
      2: offset = ResetOffsetLimit;
      default: offset = ResetOffsetError;
    endcase
    repeat (offset - 1) @(posedge clk);
    dp_rst_n <= 1'b0;
    if (kind == 3) begin
      error_resets++;
    end else begin
      rst_n <= 1'b0;
    end
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    dp_rst_n <= 1'b1;
    pending_index.delete();
    pending_cycle.delete();
  endtask

  initial begin
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    beam.valid = 1'b0;
    beam.data = '0;
    hold_events = 1'b0;
    map.fields = '0;
    ac_ctrl.rcv_mute = 1'b0;
    ac_ctrl.volume = '0;
    cycle = 0;
    errors = 0;
    checks = 0;
    events_seen = 0;
    lost_events = 0;
    double_strobes = 0;
    expected_doubles = 0;
    worst_clamp_ratio = 0.0;
    worst_level_error = 0.0;
    clamp_hits = 0;
    matched = 0;
    init_runs = 0;
    error_resets = 0;
    error_reset_hits = 0;
    load();
    resets_planned = 0;
    for (int n = 0; n < num_samples; n++) begin
      if (sample_table[n][5] != 0) resets_planned++;
    end

    apply_controls(0);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    dp_rst_n <= 1'b1;

    // Sample 0 in the first cycle after reset
    for (int n = 0; n < num_samples; n++) begin
      current_index = n;
      if (n > 0) begin
        apply_controls(n);
        plant_flips(n);
      end
      if (sample_table[n][4] != 0) begin
        fork
          begin
            repeat (LateMuteOffset) @(posedge clk);
            ac_ctrl.rcv_mute <= 1'b1;
          end
        join_none
      end
      send(n);
      if (n + 1 < num_samples && sample_table[n+1][5] != 0) begin
        reset_during(sample_table[n+1][5]);
      end else begin
        repeat (SampleSpacing - 1) @(posedge clk);
      end
    end
    repeat (SampleSpacing) @(posedge clk);

    // Every sample the model keeps came out
    for (int n = 0; n < num_samples; n++) begin
      if (sample_table[n][13] != 0 && !out_seen[n]) begin
        errors++;
        $error("sample %0d: no receiver sample", n);
      end
    end
    checks++;
    if (events_seen != num_events || lost_events != 0 || double_strobes != expected_doubles) begin
      errors++;
      $error("%0d events of %0d, %0d lost, %0d fault strobes for %0d double errors", events_seen,
             num_events, lost_events, double_strobes, expected_doubles);
    end
    checks++;
    if (init_runs != resets_planned + 1) begin
      errors++;
      $error("%0d alignment RAM clears for %0d resets", init_runs, resets_planned + 1);
    end
    checks++;
    if (error_resets == 0 || error_reset_hits != error_resets) begin
      errors++;
      $error("%0d of %0d soft resets began with a read error report", error_reset_hits,
             error_resets);
    end

    for (int k = 0; k < num_checks; k++) begin
      if (check_kind[k] == "level") measure_level(k);
      else if (check_kind[k] == "shift") measure_shift(k);
      else if (check_kind[k] == "align") measure_align(k);
      else if (check_kind[k] == "zero") measure_zero(k);
      else measure_ramp(k);
    end

    $display(
        "%0d receiver samples for %0d beam samples equal to the bit-true model, latency %0d cycles",
        matched, num_samples, Latency);
    $display("worst level difference to the double-precision model %.3f dB (limit %.1f dB)",
             worst_level_error, LevelTolerance);
    $display("largest receiver sample %.4f of its clamp level, %0d samples at the clamp level",
             worst_clamp_ratio, clamp_hits);
    $display(
        "%0d RAM events as the model gives (%0d double errors), %0d resets with a %0d-cycle clear",
        events_seen, double_strobes, init_runs, AlignClearCycles);
    $display("%0d soft resets began in the cycle of a read error report", error_reset_hits);
    if (errors == 0 && checks > num_samples) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

endmodule
