// Feedback canceller testbench: directed checks against the bit-true model, then the
// closed loop with each feedback path for the stable-gain, howl and tone figures

module tb_afc;
  import blw_pkg::*;
  import afc_model_pkg::*;

  localparam int CheckPeriod = 800;
  localparam int LoopPeriod = 352;
  localparam int PathLenMax = 256;
  localparam int NumPaths = 3;
  localparam int HilbertHalf = 15;
  localparam int HilbertLen = 2 * HilbertHalf + 1;
  localparam real SampleRate = 24000.0;
  localparam real FullScale = 8388608.0;
  localparam real LimiterLevel = 0.5 * FullScale;
  localparam int LimiterRelease = 10;
  localparam int HowlSamples = 1200;
  localparam int SearchSamples = 24000;
  localparam int SearchSettle = 12000;
  localparam real SearchSpan = 40.0;
  localparam real FitError = 0.2;
  localparam real ToneAbove = 10.0;
  localparam longint MaxCycles = 64'd2_000_000_000;

  typedef int int_queue_t[$];

  logic clk;
  logic rst_n;
  logic soft_rst_n;
  logic dp_rst_n;

  assign dp_rst_n = rst_n && soft_rst_n;

  blw_tick_if tick ();
  blw_map_if map ();
  blw_sample_if front ();
  blw_sample_if rear ();
  blw_sample_if reference ();
  blw_sample_if front_out ();
  blw_sample_if rear_out ();
  blw_fit_if fit ();
  blw_ac_ctrl_if ac_ctrl ();
  blw_event_if evt ();

  blw_afc u_dut (
      .clk_i     (clk),
      .rst_ni    (dp_rst_n),
      .blk_rst_ni(rst_n),
      .tick      (tick),
      .map       (map),
      .front     (front),
      .rear      (rear),
      .reference (reference),
      .front_out (front_out),
      .rear_out  (rear_out),
      .fit       (fit),
      .ac_ctrl   (ac_ctrl),
      .events    (evt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Map view and control inputs
  map_fields_t fields;
  logic map_valid;
  logic map_bank;

  always_comb begin
    map.valid = map_valid;
    map.bank = map_bank;
    map.fields = fields;
    map.derived = '0;
    map.elec_disable = '0;
    tick.slot_tick = 1'b0;
    tick.slot_phase = '0;
    tick.pdm_clk = 1'b0;
    tick.pdm_fall_en = 1'b0;
    tick.pdm_rise_en = 1'b0;
    tick.chip_en = 1'b0;
    tick.bit_en = 1'b0;
    tick.bt_sample_en = 1'b0;
    tick.compute_tick = 1'b0;
    tick.playout_tick = 1'b0;
    tick.slot_count = '0;
    tick.frame_count = '0;
  end

  // Fitted-path RAM side: random grants, two-cycle responses in order, word marks
  logic signed [AfcTapW-1:0] ram_word[FitPathWords];
  bit ram_ded[FitPathWords];
  bit ram_path_valid[AfcMics];
  bit ram_path_written[AfcMics];
  int ram_ready_percent;
  int unsigned ram_requests[AfcMics];
  int unsigned ram_responses[AfcMics];
  logic [6:0] rsp_index_q[2];
  logic [1:0] rsp_valid_q;

  always_comb begin
    fit.rsp_valid = rsp_valid_q[1];
    fit.rsp_tap   = ram_word[rsp_index_q[1]];
    fit.rsp_ded   = ram_ded[rsp_index_q[1]];
    for (int m = 0; m < AfcMics; m++) begin
      fit.path_valid[m]   = ram_path_valid[m];
      fit.path_written[m] = ram_path_written[m];
    end
  end

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      rsp_valid_q   <= '0;
      fit.req_ready <= 1'b0;
    end else begin
      rsp_valid_q[0] <= fit.req_valid && fit.req_ready;
      rsp_index_q[0] <= fit.req_index;
      rsp_valid_q[1] <= rsp_valid_q[0];
      rsp_index_q[1] <= rsp_index_q[0];
      fit.req_ready  <= ($urandom_range(0, 99) < ram_ready_percent);
      if (fit.req_valid && fit.req_ready) ram_requests[fit.req_index[6]]++;
      if (fit.rsp_valid) begin
        ram_responses[rsp_index_q[1][6]]++;
        // The RAM side marks a word bad when a read finds its double-bit error
        if (fit.rsp_ded) ram_path_valid[rsp_index_q[1][6]] = 0;
      end
      for (int m = 0; m < AfcMics; m++) begin
        if (fit.load_done[m]) ram_path_written[m] = 0;
      end
    end
  end

  // Event port with random stalls
  int evt_ready_percent;
  typedef struct {
    int code;
    int arg;
    int window;
  } seen_event_t;
  seen_event_t seen_events[$];
  int reference_count;

  always @(posedge clk) begin
    evt.ready <= ($urandom_range(0, 99) < evt_ready_percent);
    if (rst_n && evt.valid && evt.ready) begin
      seen_event_t e;
      e.code = int'(evt.evt.code);
      e.arg = int'(evt.evt.arg);
      e.window = reference_count;
      seen_events.push_back(e);
    end
  end

  // Guard and fault strobes, counted against the events on the block reset as AC_COUNTS
  // and AC_FAULT count them
  int guard_strobes;
  int fault_strobes;
  int events_lost;
  always @(posedge clk) begin
    if (rst_n) begin
      if (ac_ctrl.guard_reset) guard_strobes++;
      if (ac_ctrl.fault_path) fault_strobes++;
      events_lost += int'(evt.lost);
    end
  end

  // Offsets of the guard and fault strobes from the reference that started their
  // sequence, and those strobes in the first cycle of a soft reset
  localparam int KindGuard = 0;
  localparam int KindFault = 1;
  localparam int Kinds = 2;
  localparam int KindCode[Kinds] = '{8'h72, 8'h88};

  longint unsigned edge_count;
  longint unsigned reference_edge;
  int strobe_offsets[Kinds][$];
  int first_cycle_strobes;
  logic dp_rst_q;

  always @(posedge clk) begin
    edge_count++;
    dp_rst_q <= dp_rst_n;
    if (dp_rst_n && reference.valid) reference_edge = edge_count;
    if (rst_n && ac_ctrl.guard_reset) begin
      strobe_offsets[KindGuard].push_back(int'(edge_count - reference_edge));
      if (!dp_rst_n && dp_rst_q) first_cycle_strobes++;
    end
    if (rst_n && ac_ctrl.fault_path) begin
      strobe_offsets[KindFault].push_back(int'(edge_count - reference_edge));
      if (!dp_rst_n && dp_rst_q) first_cycle_strobes++;
    end
  end

  // Scoreboard
  int errors;
  int checks;
  int events_compared;
  longint unsigned loop_noise_state;
  int samples_checked;
  int unsigned seed;
  afc_model model;
  bit restart_pending;
  bit restart_at_start;
  int mute_residue;
  longint last_mic[AfcMics];
  longint last_out[AfcMics];
  longint cycles;

  always @(posedge clk) begin
    cycles++;
    if (cycles > MaxCycles) $fatal(1, "cycle watchdog: %0d cycles", cycles);
  end

  // Every failure goes through $error, so the simulator reports it and fails the run.
  // A run that stops at its first error then keeps a short log.
  task automatic fail(string what);
    errors++;
    if (errors < 30) $error("%s", what);
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // Drive one cycle
  task automatic tick_clock(int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic pulse_restart();
    ac_ctrl.afc_restart = 1'b1;
    tick_clock();
    ac_ctrl.afc_restart = 1'b0;
    restart_pending = 1;
  endtask

  function automatic conditions_t conditions_now();
    conditions_t c;
    c.active = map_valid && fields.ac.enable;
    c.adapt = fields.ac.afc_adapt;
    c.freeze = ac_ctrl.afc_freeze;
    c.mute = ac_ctrl.rcv_mute;
    c.restart = restart_pending;
    c.map_valid = map_valid;
    c.bank = map_bank;
    c.path_written = {ram_path_written[1], ram_path_written[0]};
    c.bulk = (fields.ac.afc_bulk == 0) ? 1 : int'(fields.ac.afc_bulk);
    c.mu = int'(fields.ac.afc_mu);
    c.bound = int'(fields.ac.afc_tap_bound);
    c.hold = int'(fields.ac.afc_guard_hold);
    c.margin = int'(fields.ac.afc_guard_margin);
    return c;
  endfunction

  // Feedback paths at 24 kHz and the bulk delay that suits each
  real path_taps[NumPaths][AfcMics][PathLenMax];
  int path_len[NumPaths][AfcMics];
  int path_bulk[NumPaths];
  string path_name[NumPaths];

  task automatic read_paths();
    int  fd;
    int  got;
    real v;
    for (int p = 0; p < NumPaths; p++) begin
      fd = $fopen($sformatf("path%0d.txt", p), "r");
      if (fd == 0) $fatal(1, "path%0d.txt missing, run gen.py first", p);
      got = $fscanf(fd, "%s %d %d %d", path_name[p], path_bulk[p], path_len[p][0], path_len[p][1]);
      if (got != 4 || path_len[p][0] > PathLenMax || path_len[p][1] > PathLenMax)
        $fatal(1, "path%0d.txt header unreadable", p);
      for (int m = 0; m < AfcMics; m++) begin
        for (int j = 0; j < path_len[p][m]; j++) begin
          got = $fscanf(fd, "%f", v);
          if (got != 1) $fatal(1, "path%0d.txt tap %0d of mic %0d unreadable", p, j, m);
          path_taps[p][m][j] = v;
        end
      end
      $fclose(fd);
    end
  endtask

  // Fitted path: the path's 64 taps after the bulk delay, each off by the given error
  task automatic write_fitted(int p, real error, real scale);
    real v;
    for (int m = 0; m < AfcMics; m++) begin
      for (int k = 0; k < AfcTaps; k++) begin
        int j;
        j = path_bulk[p] + k;
        v = (j < path_len[p][m]) ? path_taps[p][m][j] * scale : 0.0;
        v = v * (1.0 + error * gaussian());
        ram_word[m*AfcTaps+k] = AfcTapW'(longint'($floor(v * FullScale + 0.5)));
        ram_ded[m*AfcTaps+k] = 0;
      end
      ram_path_valid[m]   = 1;
      ram_path_written[m] = 1;
    end
  endtask

  // The loop's fitted start: the same error pattern in every run of a path
  task automatic write_fitted_fixed(int p, real error);
    real v;
    loop_noise_state = 64'd777 + longint'(p);
    for (int m = 0; m < AfcMics; m++) begin
      for (int k = 0; k < AfcTaps; k++) begin
        int j;
        j = path_bulk[p] + k;
        v = (j < path_len[p][m]) ? path_taps[p][m][j] : 0.0;
        v = v * (1.0 + error * loop_gaussian());
        ram_word[m*AfcTaps+k] = AfcTapW'(longint'($floor(v * FullScale + 0.5)));
        ram_ded[m*AfcTaps+k] = 0;
      end
      ram_path_valid[m]   = 1;
      ram_path_written[m] = 1;
    end
  endtask

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1, 1_000_000))) / 1_000_000.0;
    u2 = (real'($urandom_range(0, 1_000_000))) / 1_000_000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.141592653589793 * u2);
  endfunction

  // Directed checks against the model

  real check_path[AfcMics][PathLenMax];
  int check_len;
  longint check_ref_hist[PathLenMax];
  real check_ref_level;
  real check_mic_level;
  int model_load_window[AfcMics];

  function automatic longint next_reference();
    longint r;
    if (ac_ctrl.rcv_mute) return 0;
    r = longint'($floor(gaussian() * check_ref_level));
    return sat24(r);
  endfunction

  function automatic longint mic_sample(int m);
    real v;
    v = gaussian() * check_mic_level;
    for (int j = 1; j < check_len; j++) v += check_path[m][j] * real'(check_ref_hist[j-1]);
    return sat24(longint'($floor(v + 0.5)));
  endfunction

  // Soft reset asked of check_period: the kind and mic of the strobe it waits for, and the
  // reset's first cycle relative to that strobe
  int soft_kind;
  int soft_mic;
  int soft_delta;
  int strobe_offset[Kinds][AfcMics];
  bit soft_done;
  int strobes_at_start[Kinds];
  int strobe_resets;

  // One sample period: microphones, outputs, reference, then the loads and status
  task automatic check_period(bit reset_inside = 0);
    longint mic[AfcMics];
    longint expected[AfcMics];
    longint r;
    bit ask[AfcMics];
    conditions_t c;
    bit active;
    int reset_at;
    int_queue_t planned;

    active = map_valid && fields.ac.enable;
    strobes_at_start[KindGuard] = guard_strobes;
    strobes_at_start[KindFault] = fault_strobes;
    foreach (strobe_offsets[k]) strobe_offsets[k].delete();
    for (int m = 0; m < AfcMics; m++) begin
      mic[m] = mic_sample(m);
      expected[m] = model.subtract(m, mic[m], active);
    end
    front.valid = 1'b1;
    rear.valid  = 1'b1;
    front.data  = SampleW'(mic[0]);
    rear.data   = SampleW'(mic[1]);
    tick_clock();
    front.valid = 1'b0;
    rear.valid  = 1'b0;
    check(front_out.valid && rear_out.valid, "outputs not valid one cycle after the inputs");
    check(front_out.data == SampleW'(expected[0]), $sformatf(
          "sample %0d front: %0d, expected %0d", samples_checked, front_out.data, expected[0]));
    for (int m = 0; m < AfcMics; m++) last_mic[m] = mic[m];
    last_out[0] = longint'(front_out.data);
    last_out[1] = longint'(rear_out.data);
    check(rear_out.data == SampleW'(expected[1]), $sformatf(
          "sample %0d rear: %0d, expected %0d", samples_checked, rear_out.data, expected[1]));
    samples_checked++;

    // Loads of the last sequence must have ended by now
    for (int m = 0; m < AfcMics; m++) begin
      check(ram_requests[m] == ram_responses[m] && ram_responses[m] == 64 * model_load_window[m],
            $sformatf(
            "mic %0d: %0d requests, %0d responses, expected %0d words",
            m,
            ram_requests[m],
            ram_responses[m],
            64 * model_load_window[m]
            ));
    end

    r = next_reference();
    if (restart_at_start) restart_pending = 1;
    c = conditions_now();
    restart_pending = 0;
    reference.valid = 1'b1;
    reference.data = SampleW'(r);
    reference_count++;
    tick_clock();
    reference.valid = 1'b0;
    // A restart pulse in the start cycle itself counts for this sequence
    if (restart_at_start) begin
      ac_ctrl.afc_restart = 1'b1;
      tick_clock();
      ac_ctrl.afc_restart = 1'b0;
      restart_at_start = 0;
    end
    model.run_sequence(r, c, ask);
    for (int j = PathLenMax - 1; j > 0; j--) check_ref_hist[j] = check_ref_hist[j-1];
    check_ref_hist[0] = r;

    // The RAM state now decides each asked load
    for (int m = 0; m < AfcMics; m++) begin
      ram_requests[m] = 0;
      ram_responses[m] = 0;
      model_load_window[m] = 0;
    end
    for (int m = 0; m < AfcMics; m++) begin
      if (ask[m]) begin
        longint words[AfcTaps];
        bit any_ded;
        any_ded = 0;
        for (int k = 0; k < AfcTaps; k++) begin
          words[k] = longint'(ram_word[m*AfcTaps+k]);
          any_ded |= ram_ded[m*AfcTaps+k];
        end
        model.load_result(m, ram_path_valid[m] && !any_ded, words);
        if (ram_path_valid[m]) model_load_window[m] = 1;
      end
    end

    if (reset_inside) begin
      reset_at = $urandom_range(20, 300);
      tick_clock(reset_at);
      do_reset();
      return;
    end

    if (soft_mic >= 0) begin
      planned = model_args(KindCode[soft_kind], reference_count);
      foreach (planned[i]) begin
        if (planned[i] == soft_mic) begin
          soft_reset_at(strobe_offset[soft_kind][soft_mic] + soft_delta);
          soft_done = 1;
          return;
        end
      end
    end

    tick_clock(CheckPeriod - 300);
    check(ac_ctrl.adapting == {model.adapting[1], model.adapting[0]}, $sformatf(
          "adapting %b, expected %b%b", ac_ctrl.adapting, model.adapting[1], model.adapting[0]));
    for (int i = 0; i < 4; i++) begin
      int index;
      index = $urandom_range(0, FitPathWords - 1);
      ac_ctrl.tap_index = 7'(index);
      tick_clock();
      check(ac_ctrl.tap_value == AfcTapW'(model.taps[index/AfcTaps][index%AfcTaps]), $sformatf(
            "tap %0d reads %0d, expected %0d",
            index,
            ac_ctrl.tap_value,
            model.taps[index/AfcTaps][index%AfcTaps]
            ));
    end
    tick_clock(CheckPeriod - 300 - 2 - 4 - 20);
  endtask

  // Model and RAM port counts back to their reset state
  task automatic reset_model();
    model.reset();
    for (int m = 0; m < AfcMics; m++) begin
      ram_requests[m] = 0;
      ram_responses[m] = 0;
      model_load_window[m] = 0;
    end
  endtask

  // Reset in mid-traffic, then a sample in the first cycle after it
  task automatic do_reset();
    longint mic[AfcMics];
    longint expected[AfcMics];
    bit active;
    compare_events();
    rst_n = 1'b0;
    tick_clock(3);
    reset_model();
    rst_n  = 1'b1;
    active = map_valid && fields.ac.enable;
    for (int m = 0; m < AfcMics; m++) begin
      mic[m] = mic_sample(m);
      expected[m] = model.subtract(m, mic[m], active);
    end
    front.valid = 1'b1;
    rear.valid  = 1'b1;
    front.data  = SampleW'(mic[0]);
    rear.data   = SampleW'(mic[1]);
    tick_clock();
    front.valid = 1'b0;
    rear.valid  = 1'b0;
    check(
        front_out.valid && front_out.data == SampleW'(expected[0])
          && rear_out.data == SampleW'(expected[1]),
        "sample in the first cycle after reset");
    tick_clock(CheckPeriod - 10);
  endtask

  // Arguments of one code that the model raised for one window, in the order of the sequence
  function automatic int_queue_t model_args(int code, int window);
    int_queue_t args;
    foreach (model.events[i]) begin
      if (model.events[i].window == window && model.events[i].code == code) begin
        args.push_back(model.events[i].arg);
      end
    end
    return args;
  endfunction

  // Soft reset whose first cycle is the given number of cycles after the reference. A guard
  // reset or path fault is raised exactly when its counted strobe came before the reset or
  // in its first cycle, so of each kind the model keeps the earliest events of the window,
  // as many as there were strobes.
  task automatic soft_reset_at(int first_cycle);
    int window;
    int kept[Kinds];
    int strobes[Kinds];
    bit counted;
    int first_cycle_before;
    model_event_t events_kept[$];
    window = reference_count;
    first_cycle_before = first_cycle_strobes;
    if (reference_edge + longint'(first_cycle) < edge_count + 1) begin
      fail("soft reset asked before the current cycle");
    end
    tick_clock(int'(reference_edge + longint'(first_cycle) - 1 - edge_count));
    soft_rst_n = 1'b0;
    tick_clock(3);
    soft_rst_n = 1'b1;
    if (soft_delta == 0) begin
      check(first_cycle_strobes > first_cycle_before, $sformatf(
            "no strobe of code %02x in the first cycle of the soft reset", KindCode[soft_kind]));
      strobe_resets++;
    end
    reset_model();
    strobes[KindGuard] = guard_strobes - strobes_at_start[KindGuard];
    strobes[KindFault] = fault_strobes - strobes_at_start[KindFault];
    kept = '{default: 0};
    foreach (model.events[i]) begin
      counted = 1;
      for (int k = 0; k < Kinds; k++) begin
        if (model.events[i].window == window && model.events[i].code == KindCode[k]) begin
          if (kept[k] < strobes[k]) begin
            kept[k]++;
          end else begin
            counted = 0;
            if (k == KindGuard) model.guard_resets--;
            else model.faults--;
          end
        end
      end
      if (counted) events_kept.push_back(model.events[i]);
    end
    model.events = events_kept;
    for (int k = 0; k < Kinds; k++) begin
      check(kept[k] == strobes[k], $sformatf(
            "%0d strobes of code %02x up to the soft reset, the model has %0d",
            strobes[k],
            KindCode[k],
            kept[k]
            ));
    end
    tick_clock(CheckPeriod - 10);
  endtask

  // Events of the DUT and of the model, compared as sets per window
  function automatic string event_key(int window, int code, int arg);
    return $sformatf("%08d %02x %06x", window, code, arg);
  endfunction

  task automatic compare_events();
    string seen[$];
    string want[$];
    foreach (seen_events[i])
      seen.push_back(event_key(seen_events[i].window, seen_events[i].code, seen_events[i].arg));
    foreach (model.events[i])
      want.push_back(event_key(model.events[i].window, model.events[i].code, model.events[i].arg));
    seen.sort();
    want.sort();
    check(seen.size() == want.size(), $sformatf("%0d events, expected %0d", seen.size(), want.size()
          ));
    for (int i = 0; i < seen.size() && i < want.size(); i++) begin
      check(seen[i] == want[i], $sformatf("event %s, expected %s", seen[i], want[i]));
    end
    events_compared += want.size();
    seen_events.delete();
    model.events.delete();
  endtask

  task automatic set_check_path(int p, real scale);
    check_len = path_len[p][0] < path_len[p][1] ? path_len[p][0] : path_len[p][1];
    for (int m = 0; m < AfcMics; m++)
      for (int j = 0; j < check_len; j++) check_path[m][j] = path_taps[p][m][j] * scale;
  endtask

  task automatic commit_map();
    map_bank  = !map_bank;
    map_valid = 1'b1;
  endtask

  task automatic run_checks();
    int guard_before;
    for (int m = 0; m < AfcMics; m++) model_load_window[m] = 0;
    check_ref_level = 0.05 * FullScale;
    check_mic_level = 0.001 * FullScale;
    set_check_path(1, 1.0);
    ram_ready_percent = 60;
    evt_ready_percent = 50;

    // Pass-through with the map invalid, then valid with the path off
    map_valid = 1'b0;
    fields.ac.enable = 1'b0;
    repeat (60) check_period();
    commit_map();
    repeat (60) check_period();

    // Start from the fitted path and adapt
    write_fitted(1, 0.2, 1.0);
    fields.ac.enable = 1'b1;
    fields.ac.afc_adapt = 1'b1;
    fields.ac.afc_bulk = 6'(path_bulk[1]);
    fields.ac.afc_mu = 8'd64;
    commit_map();
    repeat (400) check_period();

    // Freeze, mute, adaptation off
    ac_ctrl.afc_freeze = 1'b1;
    repeat (40) check_period();
    ac_ctrl.afc_freeze = 1'b0;

    // Muted, the reference is zero and the estimate dies out after bulk + 64 samples
    ac_ctrl.rcv_mute = 1'b1;
    mute_residue = 0;
    for (int n = 0; n < 140; n++) begin
      check_period();
      if (n > path_bulk[1] + AfcTaps && (last_out[0] != last_mic[0] || last_out[1] != last_mic[1]))
        mute_residue++;
    end
    check(mute_residue == 0, $sformatf("%0d muted samples still carry an estimate", mute_residue));
    ac_ctrl.rcv_mute = 1'b0;
    fields.ac.afc_adapt = 1'b0;
    repeat (30) check_period();
    fields.ac.afc_adapt = 1'b1;

    // Restart between samples and in a start cycle, swap with and without written paths
    pulse_restart();
    repeat (20) check_period();
    restart_at_start = 1;
    repeat (20) check_period();
    write_fitted(1, 0.1, 1.0);
    ram_path_written[1] = 0;
    commit_map();
    repeat (20) check_period();
    commit_map();
    ram_path_written[0] = 1;
    repeat (20) check_period();

    // Double-bit error found by the load, then one the scrubber marked
    ram_ded[AfcTaps+10] = 1;
    pulse_restart();
    repeat (20) check_period();
    ram_ded[5] = 1;
    ram_path_valid[0] = 0;
    pulse_restart();
    repeat (20) check_period();
    // The second restart finds mic 1 still marked from the first, so three loads fail
    check(model.faults == 3 && fault_strobes == 3, $sformatf(
          "path faults: model %0d, strobes %0d, expected 3", model.faults, fault_strobes));

    // Rewrite both paths and swap
    write_fitted(1, 0.1, 1.0);
    commit_map();
    repeat (40) check_period();

    // Tap-distance guard
    fields.ac.afc_tap_bound = 16'd24;
    fields.ac.afc_mu = 8'd255;
    repeat (60) check_period();
    fields.ac.afc_tap_bound = 16'd0;
    fields.ac.afc_mu = 8'd64;

    // Power guard: a fitted path far above the real one
    guard_before = model.guard_resets;
    write_fitted(1, 0.0, 4.0);
    fields.ac.afc_guard_hold   = 16'd4;
    fields.ac.afc_guard_margin = 16'h0800;
    commit_map();
    repeat (60) check_period();
    check(model.guard_resets > guard_before, "no power guard reset in the power guard run");
    fields.ac.afc_guard_hold = 16'd0;
    write_fitted(1, 0.1, 1.0);
    commit_map();
    repeat (20) check_period();

    // Saturation: a loud microphone against a quiet reference and a large fitted path
    write_fitted(1, 0.0, 8.0);
    commit_map();
    fields.ac.afc_mu = 8'd255;
    check_ref_level  = 0.2 * FullScale;
    check_mic_level  = 0.9 * FullScale;
    repeat (20) check_period();
    check_ref_level = 0.0002 * FullScale;
    repeat (40) check_period();
    check_ref_level  = 0.05 * FullScale;
    check_mic_level  = 0.001 * FullScale;
    fields.ac.afc_mu = 8'd64;
    write_fitted(1, 0.1, 1.0);
    commit_map();
    repeat (20) check_period();

    // Path off and on again
    fields.ac.enable = 1'b0;
    repeat (20) check_period();
    fields.ac.enable = 1'b1;
    repeat (30) check_period();

    // Resets in mid-traffic, each followed by a sample in its first cycle
    check_period(1);
    repeat (30) check_period();
    check_period(1);
    repeat (30) check_period();

    // Soft resets around a tap-distance reset and a path fault of each mic: the cause in
    // the reset's first cycle, the strobe there, and the strobe one cycle before the reset
    soft_reset_checks();

    // Random conditions
    for (int block = 0; block < 40; block++) begin
      int choice;
      choice = $urandom_range(0, 11);
      unique case (choice)
        0: ac_ctrl.afc_freeze = !ac_ctrl.afc_freeze;
        1: ac_ctrl.rcv_mute = !ac_ctrl.rcv_mute;
        2: fields.ac.afc_adapt = !fields.ac.afc_adapt;
        3: fields.ac.afc_mu = 8'($urandom_range(0, 255));
        4: fields.ac.afc_bulk = 6'($urandom_range(0, 63));
        5: fields.ac.afc_tap_bound = ($urandom_range(0, 1) != 0) ? 16'($urandom_range(8, 200)) : '0;
        6: begin
          fields.ac.afc_guard_hold   = 16'($urandom_range(0, 8));
          fields.ac.afc_guard_margin = 16'($urandom_range(0, 16'h3000));
        end
        7: begin
          if ($urandom_range(0, 1) != 0) pulse_restart();
          else restart_at_start = 1;
        end
        8: begin
          write_fitted($urandom_range(0, 2), 0.3, 1.0);
          commit_map();
        end
        9: fields.ac.enable = !fields.ac.enable;
        10: set_check_path($urandom_range(0, 2), 1.0);
        default: check_ref_level = FullScale * (($urandom_range(0, 1) != 0) ? 0.3 : 0.0005);
      endcase
      repeat ($urandom_range(5, 25)) check_period();
    end
    ac_ctrl.afc_freeze = 1'b0;
    ac_ctrl.rcv_mute   = 1'b0;
    repeat (5) check_period();
    compare_events();
    check(guard_strobes == model.guard_resets, $sformatf(
          "guard strobes %0d, model guard resets %0d", guard_strobes, model.guard_resets));
    $display("saturated: %0d errors, %0d steps, %0d estimates", model.saturated_errors,
             model.saturated_gains, model.saturated_estimates);
    $display("checks: %0d samples, %0d events, %0d guard resets, %0d path faults, %0d restarts",
             samples_checked, events_compared, model.guard_resets, model.faults, model.restarts);
  endtask

  task automatic soft_reset_checks();
    int learned[Kinds][AfcMics];
    int lost_before;
    int resets_done;
    int_queue_t args;
    compare_events();
    evt_ready_percent = 100;
    learned = '{default: 0};
    lost_before = events_lost;
    resets_done = 0;
    strobe_resets = 0;

    for (int kind = 0; kind < Kinds; kind++) begin
      // Tap-distance resets in most sequences, or a path refused at once by every restart
      if (kind == KindGuard) begin
        fields.ac.afc_tap_bound = 16'd1;
        fields.ac.afc_mu = 8'd255;
      end else begin
        fields.ac.afc_tap_bound = 16'd0;
        fields.ac.afc_mu = 8'd64;
        ram_path_valid[0] = 0;
        ram_path_valid[1] = 0;
      end

      // Strobe offsets from sequences whose strobes of this kind the model names one by one
      for (int n = 0; n < 100 && !(learned[kind][0] && learned[kind][1]); n++) begin
        if (kind == KindFault) pulse_restart();
        check_period();
        args = model_args(KindCode[kind], reference_count);
        if (args.size() == strobe_offsets[kind].size() && args.size() > 0) begin
          foreach (args[i]) begin
            if (args[i] < AfcMics) begin
              strobe_offset[kind][args[i]] = strobe_offsets[kind][i];
              learned[kind][args[i]] = 1;
            end
          end
        end
      end
      check(learned[kind][0] && learned[kind][1], $sformatf(
            "no strobe of code %02x for each mic to time the soft resets", KindCode[kind]));

      for (int m = 0; m < AfcMics; m++) begin
        for (int delta = -1; delta <= 1; delta++) begin
          soft_kind  = kind;
          soft_mic   = m;
          soft_delta = delta;
          soft_done  = 0;
          for (int n = 0; n < 100 && !soft_done; n++) begin
            if (kind == KindFault) pulse_restart();
            check_period();
          end
          soft_mic = -1;
          resets_done += soft_done;
          repeat (4) check_period();
        end
      end
    end
    compare_events();
    $display("soft resets: %0d of 12 met their strobe, %0d began in the cycle of their strobe",
             resets_done, strobe_resets);
    check(resets_done == 12 && strobe_resets == 4, "a soft reset found no strobe to meet");
    check(events_lost == lost_before, "event counted lost with the port always ready");

    write_fitted(1, 0.1, 1.0);
    commit_map();
    fields.ac.afc_tap_bound = 16'd0;
    fields.ac.afc_mu = 8'd64;
    evt_ready_percent = 50;
    repeat (20) check_period();
  endtask

  // Closed loop

  real hilbert[HilbertLen];
  real fwd_hist[HilbertLen];
  real rcv_hist[PathLenMax];
  real phase;
  real limiter_env;
  real noise_state;

  typedef struct {
    int  longest_howl_after;
    int  last_howl_end;
    real tone_re;
    real tone_im;
    int  tone_count;
    real out_power;
    int  out_count;
  } loop_result_t;

  task automatic design_hilbert();
    for (int k = 0; k < HilbertLen; k++) begin
      int n;
      n = k - HilbertHalf;
      if (n % 2 == 0) begin
        hilbert[k] = 0.0;
      end else begin
        hilbert[k] = 2.0 / (3.141592653589793 * n) *
            (0.54 + 0.46 * $cos(3.141592653589793 * n / (HilbertHalf + 1)));
      end
    end
  endtask

  // The forward path: gain, frequency shift, fast limiter
  function automatic real forward(real x, real gain, real shift_hz, output bit limiting);
    real direct;
    real quad;
    real y;
    for (int k = HilbertLen - 1; k > 0; k--) fwd_hist[k] = fwd_hist[k-1];
    fwd_hist[0] = x * gain;
    if (shift_hz == 0.0) begin
      y = fwd_hist[HilbertHalf];
    end else begin
      direct = fwd_hist[HilbertHalf];
      quad   = 0.0;
      for (int k = 0; k < HilbertLen; k++) quad += hilbert[k] * fwd_hist[k];
      y = direct * $cos(phase) - quad * $sin(phase);
      phase += 2.0 * 3.141592653589793 * shift_hz / SampleRate;
      if (phase > 2.0 * 3.141592653589793) phase -= 2.0 * 3.141592653589793;
    end
    if ((y < 0.0 ? -y : y) > limiter_env) limiter_env = (y < 0.0 ? -y : y);
    else limiter_env = limiter_env - limiter_env / real'(1 << LimiterRelease);
    limiting = (limiter_env > LimiterLevel);
    if (limiting) y = y * LimiterLevel / limiter_env;
    return y;
  endfunction

  typedef enum int {
    LoopOff,
    LoopDut,
    LoopModel
  } loop_mode_e;

  int  loop_mu;
  int  rcv_write;
  int  loop_mute_at;
  real mute_error_before;
  real mute_error_after;
  real mute_source_after;
  int  loop_mismatches;
  int  loop_samples_compared;

  // The loop's own noise restarts with every run, so a model run and a DUT run at the
  // same settings see the same sound
  function automatic real loop_uniform();
    loop_noise_state = loop_noise_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return (real'(loop_noise_state >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic real loop_gaussian();
    real u1;
    real u2;
    u1 = loop_uniform();
    u2 = loop_uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.141592653589793 * u2);
  endfunction

  // One closed-loop run. The canceller is either bypassed (the pass-through checks above
  // show the DUT to be exact there), the DUT, or the bit-true model; the last two run
  // the same fitted start, the model in zero time.
  task automatic run_loop(input int p, input real gain_db, input loop_mode_e mode, input bit adapt,
                          input real shift_hz, input real tone_hz, input int samples,
                          input int change_at, input real fit_error, input int measure_from,
                          output loop_result_t result);
    real gain;
    real input_level;
    real s;
    real fb;
    real out;
    real path_scale;
    longint mic[AfcMics];
    longint r;
    bit limiting;
    int howl_run;
    real e0;
    afc_model loop_model;
    conditions_t c;
    bit ask[AfcMics];

    gain = 10.0 ** (gain_db / 20.0);
    // The open-loop output sits 20 dB below the limiter
    input_level = LimiterLevel * 0.1 / gain;
    phase = 0.0;
    limiter_env = 0.0;
    noise_state = 0.0;
    rcv_write = 0;
    for (int k = 0; k < HilbertLen; k++) fwd_hist[k] = 0.0;
    for (int j = 0; j < PathLenMax; j++) rcv_hist[j] = 0.0;
    result.longest_howl_after = 0;
    result.last_howl_end = -1;
    result.tone_re = 0.0;
    result.tone_im = 0.0;
    result.tone_count = 0;
    result.out_power = 0.0;
    result.out_count = 0;
    howl_run = 0;
    path_scale = 1.0;

    if (mode != LoopOff) begin
      write_fitted_fixed(p, fit_error);
      fields.ac.enable = 1'b1;
      fields.ac.afc_adapt = adapt;
      fields.ac.afc_bulk = 6'(path_bulk[p]);
      fields.ac.afc_mu = 8'(loop_mu);
      fields.ac.afc_tap_bound = '0;
      fields.ac.afc_guard_hold = '0;
      map_valid = 1'b1;
      ac_ctrl.afc_freeze = 1'b0;
      ac_ctrl.rcv_mute = 1'b0;
    end
    if (mode != LoopOff) begin
      loop_model = new();
      c = conditions_now();
      c.restart = 0;
      c.path_written = '0;
      for (int n = 0; n < 2; n++) begin
        loop_model.run_sequence(0, c, ask);
        for (int m = 0; m < AfcMics; m++) begin
          if (ask[m]) begin
            longint words[AfcTaps];
            for (int k = 0; k < AfcTaps; k++) words[k] = longint'(ram_word[m*AfcTaps+k]);
            loop_model.load_result(m, 1, words);
          end
        end
      end
    end
    loop_noise_state = 64'd12345 + longint'(seed);
    if (mode == LoopDut) begin
      rst_n = 1'b0;
      tick_clock(3);
      rst_n = 1'b1;
      ram_ready_percent = 100;
      evt_ready_percent = 100;
      // Load the fitted paths before the sound starts
      for (int n = 0; n < 2; n++) begin
        reference.valid = 1'b1;
        reference.data  = '0;
        tick_clock();
        reference.valid = 1'b0;
        tick_clock(LoopPeriod - 1);
      end
    end

    for (int n = 0; n < samples; n++) begin
      if (n == change_at) path_scale = 10.0 ** (10.0 / 20.0);
      if (tone_hz > 0.0) begin
        s = input_level * 1.41421356 * $sin(2.0 * 3.141592653589793 * tone_hz * n / SampleRate);
      end else begin
        noise_state = 0.7 * noise_state + loop_gaussian();
        s = input_level * noise_state * 0.714;
      end
      for (int m = 0; m < AfcMics; m++) begin
        fb = 0.0;
        for (int j = 1; j < path_len[p][m]; j++) begin
          fb += path_taps[p][m][j] * rcv_hist[(rcv_write-j+PathLenMax)%PathLenMax];
        end
        mic[m] = sat24(longint'($floor(s + fb * path_scale + 0.5)));
      end
      unique case (mode)
        LoopDut: begin
          longint expected[AfcMics];
          front.valid = 1'b1;
          rear.valid  = 1'b1;
          front.data  = SampleW'(mic[0]);
          rear.data   = SampleW'(mic[1]);
          for (int m = 0; m < AfcMics; m++) expected[m] = loop_model.subtract(m, mic[m], 1);
          tick_clock();
          front.valid = 1'b0;
          rear.valid = 1'b0;
          e0 = real'(front_out.data);
          loop_samples_compared++;
          if (front_out.data != SampleW'(expected[0]) || rear_out.data != SampleW'(expected[1])) begin
            loop_mismatches++;
            fail($sformatf("closed loop sample %0d differs from the model", n));
          end
        end
        LoopModel: begin
          e0 = real'(loop_model.subtract(0, mic[0], 1));
          void'(loop_model.subtract(1, mic[1], 1));
        end
        default: e0 = real'(mic[0]);
      endcase
      out = forward(e0, gain, shift_hz, limiting);
      if (loop_mute_at >= 0 && n >= loop_mute_at) out = 0.0;
      r = sat24(longint'($floor(out + 0.5)));

      // Cancelled front signal just before the mute and at the end of the run
      if (loop_mute_at >= 0 && n >= loop_mute_at - 2400 && n < loop_mute_at) begin
        mute_error_before += e0 * e0;
      end
      if (loop_mute_at >= 0 && n >= samples - 2400) begin
        mute_error_after += e0 * e0;
        mute_source_after += s * s;
      end
      rcv_hist[rcv_write] = real'(r);
      rcv_write = (rcv_write + 1) % PathLenMax;
      if (loop_mute_at >= 0 && n == loop_mute_at - 1) begin
        ac_ctrl.rcv_mute = 1'b1;
        c.mute = 1;
      end
      if (mode == LoopDut) begin
        reference.valid = 1'b1;
        reference.data  = SampleW'(r);
        tick_clock();
        reference.valid = 1'b0;
        tick_clock(LoopPeriod - 2);
      end
      if (mode != LoopOff) begin
        loop_model.run_sequence(r, c, ask);
        check(!ask[0] && !ask[1], "a guard or load request in the closed loop");
      end

      // Howl runs and measurements
      if (limiting) begin
        howl_run++;
      end else begin
        if (howl_run > HowlSamples) result.last_howl_end = n;
        howl_run = 0;
      end
      if (n >= measure_from && howl_run > result.longest_howl_after)
        result.longest_howl_after = howl_run;
      if (n >= measure_from) begin
        result.out_power += real'(r) * real'(r);
        result.out_count++;
        if (tone_hz > 0.0) begin
          real w;
          w = 2.0 * 3.141592653589793 * (tone_hz + shift_hz) * n / SampleRate;
          result.tone_re += real'(r) * $cos(w);
          result.tone_im += real'(r) * $sin(w);
          result.tone_count++;
        end
      end
    end
    if (howl_run > HowlSamples) result.last_howl_end = samples;
  endtask

  // Stable: the limiter never holds for more than 50 ms after the first half second
  function automatic bit stable(loop_result_t r);
    return r.longest_howl_after <= HowlSamples;
  endfunction

  real shift_on_hz;
  real added_gain  [NumPaths];
  real howl_exit_ms[NumPaths];
  real tone_loss_db[NumPaths];
  bit  loop_pass;

  // Largest stable gain in 1 dB steps between low (stable) and high (unstable)
  task automatic search_limit(input int p, input loop_mode_e mode, input real low_in,
                              input real high_in, output real limit);
    loop_result_t res;
    real low;
    real high;
    real mid;
    low  = low_in;
    high = high_in;
    while (high - low > 1.0) begin
      mid = $floor((low + high) / 2.0);
      run_loop(p, mid, mode, 1, shift_on_hz, 0.0, SearchSamples, -1, FitError, SearchSettle, res);
      if (stable(res)) low = mid;
      else high = mid;
    end
    limit = low;
  endtask

  task automatic run_path(int p);
    loop_result_t res;
    loop_result_t frozen;
    real off_limit;
    real on_limit;
    real p_adapt;
    real p_frozen;
    bit confirmed;
    int longest_after;

    // Canceller off, then on from the fitted start. The model finds the on limit in zero
    // time, and the DUT must then be stable there and howl 1 dB above it.
    search_limit(p, LoopOff, -30.0, 90.0, off_limit);
    run_loop(p, off_limit + SearchSpan, LoopModel, 1, shift_on_hz, 0.0, SearchSamples, -1, FitError,
             SearchSettle, res);
    if (stable(res)) on_limit = off_limit + SearchSpan;
    else search_limit(p, LoopModel, off_limit, off_limit + SearchSpan, on_limit);
    run_loop(p, on_limit, LoopDut, 1, shift_on_hz, 0.0, SearchSamples, -1, FitError, SearchSettle,
             res);
    confirmed = stable(res);
    added_gain[p] = on_limit - off_limit;

    // A 10 dB path change half a second in, at the target's 15 dB above the off limit
    run_loop(p, off_limit + 15.0, LoopDut, 1, shift_on_hz, 0.0, 28800, 12000, FitError, 12000, res);
    howl_exit_ms[p] = (res.last_howl_end < 0) ? 0.0 : (res.last_howl_end - 12000) / 24.0;
    longest_after   = res.longest_howl_after;

    // A 2 s tone, the DUT adapting against the model frozen, both from the fitted start
    run_loop(p, off_limit + ToneAbove, LoopDut, 1, shift_on_hz, 1000.0, 48000, -1, FitError, 36000,
             res);
    run_loop(p, off_limit + ToneAbove, LoopModel, 0, shift_on_hz, 1000.0, 48000, -1, FitError,
             36000, frozen);
    p_adapt = (res.tone_re * res.tone_re + res.tone_im * res.tone_im);
    p_frozen = (frozen.tone_re * frozen.tone_re + frozen.tone_im * frozen.tone_im);
    tone_loss_db[p] = 10.0 * $log10(p_frozen / (p_adapt + 1.0e-30));

    // Muted at 10 dB above the off limit, the cancelled signal must not grow
    if (p == NumPaths - 1) begin
      loop_mute_at = 12000;
      mute_error_before = 0.0;
      mute_error_after = 0.0;
      mute_source_after = 0.0;
      run_loop(p, off_limit + 10.0, LoopDut, 1, shift_on_hz, 0.0, 16800, -1, FitError, 16800, res);
      loop_mute_at = -1;
      ac_ctrl.rcv_mute = 1'b0;
      $display(
          "path %s: muted at %0.1f dB gain, front output %0.2f dB against its level before the mute, %0.2f dB against the source",
          path_name[p], off_limit + 10.0, 10.0 * $log10(mute_error_after / mute_error_before),
          10.0 * $log10(mute_error_after / mute_source_after));
      check(mute_error_after <= mute_source_after * 1.0001 + 1.0,
            "the cancelled front signal grows after the mute");
    end

    $display(
        "path %s: canceller off limit %0.1f dB, on limit %0.1f dB, added stable gain %0.1f dB (target 15 dB)",
        path_name[p], off_limit, on_limit, added_gain[p]);
    if (on_limit >= off_limit + SearchSpan) begin
      $display("path %s: the on limit is the top of the search", path_name[p]);
    end
    if (!confirmed) begin
      $display("path %s: the DUT howls at the on limit that the model found", path_name[p]);
    end
    $display(
        "path %s: 10 dB path change at %0.1f dB gain, howl ends %0.1f ms after it, longest limiter hold after it %0.1f ms (target: none over 50 ms later than 500 ms)",
        path_name[p], off_limit + 15.0, howl_exit_ms[p], longest_after / 24.0);
    $display(
        "path %s: 2 s tone at 1 kHz, %0.1f dB gain, shift %0.1f Hz, loss %0.2f dB (target 3 dB)",
        path_name[p], off_limit + ToneAbove, shift_on_hz, tone_loss_db[p]);
    $fflush();
    if (added_gain[p] < 15.0 || !confirmed || howl_exit_ms[p] > 500.0 || tone_loss_db[p] > 3.0) begin
      loop_pass = 0;
      $error("path %s: the closed loop misses a target", path_name[p]);
    end
  endtask

  int shift_plus;
  int seed_file;

  initial begin
    string only;
    rst_n = 1'b0;
    soft_rst_n = 1'b1;
    soft_kind = KindGuard;
    soft_mic = -1;
    soft_delta = 0;
    first_cycle_strobes = 0;
    events_lost = 0;
    edge_count = 0;
    reference_edge = 0;
    map_valid = 1'b0;
    map_bank = 1'b0;
    fields = '0;
    front.valid = 1'b0;
    rear.valid = 1'b0;
    front.data = '0;
    rear.data = '0;
    reference.valid = 1'b0;
    reference.data = '0;
    ac_ctrl.rcv_mute = 1'b0;
    ac_ctrl.afc_freeze = 1'b0;
    ac_ctrl.afc_restart = 1'b0;
    ac_ctrl.volume = '0;
    ac_ctrl.tap_index = '0;
    errors = 0;
    checks = 0;
    loop_mismatches = 0;
    loop_samples_compared = 0;
    cycles = 0;
    restart_pending = 0;
    restart_at_start = 0;
    loop_mute_at = -1;
    reference_count = 0;
    ram_ready_percent = 60;
    evt_ready_percent = 50;
    for (int i = 0; i < FitPathWords; i++) begin
      ram_word[i] = '0;
      ram_ded[i]  = 0;
    end
    for (int m = 0; m < AfcMics; m++) begin
      ram_path_valid[m] = 1;
      ram_path_written[m] = 0;
      ram_requests[m] = 0;
      ram_responses[m] = 0;
    end
    // The runner hands the seed to gen.py, which leaves it in seed.txt for every simulator
    seed_file = $fopen("seed.txt", "r");
    if (seed_file == 0 || $fscanf(seed_file, "%d", seed) != 1)
      $fatal(1, "seed.txt missing, run gen.py first");
    $fclose(seed_file);
    void'($urandom(seed));
    model = new();
    read_paths();
    design_hilbert();
    if (!$value$plusargs("shift=%d", shift_plus)) shift_plus = 20;
    shift_on_hz = real'(shift_plus);
    if (!$value$plusargs("mu=%d", loop_mu)) loop_mu = 2;

    tick_clock(4);
    rst_n = 1'b1;
    tick_clock(2);

    // +only=checks or +only=loop runs one half, for bring-up; the pass needs both
    if (!$value$plusargs("only=%s", only)) only = "";
    loop_pass = 1;
    if (only != "loop") begin
      run_checks();
    end else begin
      errors++;
      $error("directed checks skipped by +only=loop");
    end
    // The closed loop takes most of the run time, so only the first seed runs it
    if (only == "checks") begin
      loop_pass = 0;
      $error("closed loop skipped by +only=checks");
    end else if (seed == 1 || only == "loop") begin
      for (int p = 0; p < NumPaths; p++) run_path(p);
    end else begin
      $display("closed loop runs on seed 1 only");
    end

    $display("closed loop: %0d DUT samples against the model, %0d differ", loop_samples_compared,
             loop_mismatches);
    $display("seed %0d: %0d checks, %0d errors, %0d cycles", seed, checks, errors, cycles);
    if (errors == 0 && loop_pass) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
