// Receiver output testbench against a cycle model, with a follower timebase and a receiver model

module tb_rcv_out;
  import blw_pkg::*;

  localparam int unsigned MaxCycles = 60_000_000;
  localparam int unsigned SamplePhaseTb = 700;
  localparam int unsigned SettleSlots = 300;
  localparam int unsigned MeasureSlots = 1200;
  localparam int unsigned Window = 32;
  localparam int unsigned Decimate = 40;
  localparam real NoiseTargetDb = -90.0;
  localparam int unsigned FullScale = 1 << (SampleW - 1);
  localparam int unsigned MpoCeiling = AcMpoCeiling;

  logic clk;
  logic rst_n;
  logic blk_rst_n;
  longint unsigned cycle;
  int unsigned errors;

  blw_tick_if tick ();
  blw_map_if map ();
  blw_sample_if rcv_sample ();
  blw_ac_ctrl_if ac_ctrl ();
  blw_event_if events ();

  logic rcv_pdm;
  logic rcv_en;

  blw_rcv_out u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .blk_rst_ni(blk_rst_n),
      .tick      (tick),
      .map       (map),
      .rcv_sample(rcv_sample),
      .ac_ctrl   (ac_ctrl),
      .events    (events),
      .rcv_pdm_o (rcv_pdm),
      .rcv_en_o  (rcv_en)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $error("cycle watchdog: %0d cycles", cycle);
      $fatal(1, "TEST FAILED");
    end
  end

  // Follower timebase
  // It holds phases 100, 140 and 180, skips phase 120 and steps by holding phase 2,559,
  // as a binaural follower's timebase does.
  int tb_phase;
  bit tb_repeat;
  int extend_cycles;
  bit shorten;
  int step_left;
  real ppm;
  real ppm_acc;
  int step_request;
  bit timebase_reset;
  longint unsigned slot_count;
  longint unsigned slot_cycles_total;
  int slot_len;
  int slot_len_max;
  int slot_len_min;

  logic slot_tick;
  logic rise_en;
  logic fall_en;

  assign slot_tick = (tb_phase == 0) && !tb_repeat;
  assign rise_en   = (tb_phase % PdmDiv == PdmDiv - 1) && !tb_repeat;
  assign fall_en   = (tb_phase % PdmDiv == PdmDiv / 2 - 1) && !tb_repeat;

  always_comb begin
    tick.pdm_clk = (tb_phase % PdmDiv) < PdmDiv / 2;
    tick.pdm_fall_en = fall_en;
    tick.pdm_rise_en = rise_en;
    tick.slot_tick = slot_tick;
    tick.slot_phase = SlotPhaseW'(tb_phase);
    tick.chip_en = 1'b0;
    tick.bit_en = 1'b0;
    tick.bt_sample_en = 1'b0;
    tick.compute_tick = (tb_phase == ComputePhase) && !tb_repeat;
    tick.playout_tick = 1'b0;
    tick.slot_count = TimestampW'(slot_count);
    tick.frame_count = '0;
  end

  bit hold;
  always_comb begin
    hold = 1'b0;
    if (!tb_repeat) begin
      if (tb_phase == 100 && extend_cycles >= 1) hold = 1'b1;
      if (tb_phase == 140 && extend_cycles >= 2) hold = 1'b1;
      if (tb_phase == 180 && extend_cycles >= 3) hold = 1'b1;
    end
    if (tb_phase == SlotCycles - 1 && step_left > 0) hold = 1'b1;
  end

  always @(posedge clk) begin
    if (timebase_reset) begin
      tb_phase <= 0;
      extend_cycles <= 0;
      shorten <= 1'b0;
      step_left <= 0;
      slot_len <= 1;
    end else begin
      if (hold) begin
        tb_phase <= tb_phase;
        if (tb_phase == SlotCycles - 1) step_left <= step_left - 1;
      end else if (tb_phase == SlotCycles - 1) begin
        tb_phase <= 0;
      end else if (shorten && tb_phase == 119) begin
        tb_phase <= 121;
      end else begin
        tb_phase <= tb_phase + 1;
      end
      slot_len <= slot_len + 1;
      if (slot_tick) begin
        real step;
        slot_count <= slot_count + 1;
        if (slot_count > 0) begin
          slot_cycles_total <= slot_cycles_total + longint'(slot_len);
          if (slot_len > slot_len_max) slot_len_max <= slot_len;
          if (slot_len < slot_len_min) slot_len_min <= slot_len;
        end
        slot_len <= 1;
        step = ppm * 1.0e-6 * real'(SlotCycles);
        extend_cycles <= 0;
        shorten <= 1'b0;
        if (ppm > 0.0) begin
          if (ppm_acc + step >= 1.0) begin
            shorten <= 1'b1;
            ppm_acc <= ppm_acc + step - 1.0;
          end else begin
            ppm_acc <= ppm_acc + step;
          end
        end else if (ppm < 0.0) begin
          if (ppm_acc - step >= 1.0) begin
            extend_cycles <= 1;
            ppm_acc <= ppm_acc - step - 1.0;
          end else begin
            ppm_acc <= ppm_acc - step;
          end
        end
        if (step_request > 0) begin
          step_left <= step_request;
          step_request <= 0;
        end
      end
    end
  end

  // Held phases strobe in their first cycle only
  always @(posedge clk) begin
    if (timebase_reset) begin
      tb_repeat <= 1'b0;
    end else begin
      tb_repeat <= hold;
    end
  end

  // Acoustic path stand-in
  typedef enum int {
    SrcZero,
    SrcTone,
    SrcConst,
    SrcPattern
  } source_e;

  source_e source;
  longint unsigned first_valid_cycle;
  real tone_amp;
  real tone_hz;
  longint source_const;
  int pattern[$];
  int pattern_gap;
  longint pattern_amp;
  longint unsigned source_index;
  bit extra_valid;
  longint extra_data;
  logic sample_valid;
  logic signed [SampleW-1:0] sample_data;

  function automatic longint source_value(longint unsigned n);
    int period;
    int position;
    case (source)
      SrcTone:
      return longint'($floor(
          tone_amp * real'(FullScale) * $sin(
              2.0 * 3.14159265358979 * tone_hz * real'(n) / 24000.0
          ) + 0.5
      ));
      SrcConst: return source_const;
      SrcPattern: begin
        period   = pattern.size() + pattern_gap;
        position = int'(n % longint'(period));
        if (position < pattern.size()) begin
          return longint'(pattern[position]) * pattern_amp;
        end
        return 0;
      end
      default: return 0;
    endcase
  endfunction

  // Driven just after the falling edge, so a sample can sit in the first cycle after
  // a reset that the test releases on that edge
  always @(negedge clk) begin
    #1;
    sample_valid = 1'b0;
    if (extra_valid) begin
      sample_valid = 1'b1;
      sample_data  = SampleW'(extra_data);
      extra_valid  = 1'b0;
    end else if (tb_phase == SamplePhaseTb && !tb_repeat && rst_n) begin
      sample_valid = 1'b1;
      sample_data  = SampleW'(source_value(source_index));
      if (source_index == 0) first_valid_cycle = cycle;
      source_index = source_index + 1;
    end
  end

  assign rcv_sample.valid = sample_valid;
  assign rcv_sample.data  = sample_data;

  // Map, control and event log stand-ins
  logic map_valid;
  logic ac_enable;
  logic [AcMpoW-1:0] mpo;
  logic [15:0] ovl_window;
  logic mute;
  bit mute_on_fault;
  logic fault_mute_q;
  real ready_prob;
  bit ready_low;

  always_comb begin
    map.valid = map_valid;
    map.bank = 1'b0;
    map.fields = '0;
    map.fields.ac.enable = ac_enable;
    map.fields.ac.mpo = mpo;
    map.fields.ac.ovl_window = ovl_window;
    map.derived = '0;
    map.elec_disable = '0;
    ac_ctrl.rcv_mute = mute || fault_mute_q;
    ac_ctrl.afc_freeze = 1'b0;
    ac_ctrl.afc_restart = 1'b0;
    ac_ctrl.volume = '0;
    ac_ctrl.tap_index = '0;
  end

  // The control unit mutes two cycles after a fault strobe
  logic fault_seen_q;
  always @(posedge clk) begin
    if (!rst_n || !mute_on_fault) begin
      fault_seen_q <= 1'b0;
      fault_mute_q <= 1'b0;
    end else begin
      fault_seen_q <= ac_ctrl.fault_mpo || ac_ctrl.fault_overload;
      if (fault_seen_q) fault_mute_q <= 1'b1;
    end
  end

  always @(negedge clk) begin
    events.ready <= !ready_low && ($urandom_range(999) < int'(ready_prob * 1000.0));
  end

  // Cycle model and comparison
  logic model_pdm;
  logic model_en;
  logic model_interp_valid;
  logic signed [SampleW-1:0] model_interp_data;
  logic signed [SampleW-1:0] model_input;
  logic model_fault_mpo;
  logic [SampleW-1:0] model_mpo_magnitude;
  logic model_overload;
  logic model_fault_overload;
  logic [15:0] model_count;
  logic [AcMpoW-1:0] model_limit;

  tb_rcv_model u_model (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .blk_rst_ni       (blk_rst_n),
      .slot_tick_i      (slot_tick),
      .rise_en_i        (rise_en),
      .sample_valid_i   (sample_valid),
      .sample_i         (sample_data),
      .active_i         (map_valid && ac_enable),
      .mute_i           (ac_ctrl.rcv_mute),
      .mpo_i            (mpo),
      .ovl_window_i     (ovl_window),
      .pdm_o            (model_pdm),
      .en_o             (model_en),
      .interp_valid_o   (model_interp_valid),
      .interp_data_o    (model_interp_data),
      .modulator_input_o(model_input),
      .fault_mpo_o      (model_fault_mpo),
      .mpo_magnitude_o  (model_mpo_magnitude),
      .overload_o       (model_overload),
      .fault_overload_o (model_fault_overload),
      .overload_count_o (model_count),
      .mpo_limit_o      (model_limit)
  );

  int unsigned mismatches;
  longint unsigned compared;

  task automatic mismatch(string what, longint got, longint want);
    mismatches++;
    errors++;
    if (mismatches <= 20) begin
      $display("ERROR: cycle %0d: %s is %0d, model %0d", cycle, what, got, want);
    end
  endtask

  bit lost_mode;
  bit first_overload_fault_free;

  // Events expected per kind, in order
  logic [EventArgW-1:0] expect_mpo[$];
  logic [EventArgW-1:0] expect_fault_overload[$];
  logic [EventArgW-1:0] expect_overload[$];
  int unsigned events_got;
  int unsigned events_lost;
  int unsigned count_fault_mpo;
  int unsigned count_overload;
  int unsigned count_fault_overload;

  always @(negedge clk) begin
    if (rst_n) begin
      compared++;
      if (rcv_pdm !== model_pdm) mismatch("rcv_pdm_o", rcv_pdm, model_pdm);
      if (rcv_en !== model_en) mismatch("rcv_en_o", rcv_en, model_en);
      if (ac_ctrl.rcv_enabled !== rcv_en) mismatch("rcv_enabled", ac_ctrl.rcv_enabled, rcv_en);
      if (u_dut.interp_valid !== model_interp_valid) begin
        mismatch("interpolator valid", u_dut.interp_valid, model_interp_valid);
      end
      if (u_dut.interp_data !== model_interp_data) begin
        mismatch("interpolated sample", u_dut.interp_data, model_interp_data);
      end
      if (u_dut.modulator_input !== model_input) begin
        mismatch("modulator input", u_dut.modulator_input, model_input);
      end
      if (u_dut.mpo_limit !== model_limit) mismatch("MPO limit", u_dut.mpo_limit, model_limit);
    end
  end

  // Strobes and the events they raise, taken at the clock edge and on the block reset. A
  // strobe in the first cycle of a soft reset carries a cause found before it, so
  // AC_COUNTS, AC_FAULT and the log count it as any other.
  always @(posedge clk) begin
    if (blk_rst_n) begin
      if (ac_ctrl.fault_mpo !== model_fault_mpo) begin
        mismatch("fault_mpo", ac_ctrl.fault_mpo, model_fault_mpo);
      end
      if (ac_ctrl.overload !== model_overload)
        mismatch("overload", ac_ctrl.overload, model_overload);
      if (ac_ctrl.fault_overload !== model_fault_overload) begin
        mismatch("fault_overload", ac_ctrl.fault_overload, model_fault_overload);
      end

      if (model_fault_mpo) begin
        expect_mpo.push_back(EventArgW'(model_mpo_magnitude));
        count_fault_mpo++;
      end
      if (model_fault_overload) begin
        expect_fault_overload.push_back(EventArgW'(model_count));
        count_fault_overload++;
      end
      if (model_overload) begin
        expect_overload.push_back(EventArgW'(model_count));
        count_overload++;
      end
    end
  end

  // Event log
  // A taken event must be the oldest expected one of its kind, with its argument. The
  // stall test checks only that every event is taken or counted lost. The event port
  // runs on through a soft reset.
  bit watch_overload_arg;
  int unsigned overload_args_seen;
  logic [EventArgW-1:0] first_overload_arg;

  always @(posedge clk) begin
    if (blk_rst_n) begin
      events_lost += int'(events.lost);
      if (events.valid && events.ready) begin
        logic [EventArgW-1:0] want;
        bit found;
        events_got++;
        found = 1'b0;
        case (events.evt.code)
          EvFaultAcMpo:
          if (expect_mpo.size() > 0) begin
            want  = expect_mpo.pop_front();
            found = 1'b1;
          end
          EvFaultAcOverload:
          if (expect_fault_overload.size() > 0) begin
            want  = expect_fault_overload.pop_front();
            found = 1'b1;
          end
          EvAcOverload: begin
            if (watch_overload_arg) begin
              if (overload_args_seen == 0) first_overload_arg = events.evt.arg;
              overload_args_seen++;
            end
            if (expect_overload.size() > 0) begin
              want  = expect_overload.pop_front();
              found = 1'b1;
            end
          end
          default: ;
        endcase
        if (!found) begin
          errors++;
          $display("ERROR: cycle %0d: unexpected event %s arg %0d", cycle, events.evt.code.name(),
                   events.evt.arg);
        end else if (!lost_mode && events.evt.arg !== want) begin
          errors++;
          $display("ERROR: cycle %0d: event %s arg %0d, model %0d", cycle, events.evt.code.name(),
                   events.evt.arg, want);
        end
      end
    end
  end

  // Receiver model
  // The stream is summed in every cycle by four integrators and dumped every 32 cycles.
  // A single integrate-and-dump would fold the noise near 1.92 MHz into the audio band.
  localparam int MaxSections = 8;
  int sections;
  real sos[MaxSections][6];
  real biquad_s1[MaxSections];
  real biquad_s2[MaxSections];
  longint integ[4];
  longint comb_prev[4];
  int window_count;
  int decimate_count;
  bit measuring;
  real meas_y[$];
  real meas_t[$];

  task automatic load_lowpass();
    int fd;
    int n;
    fd = $fopen("lowpass.txt", "r");
    if (fd == 0) $fatal(1, "lowpass.txt missing: run gen.py first");
    n = $fscanf(fd, "%d", sections);
    if (n != 1 || sections > MaxSections) $fatal(1, "lowpass.txt unreadable");
    for (int i = 0; i < sections; i++) begin
      for (int j = 0; j < 6; j++) begin
        n = $fscanf(fd, "%f", sos[i][j]);
        if (n != 1) $fatal(1, "lowpass.txt unreadable");
      end
    end
    $fclose(fd);
  endtask

  task automatic reset_receiver();
    foreach (integ[i]) integ[i] = 0;
    foreach (comb_prev[i]) comb_prev[i] = 0;
    for (int i = 0; i < MaxSections; i++) begin
      biquad_s1[i] = 0.0;
      biquad_s2[i] = 0.0;
    end
    window_count   = 0;
    decimate_count = 0;
  endtask

  always @(posedge clk) begin
    longint level;
    longint c;
    longint d;
    real v;
    real out;
    level = (rcv_en && rcv_pdm) ? 1 : (rcv_en ? -1 : 0);
    integ[0] += level;
    for (int k = 1; k < 4; k++) integ[k] += integ[k-1];
    window_count++;
    if (window_count == Window) begin
      window_count = 0;
      c = integ[3];
      for (int k = 0; k < 4; k++) begin
        d = c - comb_prev[k];
        comb_prev[k] = c;
        c = d;
      end
      v = real'(c) / real'(Window ** 4);
      for (int i = 0; i < sections; i++) begin
        out = sos[i][0] * v + biquad_s1[i];
        biquad_s1[i] = sos[i][1] * v - sos[i][4] * out + biquad_s2[i];
        biquad_s2[i] = sos[i][2] * v - sos[i][5] * out;
        v = out;
      end
      decimate_count++;
      if (decimate_count == Decimate) begin
        decimate_count = 0;
        if (measuring) begin
          meas_y.push_back(v);
          meas_t.push_back(real'(cycle));
        end
      end
    end
  end

  // Least-squares fit of DC and the tone at the slot-rate frequency, and the
  // residual's power relative to a full-scale sine
  function automatic real residual_db(real freq_per_cycle, output real amplitude,
                                      output real phase);
    real a[3][4];
    real basis[3];
    real coef[3];
    real sum;
    real res;
    int n;
    n = meas_y.size();
    foreach (a[i, j]) a[i][j] = 0.0;
    for (int k = 0; k < n; k++) begin
      basis[0] = 1.0;
      basis[1] = $cos(2.0 * 3.14159265358979 * freq_per_cycle * meas_t[k]);
      basis[2] = $sin(2.0 * 3.14159265358979 * freq_per_cycle * meas_t[k]);
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) a[i][j] += basis[i] * basis[j];
        a[i][3] += basis[i] * meas_y[k];
      end
    end
    for (int p = 0; p < 3; p++) begin
      for (int r = p + 1; r < 3; r++) begin
        real f;
        f = a[r][p] / a[p][p];
        for (int j = p; j < 4; j++) a[r][j] -= f * a[p][j];
      end
    end
    for (int p = 2; p >= 0; p--) begin
      sum = a[p][3];
      for (int j = p + 1; j < 3; j++) sum -= a[p][j] * coef[j];
      coef[p] = sum / a[p][p];
    end
    amplitude = $sqrt(coef[1] * coef[1] + coef[2] * coef[2]);
    phase = $atan2(coef[1], coef[2]);
    sum = 0.0;
    for (int k = 0; k < n; k++) begin
      res = meas_y[k] - coef[0] - coef[1] * $cos(2.0 * 3.14159265358979 * freq_per_cycle * meas_t[k]
          ) - coef[2] * $sin(2.0 * 3.14159265358979 * freq_per_cycle * meas_t[k]);
      sum += res * res;
    end
    return 10.0 * $log10(sum / real'(n) / 0.5);
  endfunction

  // Helpers
  // Both end on a falling edge, where the tests change their inputs
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_slots(int n);
    repeat (n) begin
      @(negedge clk);
      while (!slot_tick) @(negedge clk);
    end
    @(negedge clk);
  endtask

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic block_reset();
    @(negedge clk);
    rst_n = 1'b0;
    blk_rst_n = 1'b0;
    timebase_reset = 1'b1;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    blk_rst_n = 1'b1;
    timebase_reset = 1'b0;
  endtask

  function automatic int clamp_level(int unsigned m);
    return int'((longint'(m) * 128 * AcClampScale) >> 16);
  endfunction

  // Tests
  real analysis_delay;

  task automatic load_analysis_delay();
    int fd;
    fd = $fopen("analysis_delay.txt", "r");
    if (fd == 0) $fatal(1, "analysis_delay.txt missing: run gen.py first");
    if ($fscanf(fd, "%f", analysis_delay) != 1) $fatal(1, "analysis_delay.txt unreadable");
    $fclose(fd);
  endtask

  task automatic noise_run(string name, real run_ppm, output real noise_db);
    real amplitude;
    real phase;
    real freq;
    real delay;
    real period;
    longint unsigned start_cycles;
    longint unsigned start_slots;
    @(negedge clk);
    ppm = run_ppm;
    ppm_acc = 0.0;
    mpo = 16'(MpoCeiling);
    source = SrcTone;
    tone_amp = 0.5;
    tone_hz = 1000.0;
    source_index = 0;
    reset_receiver();
    wait_slots(SettleSlots);
    meas_y.delete();
    meas_t.delete();
    start_cycles = slot_cycles_total;
    start_slots = slot_count;
    slot_len_max = 0;
    slot_len_min = 1 << 30;
    measuring = 1'b1;
    wait_slots(MeasureSlots);
    measuring = 1'b0;
    // In cycles, the tone runs at 1 kHz of the slot rate
    freq = 1000.0 / 24000.0 * real'(slot_count - start_slots)
        / real'(slot_cycles_total - start_cycles);
    noise_db = residual_db(freq, amplitude, phase);
    $display(
        "noise %s: %0d samples, slots %0d to %0d cycles, tone %.5f of full scale, in-band noise and distortion %.2f dBFS (target %.1f)",
        name, meas_y.size(), slot_len_min, slot_len_max, amplitude, noise_db, NoiseTargetDb);
    check(noise_db <= NoiseTargetDb, $sformatf("%s noise %.2f dBFS above the target", name, noise_db
          ));
    check(amplitude > 0.49 && amplitude < 0.51, $sformatf("%s tone amplitude %.4f", name, amplitude
          ));
    // The fitted phase gives the delay from the first sample's valid to the stream,
    // modulo the tone's period, and the receiver model's own delay comes off
    if (run_ppm == 0.0) begin
      period = 1.0 / freq;
      delay  = -phase / (2.0 * 3.14159265358979 * freq) - real'(first_valid_cycle) - analysis_delay;
      delay  = delay - period * $floor(delay / period);
      $display(
          "latency: %.0f cycles (%.3f samples) from a sample's valid to the stream, %.3f samples after the slot tick that takes it",
          delay, delay / real'(SlotCycles),
          (delay - real'(SlotCycles - SamplePhaseTb)) / real'(SlotCycles));
      check(delay <= 4.4 * real'(SlotCycles), "latency above 4.4 samples");
    end
    ppm = 0.0;
  endtask

  real overshoot_bound;
  int worst[$];

  task automatic load_overshoot();
    int fd;
    int n;
    int count;
    int v;
    fd = $fopen("overshoot.txt", "r");
    if (fd == 0) $fatal(1, "overshoot.txt missing: run gen.py first");
    n = $fscanf(fd, "%f", overshoot_bound);
    n += $fscanf(fd, "%d", count);
    if (n != 2) $fatal(1, "overshoot.txt unreadable");
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%d", v) != 1) $fatal(1, "overshoot.txt unreadable");
      worst.push_back(v);
    end
    $fclose(fd);
  endtask

  // Largest interpolated magnitude seen while tracking
  bit track_peak;
  longint peak;
  always @(posedge clk) begin
    if (track_peak && u_dut.interp_valid) begin
      longint m;
      m = u_dut.interp_data < 0 ? -longint'(u_dut.interp_data) : longint'(u_dut.interp_data);
      if (m > peak) peak = m;
    end
  end

  task automatic overshoot_test();
    int  level;
    int  faults_before;
    real ratio;
    @(negedge clk);
    mpo = 16'(MpoCeiling);
    level = clamp_level(MpoCeiling);
    pattern = worst;
    pattern_gap = 20;
    pattern_amp = level;
    source_index = 0;
    source = SrcPattern;
    faults_before = count_fault_mpo;
    peak = 0;
    track_peak = 1'b1;
    wait_slots(8 * (pattern.size() + pattern_gap));
    pattern_amp = -level;
    wait_slots(4 * (pattern.size() + pattern_gap));
    track_peak = 1'b0;
    source = SrcZero;
    ratio = real'(peak) / real'(level);
    $display(
        "overshoot: clamped input %0d, largest interpolated magnitude %0d, ratio %.5f (bound %.4f), MPO bound %0d",
        level, peak, ratio, overshoot_bound, MpoCeiling << AcMpoShift);
    check(real'(peak) <= overshoot_bound * real'(level) + 1.5, "overshoot above the stated bound");
    check(ratio >= overshoot_bound - 0.001, "worst-case input did not reach the bound");
    check(peak <= longint'(MpoCeiling) << AcMpoShift, "interpolated sample above the MPO");
    check(count_fault_mpo == faults_before, "comparator fault on clamped input");

    // A 1 kHz square wave at the clamp, which is what a limiter in hard overdrive sends
    pattern.delete();
    for (int i = 0; i < 24; i++) pattern.push_back(i < 12 ? 1 : -1);
    pattern_gap = 0;
    pattern_amp = level;
    source_index = 0;
    source = SrcPattern;
    peak = 0;
    track_peak = 1'b1;
    wait_slots(240);
    track_peak = 1'b0;
    source = SrcZero;
    ratio = real'(peak) / real'(level);
    $display("overshoot: 1 kHz square wave at the clamp, ratio %.5f (bound %.4f)", ratio,
             overshoot_bound);
    check(real'(peak) <= overshoot_bound * real'(level) + 1.5,
          "square wave above the stated bound");
    check(count_fault_mpo == faults_before, "comparator fault on the square wave");
    wait_slots(10);
  endtask

  task automatic comparator_test();
    int faults_before;
    @(negedge clk);
    mute_on_fault = 1'b1;
    mpo = 16'd8192;
    source = SrcConst;
    source_const = (8192 << AcMpoShift) + 4000;
    faults_before = count_fault_mpo;
    wait_slots(16);
    check(count_fault_mpo == faults_before + 1, "one comparator fault on an excess");
    check(ac_ctrl.rcv_mute, "fault did not mute");
    check(u_dut.modulator_input == 0, "modulator input not zero after the fault");
    check(!rcv_en, "driver still enabled a slot after the fault");
    $display("comparator: excess of %0d over the bound %0d gave %0d fault", 4000,
             8192 << AcMpoShift, count_fault_mpo - faults_before);
    source = SrcZero;
    wait_slots(4);
    mute_on_fault = 1'b0;
    wait_slots(4);
    check(rcv_en, "driver not enabled after the fault was cleared");
  endtask

  task automatic swap_test();
    int old_mpo;
    int new_mpo;
    int faults_before;
    longint peak_in_hold;
    @(negedge clk);
    mute_on_fault = 1'b1;
    old_mpo = 20724;
    new_mpo = 16462;
    // Two quick steps down first, so a held MPO meets a second change
    mpo = 16'd30000;
    wait_slots(12);
    mpo = 16'd25000;
    wait_slots(3);
    mpo = 16'(old_mpo);
    pattern = worst;
    pattern_gap = 0;
    pattern_amp = clamp_level(old_mpo);
    source_index = 0;
    source = SrcPattern;
    wait_slots(30);
    faults_before = count_fault_mpo;
    // The swap at the compute tick, with the path's clamp following at once
    while (!(tb_phase == ComputePhase && !tb_repeat)) @(negedge clk);
    @(negedge clk);
    mpo = 16'(new_mpo);
    pattern_amp = clamp_level(new_mpo);
    peak = 0;
    track_peak = 1'b1;
    wait_slots(10);
    track_peak   = 1'b0;
    peak_in_hold = peak;
    wait_slots(30);
    check(count_fault_mpo == faults_before, "fault through a swap to a lower MPO");
    $display(
        "swap: MPO %0d to %0d in loud sound, largest sample in the hold %0d against the new bound %0d, %0d faults",
        old_mpo, new_mpo, peak_in_hold, new_mpo << AcMpoShift, count_fault_mpo - faults_before);
    check(peak_in_hold > (longint'(new_mpo) << AcMpoShift),
          "the test sound never exceeded the new MPO during the hold");
    // After the hold the new MPO alone applies
    source = SrcConst;
    source_const = ((old_mpo + new_mpo) / 2) << AcMpoShift;
    wait_slots(12);
    check(count_fault_mpo == faults_before + 1, "no fault above the new MPO after the hold");
    $display("swap: a level between the MPOs after the hold gave %0d fault",
             count_fault_mpo - faults_before);
    source = SrcZero;
    wait_slots(4);
    mute_on_fault = 1'b0;
    wait_slots(4);
  endtask

  task automatic overload_test();
    int overloads_before;
    int faults_before;
    @(negedge clk);
    mute_on_fault = 1'b0;
    mpo = 16'(MpoCeiling);
    ovl_window = 16'd100;
    source = SrcZero;
    wait_slots(2);
    overloads_before = count_overload;
    faults_before = count_fault_overload;
    // Two full-scale samples
    source = SrcConst;
    source_const = FullScale - 1;
    wait_slots(2);
    source = SrcZero;
    wait_slots(150);
    $display("overload: two full-scale samples gave %0d overloads and %0d faults",
             count_overload - overloads_before, count_fault_overload - faults_before);
    check(count_overload > overloads_before, "no overload from a full-scale burst");
    // Beyond the window: the first overload is an event only
    faults_before = count_fault_overload;
    overloads_before = count_overload;
    source = SrcConst;
    source_const = FullScale - 1;
    wait_slots(2);
    source = SrcZero;
    wait_slots(10);
    check(count_overload > overloads_before, "no overload from the second burst");
    check(first_overload_fault_free, "first overload after the window was a fault");
    // Within the window: repeated
    wait_slots(20);
    faults_before = count_fault_overload;
    source = SrcConst;
    source_const = FullScale - 1;
    wait_slots(2);
    source = SrcZero;
    wait_slots(150);
    $display("overload: a third burst 20 slots later gave %0d faults",
             count_fault_overload - faults_before);
    check(count_fault_overload > faults_before, "repeated overload within the window not a fault");
    // Window 0 counts as 1
    ovl_window = 16'd0;
    source = SrcConst;
    source_const = -longint'(FullScale);
    wait_slots(3);
    source = SrcZero;
    wait_slots(150);
  endtask

  // The first overload after a quiet stretch longer than the window must not fault
  int quiet_slots;
  always @(posedge clk) begin
    if (slot_tick) begin
      if (ac_ctrl.overload) quiet_slots = 0;
    end
    if (ac_ctrl.overload) begin
      if (quiet_slots > int'(ovl_window) + 1) begin
        first_overload_fault_free = !ac_ctrl.fault_overload;
      end
      quiet_slots = 0;
    end else if (slot_tick) begin
      quiet_slots++;
    end
  end

  longint unsigned mute_cycle;
  longint unsigned release_cycle;
  longint unsigned fall_cycle;
  longint unsigned rise_cycle;

  // An overload reported in the cycle of a slot tick belongs to the slot that ends. That
  // needs the update of the enable at phase 2,559 to overload and a step of exactly four
  // cycles, so we step every slot under a full-scale tone until it happens.
  int unsigned tick_overloads;
  always @(posedge clk) begin
    if (rst_n && slot_tick && u_dut.sdm_overload) tick_overloads++;
  end

  task automatic overload_edge_test();
    int unsigned slots;
    @(negedge clk);
    mute_on_fault = 1'b0;
    mpo = 16'(MpoCeiling);
    source = SrcTone;
    tone_amp = 0.99;
    tone_hz = 2900.0;
    tick_overloads = 0;
    slots = 0;
    while (tick_overloads < 3 && slots < 600) begin
      step_request = 4;
      wait_slots(1);
      slots++;
    end
    source = SrcZero;
    wait_slots(20);
    $display("overload: %0d overloads reported in a slot tick's cycle within %0d stepped slots",
             tick_overloads, slots);
    check(tick_overloads > 0, "no overload reported in a slot tick's cycle");
  endtask

  task automatic mute_test();
    @(negedge clk);
    source = SrcTone;
    tone_amp = 0.3;
    tone_hz = 700.0;
    mpo = 16'(MpoCeiling);
    wait_slots(20);
    wait_cycles($urandom_range(2559));
    @(negedge clk);
    mute = 1'b1;
    mute_cycle = cycle;
    @(negedge clk);
    check(u_dut.modulator_input == 0, "modulator input not zero one cycle after the mute");
    while (rcv_en) @(negedge clk);
    fall_cycle = cycle;
    check(fall_cycle - mute_cycle <= SlotCycles + 1,
          "driver enable fell later than the next slot tick");
    wait_slots(5);
    check(u_dut.interp_data == 0, "interpolator not silent while muted");
    wait_cycles($urandom_range(2559));
    @(negedge clk);
    mute = 1'b0;
    release_cycle = cycle;
    while (!rcv_en) @(negedge clk);
    rise_cycle = cycle;
    check(rise_cycle - release_cycle <= SlotCycles + 1,
          "driver enable rose later than the next slot tick");
    $display(
        "mute: modulator input zero one cycle after the mute, enable fell after %0d cycles and rose %0d cycles after the release",
        fall_cycle - mute_cycle, rise_cycle - release_cycle);
    wait_slots(20);
  endtask

  task automatic step_test();
    // A step while muted gives a bit far longer than 21 cycles
    @(negedge clk);
    mute = 1'b1;
    step_request = 700;
    wait_slots(4);
    mute = 1'b0;
    wait_slots(10);
  endtask

  task automatic reset_test();
    int sim_gap;
    @(negedge clk);
    source   = SrcTone;
    tone_amp = 0.4;
    tone_hz  = 1500.0;
    wait_slots(10);
    wait_cycles(1234);
    // Block reset, timebase included, with a sample in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    blk_rst_n = 1'b0;
    timebase_reset = 1'b1;
    repeat (17) @(negedge clk);
    check(!rcv_pdm && !rcv_en, "outputs not 0 during the block reset");
    rst_n = 1'b1;
    blk_rst_n = 1'b1;
    timebase_reset = 1'b0;
    extra_valid = 1'b1;
    extra_data = 1 << 20;
    wait_slots(20);
    check(rcv_en, "driver not enabled after the block reset");
    // Soft reset: the timebase runs on
    wait_cycles(777);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (33) @(negedge clk);
    check(!rcv_pdm && !rcv_en, "outputs not 0 during the soft reset");
    rst_n = 1'b1;
    extra_valid = 1'b1;
    extra_data = -(1 << 20);
    wait_slots(20);
    check(rcv_en, "driver not enabled after the soft reset");
    $display("resets: block and soft reset in mid-traffic, a sample in the first cycle after each");
  endtask

  // Overload count through a soft reset
  task automatic full_scale_burst();
    source = SrcConst;
    source_const = FullScale - 1;
    wait_slots(2);
    source = SrcZero;
    wait_slots(150);
  endtask

  task automatic soft_reset_count_test();
    int overloads_before;
    int bursts;
    logic [15:0] count_before;
    @(negedge clk);
    mute_on_fault = 1'b0;
    mpo = 16'(MpoCeiling);
    ovl_window = 16'd4;
    overloads_before = count_overload;
    bursts = 0;
    while (count_overload - overloads_before < 3 && bursts < 6) begin
      full_scale_burst();
      bursts++;
    end
    check(count_overload - overloads_before >= 3,
          "fewer than three overloads before the soft reset");
    while (expect_overload.size() > 0 || expect_fault_overload.size() > 0) @(negedge clk);
    count_before = model_count;

    // Soft reset of 16 cycles with the block reset high
    wait_cycles(555);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (16) @(negedge clk);
    rst_n = 1'b1;
    check(model_count == count_before, "model count moved in the soft reset");

    watch_overload_arg = 1'b1;
    overload_args_seen = 0;
    bursts = 0;
    while (overload_args_seen == 0 && bursts < 3) begin
      full_scale_burst();
      bursts++;
    end
    watch_overload_arg = 1'b0;
    $display(
        "soft reset: %0d overloads before it, first AcOverload after it with arg %0d, model %0d",
        count_before, first_overload_arg, count_before + 16'd1);
    check(overload_args_seen > 0, "no AcOverload after the soft reset");
    check(first_overload_arg == EventArgW'(count_before + 16'd1),
          "AcOverload after the soft reset does not continue the count");
  endtask

  task automatic off_test();
    @(negedge clk);
    source   = SrcTone;
    tone_amp = 0.3;
    tone_hz  = 500.0;
    wait_slots(5);
    wait_cycles(333);
    @(negedge clk);
    ac_enable = 1'b0;
    @(negedge clk);
    @(negedge clk);
    check(!rcv_pdm && !rcv_en, "outputs not 0 after the path went off");
    wait_slots(5);
    ac_enable = 1'b1;
    wait_slots(5);
    wait_cycles(1000);
    @(negedge clk);
    map_valid = 1'b0;
    @(negedge clk);
    @(negedge clk);
    check(!rcv_pdm && !rcv_en, "outputs not 0 without a valid map");
    wait_slots(3);
    map_valid = 1'b1;
    wait_slots(5);
  endtask

  // Soft resets around a strobe: one cycle before it, so its cause falls in the reset, in
  // its cycle, and one cycle after it. The event must arrive exactly when the model's
  // strobe is high, with the overload count including its own overload.
  int unsigned first_cycle_overloads;
  int unsigned first_cycle_overload_faults;
  int unsigned first_cycle_mpo_faults;
  bit reset_first_q;

  always @(posedge clk) begin
    reset_first_q <= rst_n;
    if (blk_rst_n && !rst_n && reset_first_q) begin
      if (model_overload) first_cycle_overloads++;
      if (model_fault_overload) first_cycle_overload_faults++;
      if (model_fault_mpo) first_cycle_mpo_faults++;
    end
  end

  task automatic soft_reset_at(int offset, bit on_mpo);
    if (offset < 0) begin
      do @(negedge clk); while (!slot_tick);
    end else begin
      do @(negedge clk); while (!(on_mpo ? model_fault_mpo : model_fault_overload));
      repeat (offset) @(negedge clk);
    end
    rst_n = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic soft_reset_event_test();
    int unsigned lost_before;
    @(negedge clk);
    mute_on_fault = 1'b0;
    ready_prob = 1.0;
    ovl_window = 16'd100;
    lost_before = events_lost;
    first_cycle_overloads = 0;
    first_cycle_overload_faults = 0;
    first_cycle_mpo_faults = 0;

    // Overloads, repeated within the window, meeting the reset where one is also a fault
    mpo = 16'(MpoCeiling);
    source = SrcConst;
    source_const = FullScale - 1;
    for (int offset = -1; offset <= 1; offset++) begin
      wait_slots(3);
      soft_reset_at(offset, 1'b0);
    end
    source = SrcZero;
    wait_slots(150);

    // MPO excess, one per slot
    mpo = 16'd2000;
    source = SrcTone;
    tone_amp = 0.5;
    tone_hz = 1000.0;
    for (int offset = 0; offset <= 1; offset++) begin
      wait_slots(3);
      soft_reset_at(offset, 1'b1);
    end
    source = SrcZero;
    mpo = 16'(MpoCeiling);
    wait_slots(10);

    $display(
        "soft reset events: first reset cycles held %0d overloads, %0d overload faults and %0d MPO faults, %0d events counted lost",
        first_cycle_overloads, first_cycle_overload_faults, first_cycle_mpo_faults,
        events_lost - lost_before);
    check(
        first_cycle_overloads == 1 && first_cycle_overload_faults == 1 &&
              first_cycle_mpo_faults == 1,
        "not one soft reset begun in the cycle of each strobe");
    check(
        expect_mpo.size() == 0 && expect_overload.size() == 0 && expect_fault_overload.size() == 0,
        "an event of a strobe in the first cycle of a soft reset never arrived");
    check(events_lost == lost_before, "event counted lost with the log always ready");
    ready_prob = 0.7;
  endtask

  task automatic stall_test();
    int raised_before;
    int got_before;
    int lost_before;
    @(negedge clk);
    lost_mode = 1'b1;
    ready_low = 1'b1;
    ovl_window = 16'd1;
    mpo = 16'(MpoCeiling);
    raised_before = count_fault_mpo + count_overload + count_fault_overload;
    got_before = events_got;
    lost_before = events_lost;
    source = SrcConst;
    source_const = FullScale - 1;
    wait_slots(4);
    source = SrcZero;
    wait_slots(100);
    ready_low = 1'b0;
    wait_slots(2);
    $display("event log stalled: %0d raised, %0d taken, %0d counted lost",
             count_fault_mpo + count_overload + count_fault_overload - raised_before,
             events_got - got_before, events_lost - lost_before);
    check(events_lost > lost_before, "no event counted lost while the log was stalled");
    check(
        count_fault_mpo + count_overload + count_fault_overload - raised_before
          == events_got - got_before + events_lost - lost_before,
        "events neither taken nor counted lost");
    expect_mpo.delete();
    expect_fault_overload.delete();
    expect_overload.delete();
    lost_mode = 1'b0;
  endtask

  real noise_nominal;
  real noise_fast;
  real noise_slow;

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    blk_rst_n = 1'b0;
    watch_overload_arg = 1'b0;
    overload_args_seen = 0;
    timebase_reset = 1'b1;
    ppm = 0.0;
    ppm_acc = 0.0;
    step_request = 0;
    slot_count = 0;
    slot_cycles_total = 0;
    map_valid = 1'b0;
    ac_enable = 1'b0;
    mpo = '0;
    ovl_window = 16'd100;
    mute = 1'b0;
    mute_on_fault = 1'b0;
    ready_prob = 0.7;
    ready_low = 1'b0;
    source = SrcZero;
    extra_valid = 1'b0;
    measuring = 1'b0;
    track_peak = 1'b0;
    lost_mode = 1'b0;
    first_overload_fault_free = 1'b0;
    quiet_slots = 0;
    sample_valid = 1'b0;
    sample_data = '0;
    sections = 0;
    load_lowpass();
    load_overshoot();
    load_analysis_delay();
    reset_receiver();
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    blk_rst_n = 1'b1;
    timebase_reset = 1'b0;

    // Off after reset
    wait_slots(3);
    check(!rcv_pdm && !rcv_en, "outputs not 0 with the path off");
    map_valid = 1'b1;
    ac_enable = 1'b1;
    mpo = 16'(MpoCeiling);
    wait_slots(3);

    noise_run("20-cycle periods", 0.0, noise_nominal);
    noise_run("follower +200 ppm", 200.0, noise_fast);
    noise_run("follower -200 ppm", -200.0, noise_slow);
    overshoot_test();
    comparator_test();
    swap_test();
    overload_test();
    overload_edge_test();
    mute_test();
    step_test();
    off_test();
    reset_test();
    soft_reset_count_test();
    soft_reset_event_test();
    stall_test();

    wait_slots(4);
    check(
        expect_mpo.size() == 0 && expect_overload.size() == 0 && expect_fault_overload.size() == 0,
        "events raised by the model never arrived");
    $display(
        "model comparison: %0d cycles, %0d mismatches; events %0d taken, faults MPO %0d, overloads %0d, overload faults %0d",
        compared, mismatches, events_got, count_fault_mpo, count_overload, count_fault_overload);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
