// Control unit through its APB port, with ticks, memories, link and event sources as models

module tb_control;
  import blw_pkg::*;
  import blw_bin_pkg::*;

  localparam int ExpectWords = 5 + 2 * NumChannels;
  localparam int NumMaps = 8;
  localparam int AcMap = 6;
  localparam int AcRejectMap = 7;
  localparam longint WatchdogCycles = 3_000_000;
  localparam int PollLimit = 200_000;
  localparam int NumUnitSources = 11;
  localparam int SrcFilterbank = 2;
  localparam int SrcSupervisor = 6;
  localparam int SrcBinaural = 7;
  localparam int SrcAfc = 8;
  localparam int SrcAcPath = 9;
  localparam int SrcReceiver = 10;
  // Coefficient words the host can reach, the fitted paths included
  localparam int CoefWordsAll = FitPathBase + FitPathWords;
  // A restarted CRC sweep of one or two banks ends this many cycles after the restart
  localparam int SweepOneBankCycles = 132;
  localparam int SweepTwoBankCycles = 262;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  int errors = 0;
  int checks = 0;

  task automatic expect_equal(input string what, input longint got, input longint want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got 0x%0h, expected 0x%0h", what, got, want);
    end
  endtask

  // APB requester
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = 4'hF;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic mute_out;
  logic dp_rst_n;
  logic running;
  logic [NumChannels-1:0][1:0] stream_sel;
  logic fb_init_busy = 1'b0;

  blw_tick_if tick ();
  blw_map_if compute_map ();
  blw_map_if playout_map ();
  blw_mute_if mute ();
  blw_mem_if host_mem ();
  blw_mem_if scrub_mem ();
  blw_link_ctrl_if link ();
  blw_event_if ev_frontend ();
  blw_event_if ev_beamformer ();
  blw_event_if ev_filterbank ();
  blw_event_if ev_loudness ();
  blw_event_if ev_scheduler ();
  blw_event_if ev_framer ();
  blw_event_if ev_supervisor ();
  blw_event_if ev_binaural ();
  blw_event_if ev_afc ();
  blw_event_if ev_ac_path ();
  blw_event_if ev_receiver ();
  blw_bin_if bin ();
  blw_ac_ctrl_if ac_ctrl ();
  logic [AfcMics-1:0] fit_path_valid = '1;

  blw_control dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .irq_o           (irq),
      .mute_o          (mute_out),
      .tick            (tick),
      .compute_map     (compute_map),
      .playout_map     (playout_map),
      .mute            (mute),
      .host_mem        (host_mem),
      .scrub_mem       (scrub_mem),
      .link            (link),
      .frontend_event  (ev_frontend),
      .beamformer_event(ev_beamformer),
      .filterbank_event(ev_filterbank),
      .loudness_event  (ev_loudness),
      .scheduler_event (ev_scheduler),
      .framer_event    (ev_framer),
      .supervisor_event(ev_supervisor),
      .binaural_event  (ev_binaural),
      .afc_event       (ev_afc),
      .ac_path_event   (ev_ac_path),
      .receiver_event  (ev_receiver),
      .ac_ctrl         (ac_ctrl),
      .fit_path_valid_i(fit_path_valid),
      .bin             (bin),
      .dp_rst_no       (dp_rst_n),
      .running_o       (running),
      .stream_sel_o    (stream_sel),
      .fb_init_busy_i  (fb_init_busy)
  );

  // Timebase model
  int phase = 0;
  logic [31:0] slot_count = '0;
  logic [31:0] frame_count = '0;
  int slots_left = 0;
  int playout_left = 0;
  logic read_period = 1'b0;
  logic slot_tick_q;
  logic compute_tick_q;
  logic playout_tick_q;

  assign slot_tick_q = (phase == 0);
  assign compute_tick_q = (phase == int'(ComputePhase)) && (slots_left == 0);
  assign playout_tick_q = (phase == 0) && (playout_left == 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= 0;
      slot_count <= '0;
      frame_count <= '0;
      slots_left <= 0;
      playout_left <= 0;
      read_period <= 1'b0;
    end else begin
      phase <= (phase == int'(SlotCycles) - 1) ? 0 : phase + 1;
      if (slot_tick_q) begin
        slot_count <= slot_count + 1;
        if (slots_left > 0) slots_left <= slots_left - 1;
        if (playout_left > 0) playout_left <= playout_left - 1;
      end
      if (compute_tick_q) begin
        frame_count  <= frame_count + 1;
        read_period  <= 1'b1;
        playout_left <= 1;
      end
      // The next period comes from the compute-side view one cycle after the tick
      if (read_period) begin
        read_period <= 1'b0;
        slots_left <= compute_map.valid ? int'(compute_map.fields.frame_slots) :
            int'(NoMapFrameSlots);
      end
    end
  end

  assign tick.pdm_clk = 1'b0;
  assign tick.pdm_fall_en = 1'b0;
  assign tick.pdm_rise_en = 1'b0;
  assign tick.slot_tick = slot_tick_q && rst_n;
  assign tick.slot_phase = SlotPhaseW'(phase);
  assign tick.chip_en = 1'b0;
  assign tick.bit_en = 1'b0;
  assign tick.bt_sample_en = 1'b0;
  assign tick.compute_tick = compute_tick_q && rst_n;
  assign tick.playout_tick = playout_tick_q && rst_n;
  assign tick.slot_count = slot_count;
  assign tick.frame_count = frame_count;

  // Scheduler model of the release handshake
  logic   list_clean = 1'b0;
  logic   release_ok;
  longint release_cycle = -1;
  assign mute.release_ok = release_ok;
  assign release_ok = tick.playout_tick && mute.mute && mute.release_armed && list_clean;

  always @(posedge clk) begin
    if (tick.compute_tick) list_clean <= mute.release_armed && !mute.fault_pulse;
    else if (mute.fault_pulse) list_clean <= 1'b0;
    if (release_ok) release_cycle <= cycle;
    if (release_cycle >= 0 && cycle == release_cycle + 1 && mute_out !== 1'b0) begin
      errors++;
      $error("mute still high in the cycle after release_ok");
    end
  end

  // FAULT_CLEAR to RELEASE_ARMED, counted from the clear's access cycle
  longint clear_cycle = -1;
  int clear_to_armed = -1;
  always @(posedge clk) begin
    if (psel && penable && pready && pwrite && (paddr == RegFaultClear) &&
        (pwdata[NumFaults-1:0] != '0)) begin
      clear_cycle <= cycle;
      clear_to_armed <= -1;
    end else if (clear_cycle >= 0 && clear_to_armed < 0 && mute.release_armed) begin
      clear_to_armed <= int'(cycle - clear_cycle);
    end
  end

  // Coefficient RAM model on the host port
  logic [31:0] coef_model[CoefWordsAll];
  logic host_gnt = 1'b0;
  logic host_rvalid = 1'b0;
  logic [31:0] host_rdata = '0;
  int host_writes = 0;
  assign host_mem.gnt = host_gnt;
  assign host_mem.rvalid = host_rvalid;
  assign host_mem.rdata = host_rdata;
  assign host_mem.corrected = 1'b0;
  assign host_mem.uncorrectable = 1'b0;

  always @(posedge clk) begin
    host_rvalid <= 1'b0;
    host_gnt <= host_mem.req && !host_gnt && ($urandom_range(0, 2) != 0);
    if (host_mem.req && host_gnt) begin
      if (host_mem.ram != RamCoef) begin
        errors++;
        $error("host access to a RAM other than the coefficients");
      end
      if (host_mem.we) begin
        coef_model[host_mem.addr] <= host_mem.wdata;
        host_writes <= host_writes + 1;
      end else begin
        host_rvalid <= 1'b1;
        host_rdata  <= coef_model[host_mem.addr];
      end
    end
  end

  // Scrub port model with planted errors
  logic scrub_gnt = 1'b0;
  logic scrub_rvalid = 1'b0;
  logic scrub_corr = 1'b0;
  logic scrub_double = 1'b0;
  logic [31:0] scrub_rdata = '0;
  int scrub_reads = 0;
  int scrub_writebacks = 0;
  localparam logic [11:0] CorrectedAddr = 12'd1500;
  localparam logic [11:0] DoubleAddr = 12'd7;
  // A double error in a fitted-path word is the filterbank's to mark, not a RAM fault
  localparam logic [11:0] FitDoubleAddr = 12'd1600;
  int scrub_coef_last = -1;
  // Holds every grant back, so a read waits on the port
  bit scrub_stall = 1'b0;
  assign scrub_mem.gnt = scrub_gnt;
  assign scrub_mem.rvalid = scrub_rvalid;
  assign scrub_mem.rdata = scrub_rdata;
  assign scrub_mem.corrected = scrub_corr;
  assign scrub_mem.uncorrectable = scrub_double;

  always @(posedge clk) begin
    scrub_rvalid <= 1'b0;
    scrub_corr <= 1'b0;
    scrub_double <= 1'b0;
    scrub_gnt <= scrub_mem.req && !scrub_gnt && !scrub_stall && ($urandom_range(0, 3) != 0);
    if (scrub_mem.req && scrub_gnt) begin
      if (scrub_mem.we) begin
        scrub_writebacks <= scrub_writebacks + 1;
      end else begin
        scrub_reads <= scrub_reads + 1;
        scrub_rvalid <= 1'b1;
        scrub_rdata <= {20'h5A5A5, scrub_mem.addr};
        scrub_corr <= (scrub_mem.ram == RamCoef) && (scrub_mem.addr == CorrectedAddr);
        scrub_double <= ((scrub_mem.ram == RamHist) && (scrub_mem.addr == DoubleAddr)) ||
            ((scrub_mem.ram == RamCoef) && (scrub_mem.addr == FitDoubleAddr));
        if (scrub_mem.ram == RamCoef && int'(scrub_mem.addr) > scrub_coef_last) begin
          scrub_coef_last <= int'(scrub_mem.addr);
        end
      end
    end
  end

  // Supervisor model
  logic link_locked = 1'b1;
  logic [1:0] link_state = 2'd2;
  // The real supervisor is in the datapath reset and restarts lost
  bit follow_reset = 1'b0;

  always @(posedge clk) begin
    if (follow_reset && !dp_rst_n) begin
      link_locked <= 1'b0;
      link_state  <= 2'd0;
    end
  end
  logic [3:0] queue_level = '0;
  logic [7:0] valid_frames = '0;
  logic cmd_ready = 1'b0;
  logic report_valid = 1'b0;
  logic [ElecW-1:0] report_electrode = '0;
  logic [9:0] report_impedance = '0;
  logic report_compliance = 1'b0;
  int cmds_taken = 0;
  cmd_opcode_e last_cmd_opcode;
  logic [23:0] last_cmd_arg;
  assign link.locked = link_locked;
  assign link.state = link_state;
  assign link.queue_level = queue_level;
  assign link.cmd_waiting = 1'b0;
  assign link.valid_frames = valid_frames;
  logic cmd_done = 1'b0;
  logic cmd_failed = 1'b0;
  logic [3:0] cmd_seq = 4'd3;
  logic cmd_end = 1'b0;
  assign link.cmd_done = cmd_done;
  assign link.cmd_failed = cmd_failed;
  assign link.cmd_end = cmd_end;
  assign link.cmd_seq = cmd_seq;
  assign link.cmd_ready = cmd_ready;
  assign link.report_valid = report_valid;
  assign link.report_electrode = report_electrode;
  assign link.report_impedance = report_impedance;
  assign link.report_compliance = report_compliance;

  always @(posedge clk) begin
    if (link.cmd_valid && cmd_ready) begin
      cmds_taken <= cmds_taken + 1;
      last_cmd_opcode <= link.cmd_opcode;
      last_cmd_arg <= link.cmd_arg;
    end
  end

  // Unit event sources
  logic [NumUnitSources-1:0] ev_valid = '0;
  event_t ev_evt[NumUnitSources];
  logic [NumUnitSources-1:0] ev_ready;
  logic [EventLostW-1:0] ev_lost[NumUnitSources];
  initial
    for (int s = 0; s < NumUnitSources; s++) begin
      ev_evt[s]  = '0;
      ev_lost[s] = '0;
    end

  assign ev_frontend.valid = ev_valid[0];
  assign ev_frontend.evt = ev_evt[0];
  assign ev_frontend.lost = ev_lost[0];
  assign ev_beamformer.lost = ev_lost[1];
  assign ev_filterbank.lost = ev_lost[2];
  assign ev_loudness.lost = ev_lost[3];
  assign ev_scheduler.lost = ev_lost[4];
  assign ev_framer.lost = ev_lost[5];
  assign ev_supervisor.lost = ev_lost[6];
  assign ev_ready[0] = ev_frontend.ready;
  assign ev_beamformer.valid = ev_valid[1];
  assign ev_beamformer.evt = ev_evt[1];
  assign ev_ready[1] = ev_beamformer.ready;
  assign ev_filterbank.valid = ev_valid[2];
  assign ev_filterbank.evt = ev_evt[2];
  assign ev_ready[2] = ev_filterbank.ready;
  assign ev_loudness.valid = ev_valid[3];
  assign ev_loudness.evt = ev_evt[3];
  assign ev_ready[3] = ev_loudness.ready;
  assign ev_scheduler.valid = ev_valid[4];
  assign ev_scheduler.evt = ev_evt[4];
  assign ev_ready[4] = ev_scheduler.ready;
  assign ev_framer.valid = ev_valid[5];
  assign ev_framer.evt = ev_evt[5];
  assign ev_ready[5] = ev_framer.ready;
  assign ev_supervisor.valid = ev_valid[6];
  assign ev_supervisor.evt = ev_evt[6];
  assign ev_ready[6] = ev_supervisor.ready;
  assign ev_binaural.valid = ev_valid[7];
  assign ev_binaural.evt = ev_evt[7];
  assign ev_binaural.lost = ev_lost[7];
  assign ev_ready[7] = ev_binaural.ready;
  assign ev_afc.valid = ev_valid[SrcAfc];
  assign ev_afc.evt = ev_evt[SrcAfc];
  assign ev_afc.lost = ev_lost[SrcAfc];
  assign ev_ready[SrcAfc] = ev_afc.ready;
  assign ev_ac_path.valid = ev_valid[SrcAcPath];
  assign ev_ac_path.evt = ev_evt[SrcAcPath];
  assign ev_ac_path.lost = ev_lost[SrcAcPath];
  assign ev_ready[SrcAcPath] = ev_ac_path.ready;
  assign ev_receiver.valid = ev_valid[SrcReceiver];
  assign ev_receiver.evt = ev_evt[SrcReceiver];
  assign ev_receiver.lost = ev_lost[SrcReceiver];
  assign ev_ready[SrcReceiver] = ev_receiver.ready;

  // Acoustic unit models: status levels, one-cycle strobes and the tap store
  logic ac_rcv_enabled = 1'b0;
  logic ac_ramping = 1'b0;
  logic ac_limiting = 1'b0;
  logic [AfcMics-1:0] ac_adapting = '0;
  logic ac_align_init = 1'b0;
  logic ac_fault_mpo = 1'b0;
  logic ac_fault_overload = 1'b0;
  logic ac_fault_align_ram = 1'b0;
  logic ac_fault_path = 1'b0;
  logic ac_overload = 1'b0;
  logic ac_guard_reset = 1'b0;
  logic signed [AfcTapW-1:0] afc_taps[FitPathWords];
  logic signed [AfcTapW-1:0] afc_tap_q = '0;
  int afc_restarts = 0;

  assign ac_ctrl.rcv_enabled = ac_rcv_enabled;
  assign ac_ctrl.ramping = ac_ramping;
  assign ac_ctrl.limiting = ac_limiting;
  assign ac_ctrl.adapting = ac_adapting;
  assign ac_ctrl.align_init = ac_align_init;
  assign ac_ctrl.fault_mpo = ac_fault_mpo;
  assign ac_ctrl.fault_overload = ac_fault_overload;
  assign ac_ctrl.fault_align_ram = ac_fault_align_ram;
  assign ac_ctrl.fault_path = ac_fault_path;
  assign ac_ctrl.overload = ac_overload;
  assign ac_ctrl.guard_reset = ac_guard_reset;
  assign ac_ctrl.tap_value = afc_tap_q;

  // The canceller may answer the tap index one cycle late
  always @(posedge clk) begin
    afc_tap_q <= afc_taps[ac_ctrl.tap_index];
    if (ac_ctrl.afc_restart) afc_restarts <= afc_restarts + 1;
  end

  // Binaural link model
  bin_state_e bin_state = BinDown;
  bin_role_e bin_far_role = BinLeader;
  logic bin_mismatch = 1'b0;
  logic bin_agc_linked = 1'b0;
  logic signed [BinPhaseErrW-1:0] bin_phase_error = '0;
  logic bin_state_change = 1'b0;
  logic bin_count_valid = 1'b0;
  logic [31:0] bin_offset = '0;
  logic bin_count_jump = 1'b0;
  logic bin_tx_busy = 1'b0;
  logic [3:0] bin_tx_num = '0;
  logic bin_tx_done = 1'b0;
  logic bin_rx_valid = 1'b0;
  logic [31:0] bin_rx_word = '0;
  logic [3:0] bin_rx_num = '0;
  logic bin_rx_new = 1'b0;
  logic [15:0] bin_lost = '0;
  int bin_mail_writes = 0;
  logic [31:0] bin_mail_word = '0;
  int bin_rx_reads = 0;

  assign bin.state = bin_state;
  assign bin.far_role = bin_far_role;
  assign bin.role_mismatch = bin_mismatch;
  assign bin.agc_linked = bin_agc_linked;
  assign bin.phase_error = bin_phase_error;
  assign bin.state_change = bin_state_change;
  assign bin.count_valid = bin_count_valid;
  assign bin.shared_count = slot_count + bin_offset;
  assign bin.count_jump = bin_count_jump;
  assign bin.mail_tx_ready = bin.enable && !bin_tx_busy;
  assign bin.mail_tx_busy = bin_tx_busy;
  assign bin.mail_tx_num = bin_tx_num;
  assign bin.mail_tx_done = bin_tx_done;
  assign bin.mail_rx_valid = bin_rx_valid;
  assign bin.mail_rx_word = bin_rx_word;
  assign bin.mail_rx_num = bin_rx_num;
  assign bin.mail_rx_new = bin_rx_new;
  assign bin.mail_lost = bin_lost;

  always @(posedge clk) begin
    if (bin.mail_tx_valid) begin
      bin_mail_writes <= bin_mail_writes + 1;
      bin_mail_word   <= bin.mail_tx_word;
      if (!bin.mail_tx_ready) begin
        errors++;
        $error("mailbox word offered while the sender cannot take it");
      end
    end
    if (bin.mail_rx_read) bin_rx_reads <= bin_rx_reads + 1;
  end

  // Fault to mute latency, measured from the first cycle a fault event is offered
  longint fault_offered = -1;
  int worst_mute_latency = 0;
  always @(posedge clk) begin
    if (fault_offered >= 0 && mute_out === 1'b1) begin
      if (int'(cycle - fault_offered) > worst_mute_latency) begin
        worst_mute_latency = int'(cycle - fault_offered);
      end
      fault_offered = -1;
    end
  end

  // Maps and their verdicts from the reference checker
  logic [31:0] map_words[NumMaps*MapWords];
  logic [31:0] map_expect[NumMaps*ExpectWords];

  // Bus tasks
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output bit err);
    int waited;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strobe;
    @(negedge clk);
    penable = 1'b1;
    #1;
    waited = 0;
    while (!pready) begin
      @(negedge clk);
      #1;
      waited++;
      if (waited > 1000) $fatal(1, "PREADY never came for 0x%03h", addr);
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data, input bit want_err);
    logic [31:0] unused;
    bit err;
    apb(1'b1, addr, data, 4'hF, unused, err);
    expect_equal($sformatf("PSLVERR of write 0x%03h", addr), err, want_err);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    expect_equal($sformatf("PSLVERR of read 0x%03h", addr), err, 0);
  endtask

  task automatic check_reg(input logic [11:0] addr, input logic [31:0] mask,
                           input logic [31:0] want);
    logic [31:0] data;
    read_reg(addr, data);
    expect_equal($sformatf("register 0x%03h", addr), data & mask, want & mask);
  endtask

  task automatic raise_event(input int src, input event_code_e code, input logic [23:0] arg);
    int waited;
    @(negedge clk);
    ev_valid[src] = 1'b1;
    ev_evt[src]   = '{code: code, arg: arg};
    if (code inside {EvFaultRamDed, EvFaultMapCrc, EvFaultLoudness, EvFaultFramer,
                     EvFaultWatchdog} && fault_offered < 0) begin
      fault_offered = cycle;
    end
    #1;
    waited = 0;
    while (!ev_ready[src]) begin
      @(negedge clk);
      #1;
      waited++;
      if (waited > 1000) $fatal(1, "event source %0d never taken", src);
    end
    @(posedge clk);
    #1;
    ev_valid[src] = 1'b0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_compute_tick();
    int waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > PollLimit) $fatal(1, "no compute tick");
    end while (!tick.compute_tick);
  endtask

  task automatic wait_playout_tick();
    int waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > PollLimit) $fatal(1, "no playout tick");
    end while (!tick.playout_tick);
  endtask

  task automatic drain_log();
    logic [31:0] data;
    for (int i = 0; i < 40; i++) begin
      read_reg(RegEventCount, data);
      if (data[5:0] == 0) return;
      read_reg(RegEventData, data);
    end
  endtask

  task automatic next_event(input string what, input event_code_e code, input logic [23:0] arg,
                            input bit check_arg);
    logic [31:0] data;
    read_reg(RegEventData, data);
    expect_equal({what, " event code"}, data[31:24], code);
    if (check_arg) expect_equal({what, " event arg"}, data[23:0], arg);
  endtask

  // Find a given event in the log, popping everything up to it
  task automatic find_event(input string what, input event_code_e code, output logic [23:0] arg);
    logic [31:0] data;
    for (int i = 0; i < 40; i++) begin
      read_reg(RegEventData, data);
      if (data[31:24] == code) begin
        arg = data[23:0];
        checks++;
        return;
      end
    end
    errors++;
    $error("%s: event 0x%02h not in the log", what, code);
  endtask

  task automatic load_map(input int k);
    for (int i = 0; i < MapWords; i++) begin
      write_reg(RegMapStaging + 12'(4 * i), map_words[k*MapWords+i], 1'b0);
    end
    for (int i = 0; i < MapWords; i += 37) begin
      check_reg(RegMapStaging + 12'(4 * i), '1, map_words[k*MapWords+i]);
    end
  endtask

  task automatic commit_and_wait(input int k, input bit poke_staging = 1'b0);
    logic [31:0] data;
    int waited = 0;
    write_reg(RegMapCommit, CommitKey, 1'b0);
    if (poke_staging) begin
      // The staging bank is refused while the check reads it
      check_reg(RegMapStatus, 32'h1, 32'h1);
      write_reg(RegMapStaging + 12'h20, 32'h0, 1'b1);
      check_reg(RegMapStaging + 12'h20, '1, map_words[k*MapWords+8]);
    end
    do begin
      read_reg(RegMapStatus, data);
      waited++;
      if (waited > 2000) $fatal(1, "map check never finished");
    end while (data[0]);
    expect_equal($sformatf("map %0d accepted", k), data[1], map_expect[k*ExpectWords]);
    expect_equal($sformatf("map %0d reason", k), data[6:2], map_expect[k*ExpectWords+1]);
    expect_equal($sformatf("map %0d index", k), data[15:8], map_expect[k*ExpectWords+2]);
  endtask

  task automatic check_view_is_map(input string what, input int k, input bit playout);
    map_fields_t f;
    map_derived_t d;
    int base;
    base = k * ExpectWords;
    f = playout ? playout_map.fields : compute_map.fields;
    d = playout ? playout_map.derived : compute_map.derived;
    expect_equal({what, " frame_slots"}, f.frame_slots, map_words[k*MapWords+MapWCfg][11:6]);
    expect_equal({what, " phase_width"}, f.phase_width, map_words[k*MapWords+MapWCfg][23:16]);
    expect_equal({what, " chan_count"}, d.chan_count, map_expect[base+3]);
    expect_equal({what, " pulses"}, d.pulses_per_frame, map_expect[base+4]);
    for (int o = 0; o < NumChannels; o++) begin
      expect_equal({what, " order_chan"}, d.order_chan[o], map_expect[base+5+o]);
    end
    for (int e = 0; e < NumElectrodes; e++) begin
      expect_equal({what, " charge_level"}, d.charge_level[e], map_expect[base+5+NumChannels+e]);
    end
  endtask

  task automatic wait_mute_release();
    int waited = 0;
    while (mute_out) begin
      @(posedge clk);
      waited++;
      if (waited > PollLimit) begin
        errors++;
        $error("mute was never released");
        return;
      end
    end
    checks++;
  endtask

  // Tests
  task automatic reset_cycles(input int n);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (n) @(negedge clk);
  endtask

  // Hold the access phase until PREADY, counting the cycles after reset release
  task automatic finish_access(input string what, output logic [31:0] data, output bit err,
                               output int waited);
    waited = 0;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
      waited++;
      if (waited > 1000) $fatal(1, "%s: PREADY never came", what);
    end
    data = prdata;
    err  = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Accesses that meet the block reset complete only after it ends
  task automatic test_access_in_reset();
    logic [31:0] data;
    bit err;
    int waited;
    bit ready_seen;

    // Setup and access phases inside the reset
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = RegId;
    @(negedge clk);
    penable = 1'b1;
    ready_seen = 1'b0;
    for (int i = 0; i < 5; i++) begin
      #1;
      if (pready || pslverr) ready_seen = 1'b1;
      @(negedge clk);
    end
    expect_equal("PREADY during reset", ready_seen, 0);
    rst_n = 1'b1;
    finish_access("read started in reset", data, err, waited);
    expect_equal("read started in reset waits past the release", waited >= 1, 1);
    expect_equal("read started in reset, wait", waited <= 2, 1);
    expect_equal("read started in reset, data", data, BlockId);
    expect_equal("read started in reset, PSLVERR", err, 0);

    // Reset that falls on the access phase of a refused write
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegMapCommit;
    pwdata = 32'h1234_5678;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n = 1'b0;
    ready_seen = 1'b0;
    for (int i = 0; i < 4; i++) begin
      #1;
      if (pready || pslverr) ready_seen = 1'b1;
      @(negedge clk);
    end
    expect_equal("PREADY of a write cut by reset", ready_seen, 0);
    rst_n = 1'b1;
    finish_access("write cut by reset", data, err, waited);
    expect_equal("wrong key after reset, PSLVERR", err, 1);
    expect_equal("wrong key after reset, wait", waited >= 1 && waited <= 2, 1);
    check_reg(RegMapStatus, 32'h3, 32'h0);

    // A good write whose setup phase fell in reset
    reset_cycles(3);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegWdogLoad;
    pwdata = 32'h0000_0777;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    finish_access("write started in reset", data, err, waited);
    expect_equal("write started in reset, PSLVERR", err, 0);
    check_reg(RegWdogLoad, '1, 32'h777);
    reset_cycles(4);
  endtask

  task automatic test_first_access();
    // Setup phase in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = RegId;
    @(negedge clk);
    penable = 1'b1;
    #1;
    expect_equal("PREADY in the first access cycle of a read", pready, 0);
    @(negedge clk);
    #1;
    expect_equal("PREADY in the second access cycle of a read", pready, 1);
    expect_equal("ID in the second access cycle", prdata, BlockId);
    expect_equal("PSLVERR in the second access cycle", pslverr, 0);
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    expect_equal("mute after reset", mute_out, 1);
    expect_equal("dp_rst_no after reset", dp_rst_n, 1);
    expect_equal("no map after reset", compute_map.valid, 0);
  endtask

  task automatic test_registers();
    logic [31:0] data;
    bit err;
    logic [7:0] frame_counts[5] = '{8'd1, 8'd4, 8'hA5, 8'h5A, 8'hFF};
    // Unmapped, unaligned and read-only
    apb(1'b0, 12'h03C, '0, 4'h0, data, err);
    expect_equal("read unmapped 0x03C", err, 1);
    expect_equal("data of a refused read", data, 0);
    apb(1'b0, 12'h078, '0, 4'h0, data, err);
    expect_equal("read unmapped 0x078", err, 1);
    apb(1'b0, 12'h160, '0, 4'h0, data, err);
    expect_equal("read unmapped 0x160", err, 1);
    apb(1'b0, 12'h600, '0, 4'h0, data, err);
    expect_equal("read unmapped 0x600", err, 1);
    apb(1'b0, 12'h006, '0, 4'h0, data, err);
    expect_equal("read unaligned 0x006", err, 1);
    write_reg(12'h094, 32'h1, 1'b1);
    write_reg(RegId, 32'h1, 1'b1);
    write_reg(RegStatus, 32'h1, 1'b1);
    write_reg(RegTimestamp, 32'h1, 1'b1);
    write_reg(RegMapStatus, 32'h1, 1'b1);
    write_reg(RegEventData, 32'h1, 1'b1);
    write_reg(RegImpedance + 12'h8, 32'h1, 1'b1);
    write_reg(RegMapActive + 12'h10, 32'h1, 1'b1);
    write_reg(RegFaultTime, 32'h1, 1'b1);

    // Read-write registers
    write_reg(RegIrqEnable, 32'hFFFF_FFFF, 1'b0);
    check_reg(RegIrqEnable, '1, 32'h1FFF);
    write_reg(RegIrqEnable, 32'h0, 1'b0);
    write_reg(RegElecDisable, 32'hFF12_3456, 1'b0);
    check_reg(RegElecDisable, '1, 32'h0012_3456);
    expect_equal("elec_disable view", compute_map.elec_disable, 24'h12_3456);
    write_reg(RegElecDisable, 32'h0, 1'b0);
    write_reg(RegWdogLoad, 32'hABCD_1234, 1'b0);
    check_reg(RegWdogLoad, '1, 32'h1234);
    write_reg(RegScrubCtrl, 32'h0040_0000, 1'b0);
    check_reg(RegScrubCtrl, '1, 32'h0040_0000);
    write_reg(RegCtrl, 32'hFFFF_FFE2, 1'b0);
    check_reg(RegCtrl, '1, 32'h0000_0002);
    write_reg(RegCtrl, 32'h0, 1'b0);

    // A strobe other than 4'hF changes nothing
    apb(1'b1, RegWdogLoad, 32'h5555, 4'h3, data, err);
    expect_equal("PSLVERR of a partial strobe", err, 1);
    check_reg(RegWdogLoad, '1, 32'h1234);

    // Keys
    write_reg(RegMapCommit, 32'h1234_5678, 1'b1);
    write_reg(RegWdogKick, 32'h0, 1'b1);
    write_reg(RegWdogKick, KickKey, 1'b0);
    check_reg(RegMapStatus, 32'h3, 32'h0);

    // Stream selects
    write_reg(RegStreamSel0, 32'h1111_2222, 1'b0);
    write_reg(RegStreamSel0, 32'hC000_0000, 1'b1);
    write_reg(RegStreamSel0, 32'h0000_0003, 1'b1);
    check_reg(RegStreamSel0, '1, 32'h1111_2222);
    write_reg(RegStreamSel1, 32'hFFFF_A5A5, 1'b0);
    write_reg(RegStreamSel1, 32'h0000_0300, 1'b1);
    check_reg(RegStreamSel1, '1, 32'h0000_A5A5);
    expect_equal("stream_sel_o[0]", stream_sel[0], 2'd2);
    expect_equal("stream_sel_o[15]", stream_sel[15], 2'd0);
    expect_equal("stream_sel_o[23]", stream_sel[23], 2'd2);
    expect_equal("stream_sel_o[16]", stream_sel[16], 2'd1);
    write_reg(RegCtrl, 32'h1, 1'b0);
    write_reg(RegStreamSel0, 32'h0, 1'b1);
    write_reg(RegStreamSel1, 32'h0, 1'b1);
    check_reg(RegStreamSel0, '1, 32'h1111_2222);
    expect_equal("running_o", running, 1);
    write_reg(RegCtrl, 32'h0, 1'b0);
    expect_equal("running_o cleared", running, 0);

    // Commands
    write_reg(RegCmdPush, {4'd0, 4'(CmdRelock), 24'h0}, 1'b1);
    write_reg(RegCmdPush, {4'd0, 4'(CmdNop), 24'h0}, 1'b1);
    for (int op = 4; op < 16; op++) begin
      write_reg(RegCmdPush, {4'd0, 4'(op), 24'h5A5A5A}, 1'b1);
    end
    write_reg(RegCmdPush, {4'hF, 4'(CmdRelock), 24'h0}, 1'b1);
    wait_cycles(2);
    expect_equal("no command from a refused opcode", cmds_taken, 0);
    expect_equal("no cmd_valid from a refused opcode", link.cmd_valid, 0);
    queue_level = 4'd4;
    write_reg(RegCmdPush, {4'd0, 4'(CmdStatusPoll), 24'h0}, 1'b1);
    queue_level = 4'd1;
    write_reg(RegCmdPush, {4'd0, 4'(CmdMeasSetup), 24'hABCDEF}, 1'b0);
    expect_equal("cmd_valid held", link.cmd_valid, 1);
    // A second push while the first is not taken finds the queue full
    write_reg(RegCmdPush, {4'd0, 4'(CmdStatusPoll), 24'h1}, 1'b1);
    @(negedge clk);
    cmd_ready = 1'b1;
    @(negedge clk);
    cmd_ready = 1'b0;
    expect_equal("command taken", cmds_taken, 1);
    expect_equal("command opcode", last_cmd_opcode, CmdMeasSetup);
    expect_equal("command argument", last_cmd_arg, 24'hABCDEF);
    expect_equal("cmd_valid dropped", link.cmd_valid, 0);
    check_reg(RegCmdStatus, 32'hF07, 32'h301);
    write_reg(RegCmdPush, {4'hF, 4'(CmdStatusPoll), 24'h13579B}, 1'b0);
    expect_equal("status poll pushed", link.cmd_valid, 1);
    @(negedge clk);
    cmd_ready = 1'b1;
    @(negedge clk);
    cmd_ready = 1'b0;
    expect_equal("status poll taken", cmds_taken, 2);
    expect_equal("status poll opcode", last_cmd_opcode, CmdStatusPoll);
    expect_equal("status poll argument", last_cmd_arg, 24'h13579B);

    // Command completion and link state changes interrupt. CMD_DONE follows the end
    // pulse, also when the next command ends with the same status and number.
    check_reg(RegIrqStatus, 32'h30, 32'h00);
    @(negedge clk);
    cmd_done = 1'b1;
    end_command();
    check_reg(RegIrqStatus, 32'h10, 32'h10);
    check_reg(RegCmdStatus, 32'h70, 32'h20);
    write_reg(RegIrqStatus, 32'h10, 1'b0);
    check_reg(RegIrqStatus, 32'h10, 32'h00);
    end_command();
    check_reg(RegIrqStatus, 32'h10, 32'h10);
    write_reg(RegIrqStatus, 32'h10, 1'b0);
    @(negedge clk);
    cmd_done = 1'b0;
    cmd_failed = 1'b1;
    cmd_seq = 4'd4;
    end_command();
    check_reg(RegIrqStatus, 32'h10, 32'h10);
    check_reg(RegCmdStatus, 32'hF70, 32'h440);
    write_reg(RegIrqStatus, 32'h10, 1'b0);
    end_command();
    check_reg(RegIrqStatus, 32'h10, 32'h10);
    write_reg(RegIrqStatus, 32'h10, 1'b0);
    // A status change without the pulse is no command end
    @(negedge clk);
    cmd_failed = 1'b0;
    cmd_seq = 4'd3;
    wait_cycles(2);
    check_reg(RegIrqStatus, 32'h10, 32'h00);
    @(negedge clk);
    link_state = 2'd1;
    @(negedge clk);
    link_state = 2'd2;
    check_reg(RegIrqStatus, 32'h30, 32'h20);
    write_reg(RegIrqStatus, 32'h20, 1'b0);
    check_reg(RegIrqStatus, 32'h30, 32'h00);
    check_reg(RegLinkStatus, 32'hFF, 32'h32);

    // Valid back frames in a row
    foreach (frame_counts[i]) begin
      @(negedge clk);
      valid_frames = frame_counts[i];
      check_reg(RegLinkStatus, '1, {16'd0, frame_counts[i], 8'h32});
    end
    @(negedge clk);
    valid_frames = 8'd0;
    check_reg(RegId, '1, BlockId);
  endtask

  task automatic test_coefficients();
    logic [31:0] data;
    bit err;
    int low_cycles;
    write_reg(RegCoefAddr, 32'h8000_0010, 1'b0);
    write_reg(RegCoefData, 32'h1111_AAAA, 1'b0);
    write_reg(RegCoefData, 32'h2222_BBBB, 1'b0);
    write_reg(RegCoefData, 32'h3333_CCCC, 1'b0);
    check_reg(RegCoefAddr, '1, 32'h8000_0013);
    expect_equal("coefficient 16", coef_model[16], 32'h1111_AAAA);
    expect_equal("coefficient 18", coef_model[18], 32'h3333_CCCC);
    write_reg(RegCoefAddr, 32'h0000_0011, 1'b0);
    check_reg(RegCoefData, '1, 32'h2222_BBBB);
    check_reg(RegCoefData, '1, 32'h2222_BBBB);
    write_reg(RegCoefAddr, 32'(CoefWordsAll), 1'b0);
    write_reg(RegCoefData, 32'h0, 1'b1);
    write_reg(RegCoefAddr, 32'hFFF, 1'b0);
    write_reg(RegCoefData, 32'h0, 1'b1);
    write_reg(RegCoefAddr, 32'h11, 1'b0);

    // Refused while running and while the RAMs initialize
    write_reg(RegCtrl, 32'h1, 1'b0);
    write_reg(RegCoefData, 32'h0, 1'b1);
    apb(1'b0, RegCoefData, '0, 4'h0, data, err);
    expect_equal("COEF_DATA read while running", err, 1);
    expect_equal("COEF_DATA data while running", data, 0);
    write_reg(RegCtrl, 32'h0, 1'b0);
    fb_init_busy = 1'b1;
    write_reg(RegCoefData, 32'h0, 1'b1);
    check_reg(RegStatus, 32'h10, 32'h10);
    fb_init_busy = 1'b0;
    expect_equal("refused writes changed nothing", coef_model[17], 32'h2222_BBBB);

    // Soft datapath reset: 16 cycles, refused accesses, then an access at once
    write_reg(RegCtrl, 32'h4, 1'b0);
    check_reg(RegCtrl, 32'h4, 32'h4);
    write_reg(RegCoefData, 32'h0, 1'b1);
    write_reg(RegCmdPush, {4'd0, 4'(CmdStatusPoll), 24'h0}, 1'b1);
    expect_equal("no command pushed during the soft reset", link.cmd_valid, 0);
    low_cycles = 0;
    while (!dp_rst_n) begin
      @(negedge clk);
      low_cycles++;
      if (low_cycles > 100) break;
    end
    // The reset was already low for the cycles of the two accesses above
    check_reg(RegCtrl, 32'h4, 32'h0);
  endtask

  task automatic test_soft_reset_timing();
    int low = 0;
    logic [31:0] data;
    bit err;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegCtrl;
    pwdata = 32'h4;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    while (!dp_rst_n) begin
      low++;
      @(negedge clk);
      if (low > 100) break;
    end
    expect_equal("soft reset length", low, 16);
    // A coefficient access in the first cycle after the soft reset
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = RegCoefData;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
    end
    data = prdata;
    err  = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    expect_equal("coefficient read after soft reset", err, 0);
    expect_equal("coefficient data after soft reset", data, 32'h2222_BBBB);
  endtask

  // The supervisor's pulse for a command that has ended
  task automatic end_command();
    @(negedge clk);
    cmd_end = 1'b1;
    @(negedge clk);
    cmd_end = 1'b0;
  endtask

  // One impedance report, valid for one cycle
  task automatic send_report(input logic [ElecW-1:0] elec, input logic [9:0] value,
                             input logic compliance);
    @(negedge clk);
    report_valid = 1'b1;
    report_electrode = elec;
    report_impedance = value;
    report_compliance = compliance;
    @(negedge clk);
    report_valid = 1'b0;
  endtask

  // A write to ELEC_AUTO_DISABLE whose access cycle meets an impedance report
  task automatic clear_auto_meeting_report(input logic [31:0] mask, input logic [ElecW-1:0] elec,
                                           input logic [9:0] value);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegElecAutoDisable;
    pwdata = mask;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    report_valid = 1'b1;
    report_electrode = elec;
    report_impedance = value;
    report_compliance = 1'b1;
    #1;
    expect_equal("clear completes in the report cycle", pready && !pslverr, 1);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    report_valid = 1'b0;
  endtask

  // Supervisor model locked again, link-loss fault and interrupts cleared
  task automatic relock_link();
    @(negedge clk);
    link_locked = 1'b1;
    link_state  = 2'd2;
    wait_cycles(2);
    write_reg(RegFaultClear, 32'h20, 1'b0);
    write_reg(RegIrqStatus, 32'h7E, 1'b0);
  endtask

  // A soft reset takes a locked link to lost, and control logs the loss because the
  // supervisor raises nothing in reset. A lost link logs nothing.
  task automatic test_soft_reset_link_loss();
    logic [31:0] data;
    drain_log();
    write_reg(RegIrqStatus, 32'h7E, 1'b0);
    follow_reset = 1'b1;
    for (int round = 0; round < 2; round++) begin
      write_reg(RegCtrl, 32'h4, 1'b0);
      while (!dp_rst_n) @(negedge clk);
      wait_cycles(4);
      check_reg(RegFaultStatus, 32'h20, 32'h20);
      read_reg(RegEventCount, data);
      if (round == 0) begin
        expect_equal("log entries after a soft reset of a locked link", data[5:0], 1);
        next_event("soft reset of a locked link", EvLinkLost, 24'h0, 1'b1);
        check_reg(RegIrqStatus, 32'h22, 32'h22);
      end else begin
        expect_equal("log entries after a soft reset of a lost link", data[5:0], 0);
      end
    end
    follow_reset = 1'b0;
    relock_link();
    drain_log();
  endtask

  // The supervisor model ends the lock next to a soft reset's access cycle. A drop made
  // before the reset carries the model's own LinkLost record, one that the reset makes
  // carries none, and either way the log holds one LinkLost and drops nothing.
  task automatic lock_end_at_soft_reset(input string what, input int drop_cycle);
    logic [31:0] data;
    logic [15:0] dropped;
    int records;
    int waited;
    drain_log();
    read_reg(RegEventCount, data);
    dropped = data[31:16];
    @(negedge clk);
    link_locked  = 1'b1;
    link_state   = 2'd2;
    follow_reset = 1'b1;

    // Drop cycle counted from the access cycle, the first reset cycle being 1. A drop in
    // the first reset cycle or later is the reset's, which the model follows alone.
    fork
      write_reg(RegCtrl, 32'h4, 1'b0);
      if (drop_cycle < 1) begin
        repeat (drop_cycle + 3) @(negedge clk);
        link_locked = 1'b0;
        link_state = 2'd0;
        ev_valid[SrcSupervisor] = 1'b1;
        ev_evt[SrcSupervisor] = '{code: EvLinkLost, arg: 24'h0};
        #1;
        waited = 0;
        while (!ev_ready[SrcSupervisor]) begin
          @(negedge clk);
          #1;
          if (++waited > 1000) $fatal(1, "%s: supervisor LinkLost never taken", what);
        end
        @(posedge clk);
        #1;
        ev_valid[SrcSupervisor] = 1'b0;
      end
    join

    waited = 0;
    while (dp_rst_n) begin
      @(negedge clk);
      if (++waited > 100) $fatal(1, "%s: soft reset never started", what);
    end
    while (!dp_rst_n) @(negedge clk);
    follow_reset = 1'b0;
    wait_cycles(4);

    records = 0;
    read_reg(RegEventCount, data);
    expect_equal({what, ", DROPPED"}, data[31:16], dropped);
    for (int i = 0; i < 40 && data[5:0] != 0; i++) begin
      read_reg(RegEventData, data);
      if (data[31:24] == EvLinkLost) records++;
      read_reg(RegEventCount, data);
    end
    expect_equal({what, ", LinkLost records"}, records, 1);

    relock_link();
  endtask

  task automatic test_lock_end_at_soft_reset();
    lock_end_at_soft_reset("lock ended in the setup cycle", -1);
    lock_end_at_soft_reset("lock ended in the access cycle", 0);
    lock_end_at_soft_reset("lock ended by the soft reset", 1);
    drain_log();
  endtask

  // A read that waits for its grant is dropped when the RAM clearing or the datapath reset
  // takes the responder, and the same word is read once the responder is back
  task automatic scrub_wait_read(output ram_id_e ram, output logic [CoefAddrW-1:0] addr);
    scrub_stall = 1'b1;
    @(negedge clk);
    while (!scrub_mem.req) @(negedge clk);
    ram  = scrub_mem.ram;
    addr = scrub_mem.addr;
  endtask

  task automatic scrub_read_again(input string what, input ram_id_e ram,
                                  input logic [CoefAddrW-1:0] addr);
    scrub_stall = 1'b0;
    @(posedge clk iff (scrub_mem.req && scrub_gnt));
    expect_equal({what, ": RAM read after the abort"}, scrub_mem.ram, ram);
    expect_equal({what, ": word read after the abort"}, scrub_mem.addr, addr);
  endtask

  task automatic test_scrub_abort();
    ram_id_e ram;
    logic [CoefAddrW-1:0] addr;
    logic [31:0] ctrl;
    int low;
    drain_log();
    write_reg(RegIrqStatus, 32'h7E, 1'b0);
    write_reg(RegScrubCtrl, 32'h0000_0001, 1'b0);
    wait_cycles(500);

    // RAM clearing
    scrub_wait_read(ram, addr);
    fb_init_busy = 1'b1;
    repeat (3) begin
      @(negedge clk);
      expect_equal("scrub request during the RAM clearing", scrub_mem.req, 0);
    end
    fb_init_busy = 1'b0;
    scrub_read_again("RAM clearing", ram, addr);

    // Soft reset, with the supervisor model following it
    follow_reset = 1'b1;
    read_reg(RegCtrl, ctrl);
    scrub_wait_read(ram, addr);
    write_reg(RegCtrl, ctrl | 32'h4, 1'b0);
    @(negedge clk);
    while (dp_rst_n) @(negedge clk);
    // The request falls one cycle into the reset
    @(negedge clk);
    low = 0;
    while (!dp_rst_n) begin
      expect_equal("scrub request during the soft reset", scrub_mem.req, 0);
      low++;
      @(negedge clk);
    end
    expect_equal("soft reset seen by the scrub port", low > 0, 1);
    scrub_read_again("soft reset", ram, addr);
    write_reg(RegScrubCtrl, 32'h0, 1'b0);

    follow_reset = 1'b0;
    relock_link();
    drain_log();
  endtask

  task automatic test_maps();
    logic [31:0] data;
    logic first_bank;
    logic [23:0] arg;
    // First map in the no-map state switches both sides on one compute tick
    drain_log();
    load_map(0);
    commit_and_wait(0);
    check_reg(RegStatus, 32'h3, 32'h2);
    write_reg(RegMapStaging, 32'h0, 1'b1);
    first_bank = !compute_map.bank;
    wait_compute_tick();
    expect_equal("compute view before the switch", compute_map.valid, 0);
    @(negedge clk);
    expect_equal("compute view after the tick", compute_map.valid, 1);
    expect_equal("playout view after the tick", playout_map.valid, 1);
    expect_equal("compute bank", compute_map.bank, first_bank);
    expect_equal("playout bank", playout_map.bank, first_bank);
    check_view_is_map("first map compute", 0, 1'b0);
    check_view_is_map("first map playout", 0, 1'b1);
    check_reg(RegStatus, 32'h183, {23'd0, first_bank, first_bank, 7'd1});
    check_reg(RegMapActive + 12'(4 * 40), '1, map_words[40]);
    find_event("first accept", EvMapAccepted, arg);
    find_event("first swap", EvSwapCompute, arg);
    find_event("first swap", EvSwapPlayout, arg);

    // Rejected maps leave the views alone
    load_map(2);
    commit_and_wait(2, 1'b1);
    load_map(3);
    commit_and_wait(3);
    find_event("reject", EvMapRejected, arg);
    expect_equal("reject arg", arg, {11'd0, 5'(map_expect[2*ExpectWords+1]), 8'd0});
    expect_equal("bank kept", compute_map.bank, first_bank);

    // Command timeout and charge floor reasons, which need all five reason bits
    drain_log();
    for (int k = 4; k < 6; k++) begin
      load_map(k);
      commit_and_wait(k);
      find_event("new rule", EvMapRejected, arg);
      expect_equal("new rule reject arg", arg, {
                   11'd0, 5'(map_expect[k*ExpectWords+1]), 8'(map_expect[k*ExpectWords+2])});
    end
    expect_equal("bank kept after the new rules", compute_map.bank, first_bank);

    // Second map: compute side on the tick, playout side on the next slot tick
    load_map(1);
    commit_and_wait(1);
    check_reg(RegStatus, 32'h2, 32'h2);
    write_reg(RegMapStaging + 12'h10, 32'h0, 1'b1);
    write_reg(RegMapCommit, CommitKey, 1'b0);
    check_reg(RegMapStatus, 32'h7E, {25'd0, 5'(RejBusy), 2'b00});
    wait_compute_tick();
    expect_equal("compute bank at the tick", compute_map.bank, first_bank);
    @(negedge clk);
    expect_equal("compute bank after the tick", compute_map.bank, !first_bank);
    expect_equal("playout bank after the tick", playout_map.bank, first_bank);
    check_view_is_map("second map compute", 1, 1'b0);
    check_view_is_map("first map still playing", 0, 1'b1);
    write_reg(RegMapStaging + 12'h10, 32'h0, 1'b1);
    check_reg(RegMapActive + 12'(4 * 40), '1, map_words[MapWords+40]);
    wait_playout_tick();
    expect_equal("playout bank at the boundary", playout_map.bank, first_bank);
    @(negedge clk);
    expect_equal("playout bank after the boundary", playout_map.bank, !first_bank);
    check_view_is_map("second map playing", 1, 1'b1);
    check_reg(RegStatus, 32'h2, 32'h0);
    // The old bank is the staging bank again
    write_reg(RegMapStaging + 12'h10, 32'h1234_5678, 1'b0);
    check_reg(RegMapStaging + 12'h10, '1, 32'h1234_5678);
    check_reg(RegMapActive + 12'h10, '1, map_words[MapWords+4]);
    drain_log();
  endtask

  task automatic run_and_release();
    write_reg(RegCtrl, 32'h1, 1'b0);
    wait_mute_release();
    expect_equal("release at a playout boundary", release_cycle >= 0, 1);
  endtask

  task automatic test_faults();
    logic [31:0] data;
    logic [31:0] stamp;
    logic [23:0] arg;
    // A fault event mutes at once and is logged
    write_reg(RegIrqEnable, 32'h2, 1'b0);
    expect_equal("unmuted before the fault", mute_out, 0);
    stamp = slot_count;
    raise_event(3, EvFaultLoudness, 24'h000042);
    wait_cycles(3);
    expect_equal("muted after the fault", mute_out, 1);
    expect_equal("mute interface", mute.mute, 1);
    expect_equal("fault interrupt", irq, 1);
    check_reg(RegFaultStatus, '1, 32'h4);
    check_reg(RegFaultTime + 12'h8, '1, stamp);
    check_reg(RegStatus, 32'h44, 32'h04);
    // A second occurrence keeps the first timestamp
    wait_cycles(SlotCycles + 10);
    raise_event(3, EvFaultLoudness, 24'h000043);
    check_reg(RegFaultTime + 12'h8, '1, stamp);
    next_event("loudness fault", EvFaultLoudness, 24'h000042, 1'b1);
    next_event("loudness fault again", EvFaultLoudness, 24'h000043, 1'b1);
    write_reg(RegIrqStatus, 32'h2, 1'b0);
    wait_cycles(2);
    expect_equal("fault interrupt cleared", irq, 0);
    // Clear, then release at a playout boundary after a clean sweep
    write_reg(RegFaultClear, 32'h4, 1'b0);
    check_reg(RegFaultStatus, '1, 32'h0);
    wait_mute_release();
    read_reg(RegMapStatus, data);
    expect_equal("one bank in use", data[16], data[17]);
    expect_equal("FAULT_CLEAR to RELEASE_ARMED", clear_to_armed, SweepOneBankCycles);
    // Host mute
    write_reg(RegCtrl, 32'h3, 1'b0);
    wait_cycles(2);
    expect_equal("host mute", mute_out, 1);
    write_reg(RegCtrl, 32'h1, 1'b0);
    wait_mute_release();
    // Link loss is not sticky
    stamp = slot_count;
    @(negedge clk);
    link_locked = 1'b0;
    link_state  = 2'd0;
    wait_cycles(2);
    expect_equal("muted on link loss", mute_out, 1);
    check_reg(RegFaultStatus, '1, 32'h20);
    check_reg(RegFaultTime + 12'h14, '1, stamp);
    wait_cycles(3 * SlotCycles);
    expect_equal("still muted while the link is lost", mute_out, 1);
    @(negedge clk);
    link_locked = 1'b1;
    link_state  = 2'd2;
    wait_cycles(2);
    check_reg(RegFaultStatus, '1, 32'h0);
    wait_mute_release();
    drain_log();
  endtask

  // A clear while the two sides use different banks waits for the sweep of both
  task automatic test_sweep_two_banks();
    logic [31:0] data;
    int ticks;
    expect_equal("unmuted before the swap", mute_out, 0);
    load_map(0);
    commit_and_wait(0);
    ticks = 0;
    do begin
      wait_compute_tick();
      wait_cycles(2);
      read_reg(RegMapStatus, data);
      ticks++;
    end while (data[16] == data[17] && ticks < 4);
    expect_equal("banks differ after the compute switch", data[16] != data[17], 1);
    write_reg(RegFaultClear, 32'h20, 1'b0);
    wait_cycles(400);
    read_reg(RegMapStatus, data);
    expect_equal("banks still differ", data[16] != data[17], 1);
    expect_equal("FAULT_CLEAR to RELEASE_ARMED, two banks", clear_to_armed, SweepTwoBankCycles);
    wait_playout_tick();
    wait_cycles(400);
    expect_equal("unmuted after the swap", mute_out, 0);
    drain_log();
  endtask

  // Upset one flop of a bank in use, as a particle would
  task automatic flip_bank_bit(input logic bank);
    @(negedge clk);
    if (bank) dut.u_banks.bank1_q[50][7] = !dut.u_banks.bank1_q[50][7];
    else dut.u_banks.bank0_q[50][7] = !dut.u_banks.bank0_q[50][7];
  endtask

  task automatic test_crc_sweep();
    logic [23:0] arg;
    logic bank;
    bank = compute_map.bank;
    expect_equal("unmuted before the flip", mute_out, 0);
    flip_bank_bit(bank);
    wait_cycles(600);
    expect_equal("muted by the sweep", mute_out, 1);
    check_reg(RegFaultStatus, '1, 32'h2);
    find_event("sweep", EvFaultMapCrc, arg);
    expect_equal("sweep fault bank", arg, 24'(bank));
    flip_bank_bit(bank);
    write_reg(RegFaultClear, 32'h2, 1'b0);
    wait_mute_release();
    drain_log();
  endtask

  task automatic test_watchdog();
    logic [31:0] data;
    logic [23:0] arg;
    write_reg(RegWdogLoad, 32'd3, 1'b0);
    @(negedge clk);
    while (!tick.slot_tick) @(negedge clk);
    write_reg(RegCtrl, 32'h11, 1'b0);
    wait_cycles(2 * SlotCycles + 100);
    check_reg(RegIrqStatus, 32'h8, 32'h0);
    wait_cycles(SlotCycles);
    check_reg(RegIrqStatus, 32'h8, 32'h8);
    expect_equal("no fault after the first expiry", mute_out, 0);
    // A kick restarts the count
    write_reg(RegWdogKick, KickKey, 1'b0);
    write_reg(RegIrqStatus, 32'h8, 1'b0);
    wait_cycles(2 * SlotCycles);
    check_reg(RegFaultStatus, '1, 32'h0);
    wait_cycles(5 * SlotCycles);
    expect_equal("muted by the second expiry", mute_out, 1);
    check_reg(RegFaultStatus, '1, 32'h10);
    find_event("watchdog", EvWatchdogFirst, arg);
    find_event("watchdog", EvWatchdogFirst, arg);
    find_event("watchdog", EvFaultWatchdog, arg);
    write_reg(RegCtrl, 32'h1, 1'b0);
    write_reg(RegFaultClear, 32'h10, 1'b0);
    wait_mute_release();
    drain_log();
  endtask

  task automatic test_event_log();
    logic [31:0] data;
    logic [31:0] first_time;
    drain_log();
    check_reg(RegEventData, '1, 32'h0);
    check_reg(RegEventCount, '1, 32'h0);
    first_time = slot_count;
    for (int i = 0; i < 40; i++) raise_event(6, EvBtCrcError, 24'(i));
    check_reg(RegEventCount, '1, {16'd12, 16'd28});
    for (int i = 0; i < 5; i++) raise_event(5, EvFaultFramer, 24'(i));
    check_reg(RegEventCount, '1, {16'd13, 16'd32});
    check_reg(RegFaultStatus, '1, 32'h8);
    check_reg(RegEventTime, '1, first_time);
    for (int i = 0; i < 28; i++) next_event("filler", EvBtCrcError, 24'(i), 1'b1);
    for (int i = 0; i < 4; i++) next_event("reserved", EvFaultFramer, 24'(i), 1'b1);
    check_reg(RegEventCount, 32'h3F, 32'h0);
    check_reg(RegEventData, '1, 32'h0);

    // Fault events go first
    @(negedge clk);
    ev_valid[0] = 1'b1;
    ev_evt[0]   = '{code: EvMicFlags, arg: 24'h11};
    ev_valid[4] = 1'b1;
    ev_evt[4]   = '{code: EvFaultRamDed, arg: 24'h22};
    @(negedge clk);
    ev_valid[4] = 1'b0;
    @(negedge clk);
    ev_valid[0] = 1'b0;
    next_event("fault first", EvFaultRamDed, 24'h22, 1'b1);
    next_event("then the event", EvMicFlags, 24'h11, 1'b1);
    write_reg(RegFaultClear, 32'h3F, 1'b0);
    wait_mute_release();
    drain_log();

    // Events that sources drop count in DROPPED, several in one cycle too
    read_reg(RegEventCount, data);
    @(negedge clk);
    ev_lost[2] = 3'd3;
    ev_lost[6] = 3'd1;
    ev_lost[0] = 3'd7;
    @(negedge clk);
    ev_lost[2] = 3'd0;
    ev_lost[6] = 3'd0;
    @(negedge clk);
    ev_lost[0] = 3'd0;
    check_reg(RegEventCount, '1, {data[31:16] + 16'd18, 16'd0});
  endtask

  // The supervisor, binaural link and acoustic path offer their lowest pending place, so
  // a lower event that arrives while a higher one waits replaces it on the port. Each of
  // these sources is modelled with two places here, and a canceller fault holds them off
  // for the first cycle, since faults go first.
  task automatic test_event_switch();
    localparam int Switching = 3;
    int source[Switching];
    event_t low[Switching];
    event_t high[Switching];
    bit low_held[Switching];
    bit high_held[Switching];
    bit taken[Switching];
    bit fault_taken;
    int switched;
    int seen_low[Switching];
    int seen_high[Switching];
    int steps;
    logic [31:0] data;
    logic [31:0] count_before;
    event_t record;
    bit known;

    source = '{SrcSupervisor, SrcBinaural, SrcAcPath};
    high = '{
        '{code: EvCmdDone, arg: 24'h53},
        '{code: EvBinMailLost, arg: 24'h2},
        '{code: EvRamCorrected, arg: {2'(RamAlign), 14'd0, 8'h5A}}
    };
    low = '{
        '{code: EvLinkLost, arg: 24'h0},
        '{code: EvBinState, arg: 24'h6},
        '{code: EvFaultAcRam, arg: 24'h5B}
    };
    drain_log();
    read_reg(RegEventCount, count_before);

    // Every higher place first, the canceller fault with them
    @(negedge clk);
    ev_valid[SrcAfc] = 1'b1;
    ev_evt[SrcAfc]   = '{code: EvFaultAcPath, arg: 24'h1};
    for (int s = 0; s < Switching; s++) begin
      high_held[s] = 1'b1;
      low_held[s]  = 1'b0;
    end
    switched = 0;
    steps = 0;
    while ((ev_valid[SrcAfc] || high_held.or() || low_held.or()) && steps < 100) begin
      for (int s = 0; s < Switching; s++) begin
        ev_valid[source[s]] = low_held[s] || high_held[s];
        ev_evt[source[s]]   = low_held[s] ? low[s] : high[s];
      end
      #1;
      fault_taken = ev_valid[SrcAfc] && ev_ready[SrcAfc];
      for (int s = 0; s < Switching; s++) taken[s] = ev_valid[source[s]] && ev_ready[source[s]];
      @(negedge clk);
      if (fault_taken) ev_valid[SrcAfc] = 1'b0;
      for (int s = 0; s < Switching; s++) begin
        if (taken[s] && low_held[s]) low_held[s] = 1'b0;
        else if (taken[s]) high_held[s] = 1'b0;
      end

      // The lower events arrive while the higher ones wait
      if (steps == 0) begin
        for (int s = 0; s < Switching; s++) begin
          if (high_held[s]) begin
            low_held[s] = 1'b1;
            switched++;
          end
        end
      end
      steps++;
    end
    for (int s = 0; s < Switching; s++) ev_valid[source[s]] = 1'b0;
    expect_equal("ports that switched while waiting", switched, Switching);
    expect_equal("switching sources served", steps < 100, 1);

    // The fault first, then each source's lower place before its higher one
    next_event("fault ahead of the switching ports", EvFaultAcPath, 24'h1, 1'b1);
    for (int s = 0; s < Switching; s++) begin
      seen_low[s]  = 0;
      seen_high[s] = 0;
    end
    for (int r = 0; r < 2 * Switching; r++) begin
      read_reg(RegEventData, data);
      record = '{code: event_code_e'(data[31:24]), arg: data[23:0]};
      known  = 1'b0;
      for (int s = 0; s < Switching; s++) begin
        if (record == low[s]) begin
          seen_low[s]++;
          known = 1'b1;
          expect_equal($sformatf("source %0d lower place before its higher one", source[s]),
                       seen_high[s], 0);
        end else if (record == high[s]) begin
          seen_high[s]++;
          known = 1'b1;
        end
      end
      expect_equal($sformatf("record 0x%08h from a switching port", data), known, 1);
    end
    for (int s = 0; s < Switching; s++) begin
      expect_equal($sformatf("source %0d lower place logged", source[s]), seen_low[s], 1);
      expect_equal($sformatf("source %0d higher place logged", source[s]), seen_high[s], 1);
    end
    check_reg(RegEventCount, '1, {count_before[31:16], 16'd0});
  endtask

  task automatic test_impedance();
    logic [15:0] low;
    logic [15:0] high;
    logic [ 9:0] bad_value;
    logic [23:0] arg;
    low  = compute_map.fields.imp_low;
    high = compute_map.fields.imp_high;
    send_report(5'd5, 10'd300, 1'b1);
    check_reg(RegImpedance + 12'h14, '1, {20'd0, 1'b1, 1'b1, 10'd300});
    check_reg(RegIrqStatus, 32'h40, 32'h40);
    // A report for an electrode of 24 or more is ignored, the interrupt included
    write_reg(RegIrqStatus, 32'h40, 1'b0);
    send_report(5'd27, 10'd300, 1'b1);
    wait_cycles(2);
    check_reg(RegIrqStatus, 32'h40, 32'h00);
    check_reg(RegImpedance + 12'h14, '1, {20'd0, 1'b1, 1'b1, 10'd300});
    if (low > 0) bad_value = 10'd0;
    else bad_value = 10'd1023;
    expect_equal("impedance bounds leave room", (low > 0) || (high < 1023), 1);
    write_reg(RegCtrl, 32'h9, 1'b0);
    send_report(5'd9, bad_value, 1'b0);
    check_reg(RegElecAutoDisable, '1, 32'h200);
    expect_equal("auto disable in the view", compute_map.elec_disable, 24'h200);
    find_event("impedance", EvImpDisable, arg);
    expect_equal("impedance event electrode", arg, 24'd9);
    write_reg(RegElecAutoDisable, 32'h200, 1'b0);
    check_reg(RegElecAutoDisable, '1, 32'h0);
    // A report that does not set the bit (auto disable off) loses against a clear in
    // the same cycle, and one that sets it wins
    send_report(5'd9, bad_value, 1'b0);
    check_reg(RegElecAutoDisable, '1, 32'h200);
    write_reg(RegCtrl, 32'h1, 1'b0);
    clear_auto_meeting_report(32'h200, 5'd9, bad_value);
    check_reg(RegElecAutoDisable, '1, 32'h0);
    check_reg(RegImpedance + 12'h24, '1, {20'd0, 1'b1, 1'b1, bad_value});
    expect_equal("cleared electrode enabled again", compute_map.elec_disable, 24'h0);
    write_reg(RegCtrl, 32'h9, 1'b0);
    send_report(5'd9, bad_value, 1'b1);
    check_reg(RegElecAutoDisable, '1, 32'h200);
    clear_auto_meeting_report(32'h200, 5'd9, bad_value);
    check_reg(RegElecAutoDisable, '1, 32'h200);
    write_reg(RegElecAutoDisable, 32'h200, 1'b0);
    check_reg(RegElecAutoDisable, '1, 32'h0);
    write_reg(RegCtrl, 32'h1, 1'b0);
    drain_log();
  endtask

  // The supervisor leaves the block reset lost, which must raise no fault interrupt
  // The lost link after the block reset is no new fault, and a clear while it stays lost
  // stamps nothing. Every later drop of the lock is stamped, a soft reset's included.
  task automatic test_reset_link_lost();
    logic [31:0] stamp;
    int waited;
    link_locked = 1'b0;
    link_state  = 2'd0;
    reset_cycles(16);
    rst_n = 1'b1;
    wait_cycles(64);
    check_reg(RegFaultStatus, 32'h20, 32'h20);
    check_reg(RegIrqStatus, 32'h2, 32'h0);

    // Clear while lost
    wait_cycles(2 * SlotCycles);
    write_reg(RegFaultClear, 32'h20, 1'b0);
    wait_cycles(SlotCycles);
    expect_equal("slots counted while lost", slot_count >= 3, 1);
    check_reg(RegFaultStatus, 32'h20, 32'h20);
    check_reg(RegFaultTime + 12'h14, '1, 32'h0);
    check_reg(RegIrqStatus, 32'h2, 32'h0);

    // Lock, then lose it
    @(negedge clk);
    link_locked = 1'b1;
    link_state  = 2'd2;
    repeat (4) @(negedge clk);
    stamp = slot_count;
    link_locked = 1'b0;
    link_state = 2'd0;
    wait_cycles(4);
    check_reg(RegIrqStatus, 32'h2, 32'h2);
    check_reg(RegFaultTime + 12'h14, '1, stamp);

    // A clear while lost keeps the time
    write_reg(RegFaultClear, 32'h20, 1'b0);
    write_reg(RegIrqStatus, 32'h2, 1'b0);
    wait_cycles(SlotCycles);
    check_reg(RegFaultTime + 12'h14, '1, stamp);
    check_reg(RegIrqStatus, 32'h2, 32'h0);

    // Soft reset of a locked link, well inside one slot
    @(negedge clk);
    link_locked = 1'b1;
    link_state  = 2'd2;
    do @(negedge clk); while (phase != 100);
    stamp = slot_count;
    follow_reset = 1'b1;
    write_reg(RegCtrl, 32'h4, 1'b0);
    waited = 0;
    while (dp_rst_n) begin
      @(negedge clk);
      if (++waited > 100) $fatal(1, "soft reset never started");
    end
    while (!dp_rst_n) @(negedge clk);
    follow_reset = 1'b0;
    expect_equal("soft reset within the slot", slot_count, stamp);
    check_reg(RegFaultStatus, 32'h20, 32'h20);
    check_reg(RegIrqStatus, 32'h2, 32'h2);
    check_reg(RegFaultTime + 12'h14, '1, stamp);
  endtask

  task automatic test_scrubber();
    logic [31:0] data;
    logic [23:0] arg;
    int waited = 0;
    write_reg(RegScrubCtrl, 32'h0001_0001, 1'b0);
    do begin
      wait_cycles(2000);
      read_reg(RegScrubStatus, data);
      waited++;
    end while (data[31:16] == 0 && waited < 100);
    expect_equal("one scrub sweep", data[31:16], 1);
    expect_equal("corrected words", data[15:0], 1);
    // The filterbank writes a corrected word back itself, so the scrubber only reads
    expect_equal("scrub write requests", scrub_writebacks, 0);
    write_reg(RegScrubCtrl, 32'h0, 1'b0);
    expect_equal("words read in one sweep", scrub_reads >= CoefWordsAll + HistDepth, 1);
    expect_equal("last coefficient word scrubbed", scrub_coef_last, CoefWordsAll - 1);
    check_reg(RegFaultStatus, '1, 32'h1);
    find_event("scrub", EvScrubCorrected, arg);
    expect_equal("corrected location", arg, {2'(RamCoef), 10'd0, CorrectedAddr});
    find_event("scrub", EvFaultRamDed, arg);
    expect_equal("double-error location", arg, {2'(RamHist), 10'd0, DoubleAddr});
    write_reg(RegFaultClear, 32'h1, 1'b0);
    wait_mute_release();
  endtask

  // Host port timing

  // One transfer, back to back with the one before, with the access cycles it waited
  task automatic apb_timed(input bit write, input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe, output logic [31:0] rdata, output bit err,
                           output int waited);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strobe;
    @(negedge clk);
    penable = 1'b1;
    finish_access($sformatf("access to 0x%03h", addr), rdata, err, waited);
  endtask

  // Register model: the bits a write keeps, and the value after the block reset
  typedef struct {
    logic [11:0] addr;
    logic [31:0] keep;
  } port_reg_t;

  port_reg_t port_regs[12] = '{
      '{RegCtrl, 32'h0000_001B},
      '{RegIrqEnable, 32'h0000_1FFF},
      '{RegBinCommitSlot, 32'hFFFF_FFFF},
      '{RegElecDisable, 32'h00FF_FFFF},
      '{RegWdogLoad, 32'h0000_FFFF},
      '{RegScrubCtrl, 32'hFFFF_0001},
      '{RegCoefAddr, 32'h8000_0FFF},
      '{RegStreamSel0, 32'hFFFF_FFFF},
      '{RegStreamSel1, 32'h0000_FFFF},
      '{RegAcCtrl, 32'h0000_0003},
      '{RegAcVolume, 32'h0000_FFFF},
      '{RegAfcTapAddr, 32'h8000_007F}
  };
  logic [31:0] port_model[logic [11:0]];

  task automatic port_write(input string what, input logic [11:0] addr, input logic [31:0] data,
                            input bit want_err);
    logic [31:0] unused;
    bit err;
    int waited;
    apb_timed(1'b1, addr, data, 4'hF, unused, err, waited);
    expect_equal({what, ", write PSLVERR"}, err, want_err);
    expect_equal({what, ", write wait states"}, waited, 0);
  endtask

  task automatic port_read(input string what, input logic [11:0] addr, output logic [31:0] data,
                           input bit want_err);
    bit err;
    int waited;
    apb_timed(1'b0, addr, '0, 4'h0, data, err, waited);
    expect_equal({what, ", read PSLVERR"}, err, want_err);
    expect_equal({what, ", read wait states"}, waited, 1);
  endtask

  // A stream select value with no field equal to 3
  function automatic logic [31:0] valid_streams(input logic [31:0] value);
    for (int c = 0; c < 16; c++) begin
      if (value[2*c+:2] == 2'd3) value[2*c+:2] = 2'd2;
    end
    return value;
  endfunction

  task automatic port_rw_round(input string what);
    logic [31:0] data;
    logic [31:0] value;
    foreach (port_regs[r]) begin
      value = $urandom();
      if (port_regs[r].addr == RegCtrl) value[2] = 1'b0;
      if (port_regs[r].addr == RegCtrl) value[4] = 1'b0;
      if (port_regs[r].addr == RegCtrl) value[0] = 1'b0;
      if (port_regs[r].addr == RegStreamSel0 || port_regs[r].addr == RegStreamSel1) begin
        value = valid_streams(value);
      end
      if (port_regs[r].addr == RegCoefAddr) value[11] = 1'b0;
      port_write($sformatf("%s, register 0x%03h", what, port_regs[r].addr), port_regs[r].addr,
                 value, 1'b0);
      port_model[port_regs[r].addr] = value & port_regs[r].keep;
      // Read in the transfer right after the write
      port_read($sformatf("%s, register 0x%03h", what, port_regs[r].addr), port_regs[r].addr, data,
                1'b0);
      expect_equal($sformatf("%s, register 0x%03h after its write", what, port_regs[r].addr), data,
                   port_model[port_regs[r].addr]);
    end
    // Back-to-back reads of all of them
    foreach (port_regs[r]) begin
      port_read($sformatf("%s, second read of 0x%03h", what, port_regs[r].addr), port_regs[r].addr,
                data, 1'b0);
      expect_equal($sformatf("%s, second read of 0x%03h", what, port_regs[r].addr), data,
                   port_model[port_regs[r].addr]);
    end
  endtask

  // Every word of the staging bank, written back to back and read back to back
  task automatic port_bank_round(input string what, input bit bank);
    logic [31:0] words[MapWords];
    logic [31:0] data;
    read_reg(RegMapStatus, data);
    expect_equal({what, ", compute bank before the writes"}, data[16], !bank);
    foreach (words[i]) begin
      words[i] = $urandom();
      port_write($sformatf("%s, staging word %0d", what, i), RegMapStaging + 12'(4 * i), words[i],
                 1'b0);
    end
    foreach (words[i]) begin
      port_read($sformatf("%s, staging word %0d", what, i), RegMapStaging + 12'(4 * i), data, 1'b0);
      expect_equal($sformatf("%s, staging word %0d", what, i), data, words[i]);
    end
    // Each word in the cycle after its write
    for (int i = 0; i < MapWords; i += 9) begin
      words[i] = ~words[i];
      port_write($sformatf("%s, rewrite of word %0d", what, i), RegMapStaging + 12'(4 * i),
                 words[i], 1'b0);
      port_read($sformatf("%s, rewrite of word %0d", what, i), RegMapStaging + 12'(4 * i), data,
                1'b0);
      expect_equal($sformatf("%s, word %0d read after its write", what, i), data, words[i]);
    end
  endtask

  task automatic test_host_port();
    logic [31:0] data;
    bit err;
    int waited;

    // A write in the first cycle after the block reset, then its read
    reset_cycles(3);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegWdogLoad;
    pwdata = 32'h0000_2345;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    finish_access("write in the first cycle after reset", data, err, waited);
    expect_equal("write in the first cycle after reset, wait states", waited, 0);
    expect_equal("write in the first cycle after reset, PSLVERR", err, 0);
    port_read("read after the first write", RegWdogLoad, data, 1'b0);
    expect_equal("WDOG_LOAD after the first write", data, 32'h2345);

    // After the block reset every modelled register reads its reset value
    foreach (port_regs[r]) port_model[port_regs[r].addr] = '0;
    port_model[RegWdogLoad] = 32'h2345;
    foreach (port_regs[r]) begin
      port_read($sformatf("reset value of 0x%03h", port_regs[r].addr), port_regs[r].addr, data,
                1'b0);
      expect_equal($sformatf("reset value of 0x%03h", port_regs[r].addr), data,
                   port_model[port_regs[r].addr]);
    end

    // Read-write registers, three rounds
    for (int round = 0; round < 3; round++) port_rw_round($sformatf("round %0d", round));

    // The disable mask reaches the map views in the cycle after the write
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegElecDisable;
    pwdata = 32'h00A5_0F0F;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    #1;
    expect_equal("disable view in the access cycle", compute_map.elec_disable,
                 port_model[RegElecDisable][NumElectrodes-1:0]);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    expect_equal("disable view after the write", compute_map.elec_disable, 24'hA5_0F0F);
    expect_equal("playout disable view after the write", playout_map.elec_disable, 24'hA5_0F0F);
    port_model[RegElecDisable] = 32'h00A5_0F0F;

    // Write-one-to-clear and keyed registers, commands, errors
    port_write("IRQ_STATUS clear", RegIrqStatus, 32'h7E, 1'b0);
    port_read("IRQ_STATUS after the clear", RegIrqStatus, data, 1'b0);
    expect_equal("IRQ_STATUS flags after the clear", data[6:1], 0);
    port_write("FAULT_CLEAR", RegFaultClear, 32'h3F, 1'b0);
    port_write("ELEC_AUTO_DISABLE clear", RegElecAutoDisable, 32'h00FF_FFFF, 1'b0);
    port_read("ELEC_AUTO_DISABLE after the clear", RegElecAutoDisable, data, 1'b0);
    expect_equal("ELEC_AUTO_DISABLE after the clear", data, 0);
    port_write("WDOG_KICK with the key", RegWdogKick, KickKey, 1'b0);
    port_write("WDOG_KICK without the key", RegWdogKick, ~KickKey, 1'b1);
    port_write("MAP_COMMIT without the key", RegMapCommit, ~CommitKey, 1'b1);
    port_write("write to ID", RegId, 32'h1, 1'b1);
    port_read("read of an unmapped address", 12'h03C, data, 1'b1);
    expect_equal("data of a refused read", data, 0);
    port_read("ID", RegId, data, 1'b0);
    expect_equal("ID after a refused read", data, BlockId);
    port_write("CMD_PUSH with NOP", RegCmdPush, {4'd0, 4'(CmdNop), 24'h0}, 1'b1);
    port_write("CMD_PUSH of a status poll", RegCmdPush, {4'd0, 4'(CmdStatusPoll), 24'h0}, 1'b0);
    end_command();

    // Coefficient words keep their own wait states
    write_reg(RegCoefAddr, 32'h0000_0123, 1'b0);
    write_reg(RegCoefData, 32'h0BAD_CAFE, 1'b0);
    expect_equal("coefficient written through the port", coef_model[12'h123], 32'h0BAD_CAFE);
    check_reg(RegCoefData, '1, 32'h0BAD_CAFE);

    // Both banks: the staging bank, then the other one after a swap
    port_bank_round("bank 1", 1'b1);
    load_map(0);
    commit_and_wait(0);
    wait_compute_tick();
    wait_playout_tick();
    read_reg(RegMapStatus, data);
    expect_equal("compute bank after the swap", data[16], 1);
    expect_equal("no swap pending", data[18], 0);
    for (int i = 0; i < MapWords; i += 13) begin
      port_read($sformatf("active word %0d", i), RegMapActive + 12'(4 * i), data, 1'b0);
      expect_equal($sformatf("active word %0d", i), data, map_words[i]);
    end
    port_bank_round("bank 0", 1'b0);

    // A write in the first cycle after the soft datapath reset
    port_write("soft reset", RegCtrl, 32'h4, 1'b0);
    do @(negedge clk); while (!dp_rst_n);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegIrqEnable;
    pwdata = 32'h0000_0055;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    finish_access("write in the first cycle after the soft reset", data, err, waited);
    expect_equal("write after the soft reset, wait states", waited, 0);
    expect_equal("write after the soft reset, PSLVERR", err, 0);
    port_read("IRQ_ENABLE after the soft reset", RegIrqEnable, data, 1'b0);
    expect_equal("IRQ_ENABLE after the soft reset", data, 32'h55);
  endtask

  // Binaural registers
  task automatic pulse_bin(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  task automatic check_irq_bit(input string what, input int bit_index);
    check_reg(RegIrqStatus, 32'(1) << bit_index, 32'(1) << bit_index);
    write_reg(RegIrqStatus, 32'(1) << bit_index, 1'b0);
    check_reg(RegIrqStatus, 32'(1) << bit_index, 32'd0);
  endtask

  task automatic test_bin_registers();
    logic [31:0] data;
    logic [23:0] arg;
    int writes;

    // Values the block holds itself, untouched since the last block reset
    check_reg(RegBinCtrl, '1, 32'd0);
    check_reg(RegBinTiming, '1, 32'd0);
    check_reg(RegBinStatus, '1, 32'd0);
    check_reg(RegBinMailTx, '1, 32'd0);
    check_reg(RegBinCommitCtrl, '1, 32'd0);

    // Timing: limits, and refused while enabled
    write_reg(RegBinTiming, {4'd0, 12'(-1280), 4'd0, 12'd2560}, 1'b0);
    check_reg(RegBinTiming, '1, {4'd0, 12'(-1280), 4'd0, 12'd2560});
    expect_equal("modem delay on the link", bin.modem_delay, 2560);
    expect_equal("offset on the link", bin.offset, -1280);
    write_reg(RegBinTiming, {4'd0, 12'd0, 4'd0, 12'd2561}, 1'b1);
    write_reg(RegBinTiming, {4'd0, 12'd1281, 4'd0, 12'd0}, 1'b1);
    write_reg(RegBinTiming, {4'd0, 12'(-1281), 4'd0, 12'd0}, 1'b1);
    check_reg(RegBinTiming, '1, {4'd0, 12'(-1280), 4'd0, 12'd2560});
    write_reg(RegBinTiming, {4'd0, 12'd1280, 4'd0, 12'd300}, 1'b0);

    // Control: enable as follower, then role and down-count changes while enabled
    write_reg(RegBinCtrl, 32'h0000_0503, 1'b0);
    check_reg(RegBinCtrl, '1, 32'h0000_0503);
    expect_equal("enable on the link", bin.enable, 1);
    expect_equal("role on the link", bin.role, BinFollower);
    expect_equal("down slots on the link", bin.down_slots, 5);
    write_reg(RegBinCtrl, 32'h0000_0501, 1'b1);
    write_reg(RegBinCtrl, 32'h0000_0603, 1'b1);
    write_reg(RegBinCtrl, 32'h0000_0503, 1'b0);
    write_reg(RegBinTiming, 32'd0, 1'b1);
    check_reg(RegBinTiming, '1, {4'd0, 12'd1280, 4'd0, 12'd300});

    // Read-only registers refuse writes
    write_reg(RegBinStatus, 32'd0, 1'b1);
    write_reg(RegBinSharedCount, 32'd0, 1'b1);
    write_reg(RegBinMailRx, 32'd0, 1'b1);
    write_reg(RegBinMailStatus, 32'd0, 1'b1);

    // Status fields from the link
    bin_state = BinLocked;
    bin_far_role = BinLeader;
    bin_count_valid = 1'b1;
    bin_agc_linked = 1'b1;
    bin_phase_error = -12'sd5;
    bin_offset = 32'h1000_0000;
    @(negedge clk);
    check_reg(RegBinStatus, '1, {4'd0, 12'hFFB, 10'd0, 1'b1, 1'b1, 1'b0, 1'b0, 2'd2});
    read_reg(RegBinSharedCount, data);
    expect_equal("shared count", data - slot_count, 32'h1000_0000);

    // Mailbox send: taken in the access cycle, refused while busy or disabled
    writes = bin_mail_writes;
    write_reg(RegBinMailTx, 32'hCAFE_F00D, 1'b0);
    @(negedge clk);
    expect_equal("mailbox words offered", bin_mail_writes, writes + 1);
    expect_equal("mailbox word", bin_mail_word, 32'hCAFE_F00D);
    check_reg(RegBinMailTx, '1, 32'd0);
    bin_tx_busy = 1'b1;
    bin_tx_num  = 4'd7;
    write_reg(RegBinMailTx, 32'h1111_1111, 1'b1);
    expect_equal("no word offered while busy", bin_mail_writes, writes + 1);
    bin_rx_valid = 1'b1;
    bin_rx_word = 32'h1234_ABCD;
    bin_rx_num = 4'd9;
    bin_lost = 16'd3;
    @(negedge clk);
    check_reg(RegBinMailStatus, '1, {16'd3, 4'd0, 4'd9, 4'd7, 2'd0, 1'b1, 1'b1});

    // Reading the received word tells the mailbox once
    writes = bin_rx_reads;
    check_reg(RegBinMailRx, '1, 32'h1234_ABCD);
    expect_equal("received word reads", bin_rx_reads, writes + 1);
    check_reg(RegBinMailStatus, '1, {16'd3, 4'd0, 4'd9, 4'd7, 2'd0, 1'b1, 1'b1});
    expect_equal("status read is no word read", bin_rx_reads, writes + 1);
    bin_tx_busy  = 1'b0;
    bin_rx_valid = 1'b0;

    // Interrupt causes, bits 7 to 10
    write_reg(RegIrqStatus, 32'h7FF, 1'b0);
    pulse_bin(bin_state_change);
    check_irq_bit("state change", IrqBinChange);
    @(negedge clk);
    bin_mismatch = 1'b1;
    @(negedge clk);
    check_irq_bit("role mismatch", IrqBinChange);
    check_reg(RegBinStatus, 32'h8, 32'h8);
    bin_mismatch = 1'b0;
    pulse_bin(bin_rx_new);
    check_irq_bit("mail received", IrqMailRx);
    pulse_bin(bin_tx_done);
    check_irq_bit("mail sent", IrqMailTxDone);
    write_reg(RegIrqEnable, 32'(1) << IrqMailRx, 1'b0);
    pulse_bin(bin_rx_new);
    wait_cycles(3);
    expect_equal("irq_o from MAIL_RX", irq, 1);
    write_reg(RegIrqStatus, 32'(1) << IrqMailRx, 1'b0);
    wait_cycles(3);
    expect_equal("irq_o after the clear", irq, 0);
    write_reg(RegIrqEnable, 32'd0, 1'b0);

    // The link's events reach the log after the supervisor's
    drain_log();
    raise_event(7, EvBinState, 24'h6);
    find_event("binaural event", EvBinState, arg);
    expect_equal("binaural event arg", arg, 24'h6);

    // Disabled again: the mailbox refuses, timing writes are allowed
    write_reg(RegBinCtrl, 32'h0000_0000, 1'b0);
    write_reg(RegBinMailTx, 32'h2222_2222, 1'b1);
    write_reg(RegBinTiming, {4'd0, 12'd0, 4'd0, 12'd100}, 1'b0);
    bin_state = BinDown;
    bin_agc_linked = 1'b0;
    bin_phase_error = '0;
  endtask

  // Timed commit
  int timed_map = 0;

  task automatic timed_commit(input string what, input logic [31:0] slot, input bit want_accept,
                              input logic [7:0] want_index);
    logic [31:0] data;
    int waited = 0;
    load_map(timed_map);
    write_reg(RegBinCommitSlot, slot, 1'b0);
    write_reg(RegBinCommitCtrl, 32'h1, 1'b0);
    write_reg(RegMapCommit, CommitKey, 1'b0);
    do begin
      read_reg(RegMapStatus, data);
      waited++;
      if (waited > 2000) $fatal(1, "map check never finished");
    end while (data[0]);
    expect_equal({what, " accepted"}, data[1], want_accept);
    if (!want_accept) begin
      expect_equal({what, " reason"}, data[6:2], RejCommitSlot);
      expect_equal({what, " index"}, data[15:8], want_index);
    end
  endtask

  // Follow compute ticks and check that the bank moves exactly at the first one whose
  // shared count is S or later, or at the first one after the commit went late
  task automatic expect_timed_swap(input string what, input logic [31:0] slot, input bit late);
    logic bank;
    logic [31:0] count;
    bit due;
    for (int t = 0; t < 20; t++) begin
      bank = compute_map.bank;
      wait_compute_tick();
      count = bin.shared_count;
      due   = late || ((count - slot) < 32'h8000_0000);
      @(negedge clk);
      expect_equal($sformatf("%s, compute tick %0d at count %0d", what, t, count - slot),
                   compute_map.bank != bank, due);
      if (due) begin
        check_reg(RegBinCommitCtrl, 32'h700, {21'd0, 1'b0, late, 1'b0, 8'd0});
        check_irq_bit({what, " TIMED_DONE"}, IrqTimedDone);
        wait_playout_tick();
        @(negedge clk);
        check_reg(RegStatus, 32'h2, 32'h0);
        timed_map = 1 - timed_map;
        return;
      end
      check_reg(RegBinCommitCtrl, 32'h100, 32'h100);
    end
    errors++;
    $error("%s: no swap", what);
  endtask

  task automatic test_timed_commit();
    logic [31:0] count;
    logic [23:0] arg;
    logic bank;
    drain_log();
    write_reg(RegIrqStatus, 32'h7FF, 1'b0);

    // No valid shared count, then S too far ahead or too far behind
    bin_count_valid = 1'b0;
    timed_commit("no shared count", bin.shared_count + 5, 1'b0, 8'd1);
    bin_count_valid = 1'b1;
    bin_offset = 32'hFFFF_FF00;
    @(negedge clk);
    timed_commit("S too far ahead", bin.shared_count + 32'd70_000, 1'b0, 8'd0);
    timed_commit("S too far behind", bin.shared_count - 32'd70_000, 1'b0, 8'd0);
    find_event("slot reject", EvMapRejected, arg);
    expect_equal("slot reject arg", arg, {11'd0, 5'(RejCommitSlot), 8'd1});

    // S a few frames ahead, across the wrap of the shared count
    bin_offset = -slot_count - 32'd10;
    @(negedge clk);
    count = bin.shared_count + 32'd30;
    timed_commit("S ahead", count, 1'b1, 8'd0);
    check_reg(RegBinCommitCtrl, 32'h701, 32'h101);
    check_reg(RegStatus, 32'h2, 32'h2);
    write_reg(RegMapStaging, 32'h0, 1'b1);
    expect_timed_swap("S ahead", count, 1'b0);

    // S just passed at the check
    drain_log();
    count = bin.shared_count - 32'd40;
    timed_commit("S passed", count, 1'b1, 8'd0);
    check_reg(RegBinCommitCtrl, 32'h700, 32'h300);
    expect_timed_swap("S passed", count, 1'b1);
    find_event("late at the check", EvTimedLate, arg);
    expect_equal("late at the check arg", arg, TimedLateAtCheck);

    // A count jump makes a waiting commit late
    drain_log();
    count = bin.shared_count + 32'd5000;
    timed_commit("count jump", count, 1'b1, 8'd0);
    check_reg(RegBinCommitCtrl, 32'h700, 32'h100);
    bin_offset = bin_offset + 32'd7;
    pulse_bin(bin_count_jump);
    check_reg(RegBinCommitCtrl, 32'h700, 32'h300);
    expect_timed_swap("count jump", count, 1'b1);
    find_event("count jump", EvTimedLate, arg);
    expect_equal("count jump arg", arg, TimedLateJump);

    // A shared count that is no longer valid makes it late too
    drain_log();
    count = bin.shared_count + 32'd5000;
    timed_commit("count lost", count, 1'b1, 8'd0);
    bin_count_valid = 1'b0;
    @(negedge clk);
    expect_timed_swap("count lost", count, 1'b1);
    find_event("count lost", EvTimedLate, arg);
    expect_equal("count lost arg", arg, TimedLateInvalid);
    bin_count_valid = 1'b1;

    // Cancel: the old map stays, the banks are free, no later tick swaps
    drain_log();
    count = bin.shared_count + 32'd5000;
    timed_commit("cancel", count, 1'b1, 8'd0);
    bank = compute_map.bank;
    write_reg(RegBinCommitCtrl, 32'h3, 1'b0);
    check_reg(RegBinCommitCtrl, 32'h703, 32'h401);
    check_reg(RegStatus, 32'h2, 32'h0);
    check_irq_bit("cancel TIMED_DONE", IrqTimedDone);
    write_reg(RegMapStaging + 12'h10, 32'h0, 1'b0);
    find_event("cancel", EvTimedCancel, arg);
    wait_compute_tick();
    @(negedge clk);
    wait_compute_tick();
    @(negedge clk);
    expect_equal("bank kept after the cancel", compute_map.bank, bank);
    write_reg(RegBinCommitCtrl, 32'h2, 1'b0);
    check_reg(RegBinCommitCtrl, 32'h701, 32'h400);

    // Without ARM a commit swaps at the next compute tick, whatever S says
    load_map(timed_map);
    write_reg(RegBinCommitSlot, bin.shared_count + 32'd9000, 1'b0);
    commit_and_wait(timed_map);
    bank = compute_map.bank;
    wait_compute_tick();
    @(negedge clk);
    expect_equal("unarmed commit swaps", compute_map.bank, !bank);
  endtask

  // The slot of a timed commit ranks above the acoustic rules
  task automatic ac_commit(input string what, input logic [31:0] slot, input reject_e reason,
                           input logic [7:0] index);
    logic [31:0] data;
    int waited = 0;
    load_map(AcRejectMap);
    write_reg(RegBinCommitSlot, slot, 1'b0);
    write_reg(RegBinCommitCtrl, 32'h1, 1'b0);
    write_reg(RegMapCommit, CommitKey, 1'b0);
    do begin
      read_reg(RegMapStatus, data);
      waited++;
      if (waited > 2000) $fatal(1, "map check never finished");
    end while (data[0]);
    expect_equal({what, " accepted"}, data[1], 0);
    expect_equal({what, " reason"}, data[6:2], reason);
    expect_equal({what, " index"}, data[15:8], index);
  endtask

  task automatic test_ac_commit_priority();
    logic [23:0] arg;
    logic [31:0] data;
    int waited = 0;
    do begin
      read_reg(RegStatus, data);
      if (++waited > PollLimit) $fatal(1, "swap never ended");
    end while (data[1]);
    drain_log();
    bin_count_valid = 1'b0;
    ac_commit("acoustic reject without a shared count", 32'h5, RejCommitSlot, 8'd1);
    bin_count_valid = 1'b1;
    bin_offset = '0;
    @(negedge clk);
    ac_commit("acoustic reject with S in range", bin.shared_count + 32'd30, RejAcGain, 8'd2);
    find_event("acoustic reject", EvMapRejected, arg);
    expect_equal("slot reject before the acoustic rules", arg, {11'd0, 5'(RejCommitSlot), 8'd1});
    find_event("acoustic reject", EvMapRejected, arg);
    expect_equal("acoustic reject arg", arg, {11'd0, 5'(RejAcGain), 8'd2});
    write_reg(RegBinCommitCtrl, 32'h0, 1'b0);
    load_map(AcRejectMap);
    commit_and_wait(AcRejectMap);
    check_reg(RegStatus, 32'h2, 32'h0);
  endtask

  // Acoustic path control

  localparam int AcFaultMpo = 0;
  localparam int AcFaultOverload = 1;
  localparam int AcFaultAlignRam = 2;
  localparam int AcFaultPath = 3;
  localparam int IrqAcFault = 11;
  localparam int IrqAcEvent = 12;

  // Cycle of the last write's access cycle, and the cycles in which the mute line moved
  longint last_write_cycle = -1;
  longint mute_rise_cycle = -1;
  longint mute_fall_cycle = -1;
  logic   rcv_mute_q = 1'b1;

  always @(posedge clk) begin
    if (psel && penable && pready && pwrite) last_write_cycle <= cycle;
    rcv_mute_q <= ac_ctrl.rcv_mute;
    if (ac_ctrl.rcv_mute && !rcv_mute_q) mute_rise_cycle <= cycle;
    if (!ac_ctrl.rcv_mute && rcv_mute_q) mute_fall_cycle <= cycle;
  end

  // The receiver must stay muted in every cycle after one with the datapath in reset
  logic dp_rst_n_q = 1'b1;
  always @(posedge clk) begin
    dp_rst_n_q <= dp_rst_n;
    if (rst_n && !dp_rst_n_q && ac_ctrl.rcv_mute !== 1'b1) begin
      errors++;
      $error("receiver not muted in the cycle after a soft reset cycle");
    end
  end

  task automatic pulse_cycle(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  function automatic logic [31:0] ac_status_model(input bit muted_with_map);
    logic [31:0] value;
    value = '0;
    value[0] = ac_rcv_enabled;
    value[1] = muted_with_map;
    value[2] = ac_ramping;
    value[3] = ac_limiting;
    value[5:4] = fit_path_valid;
    value[7:6] = ac_adapting;
    value[8] = ac_align_init;
    return value;
  endfunction

  // A write whose access cycle also carries a strobe from a unit
  task automatic write_with_strobe(input logic [11:0] addr, input logic [31:0] data,
                                   ref logic strobe);
    logic [31:0] unused;
    bit err;
    int waited;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    strobe  = 1'b1;
    finish_access("write with a strobe", unused, err, waited);
    strobe = 1'b0;
    expect_equal("write with a strobe, PSLVERR", err, 0);
    expect_equal("write with a strobe, wait states", waited, 0);
  endtask

  // A read whose first access cycle also carries a strobe
  task automatic read_with_strobe(input logic [11:0] addr, output logic [31:0] data,
                                  ref logic strobe);
    bit err;
    int waited;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    @(negedge clk);
    penable = 1'b1;
    strobe  = 1'b1;
    @(negedge clk);
    strobe = 1'b0;
    finish_access("read with a strobe", data, err, waited);
    expect_equal("read with a strobe, PSLVERR", err, 0);
  endtask

  task automatic start_block_reset_with_write(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] data;
    bit err;
    int waited;
    reset_cycles(3);
    expect_equal("receiver muted in the block reset", ac_ctrl.rcv_mute, 1);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = value;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    finish_access("acoustic write in the first cycle after reset", data, err, waited);
    expect_equal("acoustic write after reset, wait states", waited, 0);
    expect_equal("acoustic write after reset, PSLVERR", err, 0);
  endtask

  task automatic test_ac_registers();
    logic [31:0] data;
    int restarts;

    // Reset values, with a volume write in the first cycle after the block reset
    start_block_reset_with_write(RegAcVolume, 32'h0000_4321);
    check_reg(RegAcVolume, '1, 32'h4321);
    check_reg(RegAcCtrl, '1, 32'h0);
    check_reg(RegAcStatus, '1, ac_status_model(1'b0));
    check_reg(RegAcFault, '1, 32'h0);
    check_reg(RegAfcTapAddr, '1, 32'h0);
    check_reg(RegAcCounts, '1, 32'h0);
    check_reg(RegIrqStatus, 32'h1800, 32'h0);
    expect_equal("receiver muted without a map", ac_ctrl.rcv_mute, 1);
    expect_equal("no restart after reset", ac_ctrl.afc_restart, 0);
    expect_equal("volume line", ac_ctrl.volume, 16'h4321);

    // Read-only acoustic registers refuse writes and keep their values
    write_reg(RegAcStatus, 32'hFFFF_FFFF, 1'b1);
    write_reg(RegAfcTapData, 32'h1, 1'b1);
    write_reg(RegAcCounts, 32'h1, 1'b1);
    check_reg(RegAcCounts, '1, 32'h0);
    write_reg(12'h0EC, 32'h1, 1'b1);
    write_reg(12'h0CC, 32'h1, 1'b1);

    // Control bits reach the units, and a restart is one pulse that reads 0
    restarts = afc_restarts;
    write_reg(RegAcCtrl, 32'hFFFF_FFFF, 1'b0);
    check_reg(RegAcCtrl, '1, 32'h3);
    expect_equal("one restart pulse", afc_restarts, restarts + 1);
    expect_equal("freeze line", ac_ctrl.afc_freeze, 1);
    write_reg(RegAcCtrl, 32'h4, 1'b0);
    check_reg(RegAcCtrl, '1, 32'h0);
    expect_equal("second restart pulse", afc_restarts, restarts + 2);
    expect_equal("freeze line cleared", ac_ctrl.afc_freeze, 0);
    write_reg(RegAcCtrl, 32'h3, 1'b0);
    write_reg(RegAcCtrl, 32'h0, 1'b0);
    expect_equal("no restart without bit 2", afc_restarts, restarts + 2);

    // Volume above unity acts as unity but reads back as written
    write_reg(RegAcVolume, 32'hFFFF_9000, 1'b0);
    check_reg(RegAcVolume, '1, 32'h9000);
    expect_equal("volume above unity", ac_ctrl.volume, 16'h8000);
    write_reg(RegAcVolume, 32'h0000_8001, 1'b0);
    expect_equal("volume one above unity", ac_ctrl.volume, 16'h8000);
    write_reg(RegAcVolume, 32'h0000_8000, 1'b0);
    expect_equal("volume at unity", ac_ctrl.volume, 16'h8000);
    write_reg(RegAcVolume, 32'h0000_7FFF, 1'b0);
    expect_equal("volume below unity", ac_ctrl.volume, 16'h7FFF);

    // Status fields come from the units
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      ac_rcv_enabled = $urandom_range(0, 1);
      ac_ramping = $urandom_range(0, 1);
      ac_limiting = $urandom_range(0, 1);
      ac_adapting = 2'($urandom_range(0, 3));
      fit_path_valid = 2'($urandom_range(0, 3));
      check_reg(RegAcStatus, '1, ac_status_model(1'b0));
    end
    @(negedge clk);
    ac_rcv_enabled = 1'b0;
    ac_ramping = 1'b0;
    ac_limiting = 1'b0;
    ac_adapting = '0;
    fit_path_valid = '1;
  endtask

  task automatic test_ac_taps();
    logic [31:0] data;
    int index;
    for (int i = 0; i < int'(FitPathWords); i++) afc_taps[i] = AfcTapW'($urandom());
    afc_taps[3] = 24'sh80_0000;
    afc_taps[4] = 24'sh7F_FFFF;

    // Without auto increment the index stays
    port_write("tap address 3", RegAfcTapAddr, 32'h0000_0003, 1'b0);
    for (int i = 0; i < 2; i++) begin
      port_read("tap 3", RegAfcTapData, data, 1'b0);
      expect_equal("most negative tap, sign-extended", data, 32'hFF80_0000);
    end
    check_reg(RegAfcTapAddr, '1, 32'h3);
    port_write("tap address 4", RegAfcTapAddr, 32'h0000_0004, 1'b0);
    port_read("tap 4", RegAfcTapData, data, 1'b0);
    expect_equal("largest tap", data, 32'h007F_FFFF);

    // All 128 taps back to back, with the wrap from 127 to 0
    port_write("tap address auto", RegAfcTapAddr, 32'h8000_0000, 1'b0);
    for (int i = 0; i < int'(FitPathWords) + 3; i++) begin
      index = i % int'(FitPathWords);
      port_read($sformatf("tap %0d", index), RegAfcTapData, data, 1'b0);
      expect_equal($sformatf("tap %0d", index), data, {
                   {(32 - AfcTapW) {afc_taps[index][AfcTapW-1]}}, afc_taps[index]});
    end
    check_reg(RegAfcTapAddr, '1, 32'h8000_0003);

    // A refused write to the data register does not step the index
    write_reg(RegAfcTapData, 32'h0, 1'b1);
    check_reg(RegAfcTapAddr, '1, 32'h8000_0003);
    // Reads of other registers do not step it either
    check_reg(RegAcStatus, 32'h0, 32'h0);
    check_reg(RegAfcTapAddr, '1, 32'h8000_0003);
    write_reg(RegAfcTapAddr, 32'h0, 1'b0);
  endtask

  task automatic test_ac_faults();
    logic [31:0] data;
    logic [23:0] arg;
    // Each fault bit: set by its strobe, interrupt 11, cleared by writing 1
    write_reg(RegIrqStatus, 32'h1FFE, 1'b0);
    for (int f = 0; f < 4; f++) begin
      case (f)
        AcFaultMpo: pulse_cycle(ac_fault_mpo);
        AcFaultOverload: pulse_cycle(ac_fault_overload);
        AcFaultAlignRam: pulse_cycle(ac_fault_align_ram);
        default: pulse_cycle(ac_fault_path);
      endcase
      check_reg(RegAcFault, '1, 32'(1) << f);
      check_reg(RegIrqStatus, 32'h1800, 32'h0800);
      write_reg(RegAcFault, ~(32'(1) << f), 1'b0);
      check_reg(RegAcFault, '1, 32'(1) << f);
      write_reg(RegAcFault, 32'(1) << f, 1'b0);
      check_reg(RegAcFault, '1, 32'h0);
      write_reg(RegIrqStatus, 32'h0800, 1'b0);
      check_reg(RegIrqStatus, 32'h1800, 32'h0);
    end

    // A strobe in the access cycle of its own clear leaves the bit set
    pulse_cycle(ac_fault_overload);
    write_with_strobe(RegAcFault, 32'h2, ac_fault_overload);
    check_reg(RegAcFault, '1, 32'h2);
    write_reg(RegIrqStatus, 32'h0800, 1'b0);
    write_with_strobe(RegIrqStatus, 32'h0800, ac_fault_mpo);
    check_reg(RegIrqStatus, 32'h1800, 32'h0800);
    check_reg(RegAcFault, '1, 32'h3);
    // A clear of one bit with another bit's strobe in the same cycle
    write_with_strobe(RegAcFault, 32'h1, ac_fault_path);
    check_reg(RegAcFault, '1, 32'hA);
    write_reg(RegAcFault, 32'hF, 1'b0);
    check_reg(RegAcFault, '1, 32'h0);
    write_reg(RegIrqStatus, 32'h1800, 1'b0);

    // The records of acoustic faults set no FAULT_STATUS bit and are logged
    drain_log();
    read_reg(RegFaultStatus, data);
    raise_event(SrcReceiver, EvFaultAcMpo, 24'h7F_0001);
    raise_event(SrcReceiver, EvFaultAcOverload, 24'h0);
    raise_event(SrcAcPath, EvFaultAcRam, 24'h0000_A5);
    raise_event(SrcAfc, EvFaultAcPath, 24'h1);
    wait_cycles(4);
    check_reg(RegFaultStatus, '1, data);
    check_reg(RegIrqStatus, 32'h2, 32'h0);
    next_event("MPO fault record", EvFaultAcMpo, 24'h7F_0001, 1'b1);
    next_event("overload fault record", EvFaultAcOverload, 24'h0, 1'b1);
    next_event("alignment RAM fault record", EvFaultAcRam, 24'h0000_A5, 1'b1);
    next_event("path fault record", EvFaultAcPath, 24'h1, 1'b1);

    // Events of the three new sources
    raise_event(SrcAfc, EvAcGuardReset, 24'h3);
    raise_event(SrcAcPath, EvRamCorrected, {2'(RamAlign), 14'd0, 8'h17});
    raise_event(SrcReceiver, EvAcOverload, 24'h0000_09);
    raise_event(SrcFilterbank, EvAcPathError, 24'h0000_45);
    next_event("guard reset", EvAcGuardReset, 24'h3, 1'b1);
    next_event("alignment RAM correction", EvRamCorrected, {2'(RamAlign), 14'd0, 8'h17}, 1'b1);
    next_event("overload", EvAcOverload, 24'h9, 1'b1);
    next_event("fitted-path error", EvAcPathError, 24'h45, 1'b1);

    // Acoustic records take the reserved entries, and a full log still leaves the bit
    for (int i = 0; i < 28; i++) raise_event(6, EvBtCrcError, 24'(i));
    raise_event(SrcReceiver, EvAcOverload, 24'h1);
    check_reg(RegEventCount, 32'h3F, 32'd28);
    for (int i = 0; i < 4; i++) raise_event(SrcAfc, EvFaultAcPath, 24'(i));
    check_reg(RegEventCount, 32'h3F, 32'd32);
    read_reg(RegEventCount, data);
    raise_event(SrcReceiver, EvFaultAcMpo, 24'h5);
    pulse_cycle(ac_fault_mpo);
    check_reg(RegEventCount, '1, {data[31:16] + 16'd1, 16'd32});
    check_reg(RegAcFault, '1, 32'h1);
    for (int i = 0; i < 28; i++) next_event("filler", EvBtCrcError, 24'(i), 1'b1);
    for (int i = 0; i < 4; i++) next_event("reserved", EvFaultAcPath, 24'(i), 1'b1);
    check_reg(RegEventCount, 32'h3F, 32'd0);
    write_reg(RegAcFault, 32'hF, 1'b0);
    write_reg(RegIrqStatus, 32'h1FFE, 1'b0);
  endtask

  task automatic test_ac_counts();
    logic [31:0] data;
    // Guard resets and fitted-path errors raise interrupt 12, overloads do not
    write_reg(RegIrqStatus, 32'h1FFE, 1'b0);
    pulse_cycle(ac_overload);
    check_reg(RegAcCounts, '1, 32'h0000_0001);
    check_reg(RegIrqStatus, 32'h1800, 32'h0);
    pulse_cycle(ac_guard_reset);
    check_reg(RegAcCounts, '1, 32'h0001_0001);
    check_reg(RegIrqStatus, 32'h1800, 32'h1000);
    write_reg(RegIrqStatus, 32'h1000, 1'b0);
    check_reg(RegIrqStatus, 32'h1800, 32'h0);
    raise_event(SrcFilterbank, EvAcPathError, 24'h0000_7F);
    wait_cycles(2);
    check_reg(RegIrqStatus, 32'h1800, 32'h1000);
    write_reg(RegIrqStatus, 32'h1000, 1'b0);
    drain_log();

    // The interrupt line follows the enables
    write_reg(RegIrqEnable, 32'h1800, 1'b0);
    pulse_cycle(ac_guard_reset);
    wait_cycles(2);
    expect_equal("interrupt line for a guard reset", irq, 1);
    write_reg(RegIrqStatus, 32'h1000, 1'b0);
    wait_cycles(2);
    expect_equal("interrupt line after the clear", irq, 0);
    pulse_cycle(ac_fault_align_ram);
    wait_cycles(2);
    expect_equal("interrupt line for an acoustic fault", irq, 1);
    write_reg(RegAcFault, 32'hF, 1'b0);
    write_reg(RegIrqStatus, 32'h1800, 1'b0);
    write_reg(RegIrqEnable, 32'h0, 1'b0);

    // A strobe in the read's first access cycle counts after the read
    read_with_strobe(RegAcCounts, data, ac_overload);
    expect_equal("count read with an overload in the same cycle", data, 32'h0002_0001);
    check_reg(RegAcCounts, '1, 32'h0002_0002);

    // Both counts saturate at 65,535
    @(negedge clk);
    ac_overload = 1'b1;
    wait_cycles(65_540);
    @(negedge clk);
    ac_overload = 1'b0;
    check_reg(RegAcCounts, '1, 32'h0002_FFFF);
    @(negedge clk);
    ac_guard_reset = 1'b1;
    wait_cycles(65_540);
    @(negedge clk);
    ac_guard_reset = 1'b0;
    check_reg(RegAcCounts, '1, 32'hFFFF_FFFF);
    pulse_cycle(ac_overload);
    check_reg(RegAcCounts, '1, 32'hFFFF_FFFF);
    write_reg(RegIrqStatus, 32'h1800, 1'b0);
  endtask

  task automatic check_rcv_mute(input string what, input bit want);
    logic [31:0] data;
    expect_equal({what, ", mute line"}, ac_ctrl.rcv_mute, want);
    read_reg(RegAcStatus, data);
    expect_equal({what, ", RCV_MUTED"}, data[1],
                 want && compute_map.valid && compute_map.fields.ac.enable);
  endtask

  // A write that moves the mute line does so in the second cycle after its access cycle
  task automatic write_and_expect_mute(input string what, input logic [11:0] addr,
                                       input logic [31:0] value, input bit want);
    longint before_rise;
    longint before_fall;
    before_rise = mute_rise_cycle;
    before_fall = mute_fall_cycle;
    write_reg(addr, value, 1'b0);
    wait_cycles(3);
    check_rcv_mute(what, want);
    if (want) begin
      expect_equal({what, ", mute rises two cycles after the write"},
                   mute_rise_cycle - last_write_cycle, 2);
    end else begin
      expect_equal({what, ", mute falls two cycles after the write"},
                   mute_fall_cycle - last_write_cycle, 2);
    end
    if (want) expect_equal({what, ", one rise"}, mute_rise_cycle != before_rise, 1);
    else expect_equal({what, ", one fall"}, mute_fall_cycle != before_fall, 1);
  endtask

  // A fault strobe in cycle t mutes from cycle t + 2
  task automatic strobe_and_expect_mute(input string what, ref logic strobe);
    longint strobe_cycle;
    @(negedge clk);
    strobe = 1'b1;
    strobe_cycle = cycle;
    @(negedge clk);
    strobe = 1'b0;
    expect_equal({what, ", not muted in the cycle after the strobe"}, ac_ctrl.rcv_mute, 0);
    @(negedge clk);
    expect_equal({what, ", muted two cycles after the strobe"}, ac_ctrl.rcv_mute, 1);
    check_rcv_mute(what, 1'b1);
    expect_equal({what, ", rise cycle"}, mute_rise_cycle - strobe_cycle, 2);
    write_and_expect_mute({what, ", cleared"}, RegAcFault, 32'hF, 1'b0);
  endtask

  task automatic raise_and_expect(input string what, input event_code_e code, input bit muted,
                                  input logic [5:0] clear);
    raise_event(3, code, 24'h1);
    wait_cycles(4);
    check_rcv_mute(what, muted);
    expect_equal({what, ", stimulation muted"}, mute_out, 1);
    write_reg(RegFaultClear, 32'(clear), 1'b0);
    wait_cycles(3);
    check_rcv_mute({what, " cleared"}, 1'b0);
  endtask

  task automatic swap_to(input int k);
    load_map(k);
    commit_and_wait(k);
    wait_compute_tick();
    wait_playout_tick();
    wait_cycles(2);
  endtask

  task automatic test_ac_mute();
    logic [31:0] data;
    longint tick_cycle;
    int low;

    // After the block reset: no map, so muted whatever else holds
    start_block_reset_with_write(RegAcCtrl, 32'h0);
    @(negedge clk);
    link_locked = 1'b1;
    link_state  = 2'd2;
    check_rcv_mute("no map", 1'b1);
    write_reg(RegCtrl, 32'h1, 1'b0);
    wait_cycles(3);
    check_rcv_mute("running without a map", 1'b1);

    // A map with the acoustic path off keeps the receiver muted
    swap_to(0);
    expect_equal("map 0 has the acoustic path off", compute_map.fields.ac.enable, 0);
    check_rcv_mute("acoustic path off", 1'b1);
    wait_mute_release();

    // The acoustic map turns it on from the cycle after its view switches
    load_map(AcMap);
    commit_and_wait(AcMap);
    wait_compute_tick();
    tick_cycle = cycle;
    wait_playout_tick();
    wait_cycles(2);
    expect_equal("acoustic map in use", compute_map.fields.ac.enable, 1);
    check_rcv_mute("all terms met", 1'b0);
    expect_equal("unmute two cycles after the compute tick", mute_fall_cycle - tick_cycle, 2);
    check_reg(RegAcStatus, '1, ac_status_model(1'b0));
    drain_log();

    // Host mute, RUN
    write_and_expect_mute("RCV_MUTE", RegAcCtrl, 32'h1, 1'b1);
    write_and_expect_mute("RCV_MUTE cleared", RegAcCtrl, 32'h0, 1'b0);
    write_and_expect_mute("RUN cleared", RegCtrl, 32'h0, 1'b1);
    write_and_expect_mute("RUN set", RegCtrl, 32'h1, 1'b0);
    wait_mute_release();

    // Each acoustic fault mutes the receiver only, and stimulation goes on
    strobe_and_expect_mute("MPO fault", ac_fault_mpo);
    strobe_and_expect_mute("overload fault", ac_fault_overload);
    strobe_and_expect_mute("alignment RAM fault", ac_fault_align_ram);
    strobe_and_expect_mute("fitted-path fault", ac_fault_path);
    expect_equal("stimulation not muted by acoustic faults", mute_out, 0);
    raise_event(SrcReceiver, EvFaultAcMpo, 24'h1);
    raise_event(SrcAfc, EvFaultAcPath, 24'h0);
    wait_cycles(4);
    expect_equal("stimulation not muted by acoustic fault records", mute_out, 0);
    check_reg(RegFaultStatus, '1, 32'h0);
    drain_log();

    // Map CRC and the second watchdog expiry mute both, the other electric faults only
    // stimulation
    raise_and_expect("map CRC fault", EvFaultMapCrc, 1'b1, 6'h02);
    raise_and_expect("watchdog fault", EvFaultWatchdog, 1'b1, 6'h10);
    raise_and_expect("RAM fault", EvFaultRamDed, 1'b0, 6'h01);
    raise_and_expect("loudness fault", EvFaultLoudness, 1'b0, 6'h04);
    raise_and_expect("framer fault", EvFaultFramer, 1'b0, 6'h08);
    @(negedge clk);
    link_locked = 1'b0;
    link_state  = 2'd0;
    wait_cycles(4);
    expect_equal("link loss mutes stimulation", mute_out, 1);
    check_rcv_mute("link loss", 1'b0);
    @(negedge clk);
    link_locked = 1'b1;
    link_state  = 2'd2;
    wait_mute_release();
    drain_log();

    // Alignment RAM clearing: one cycle from the unit's line to the mute
    @(negedge clk);
    ac_align_init = 1'b1;
    @(negedge clk);
    expect_equal("muted in the cycle after ALIGN_INIT rises", ac_ctrl.rcv_mute, 1);
    check_reg(RegAcStatus, '1, ac_status_model(1'b1));
    @(negedge clk);
    ac_align_init = 1'b0;
    @(negedge clk);
    expect_equal("unmuted in the cycle after ALIGN_INIT falls", ac_ctrl.rcv_mute, 0);

    // Soft reset: muted while it lasts, the acoustic registers kept, and a write in
    // the first cycle after it
    write_reg(RegAcVolume, 32'h1234, 1'b0);
    write_reg(RegAfcTapAddr, 32'h8000_0011, 1'b0);
    pulse_cycle(ac_overload);
    pulse_cycle(ac_guard_reset);
    read_reg(RegAcCounts, data);
    write_reg(RegCtrl, 32'h5, 1'b0);
    low = 0;
    // The mute follows the reset one cycle later, and the monitor above checks every cycle
    while (!dp_rst_n) begin
      if (low > 1) expect_equal("receiver muted in the soft reset", ac_ctrl.rcv_mute, 1);
      @(negedge clk);
      low++;
      if (low > 100) break;
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegAcCtrl;
    pwdata = 32'h0000_0002;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    begin
      logic [31:0] unused;
      bit err;
      int waited;
      finish_access("acoustic write after the soft reset", unused, err, waited);
      expect_equal("acoustic write after the soft reset, PSLVERR", err, 0);
      expect_equal("acoustic write after the soft reset, wait states", waited, 0);
    end
    check_reg(RegAcCtrl, '1, 32'h2);
    check_reg(RegAcVolume, '1, 32'h1234);
    check_reg(RegAfcTapAddr, '1, 32'h8000_0011);
    check_reg(RegAcCounts, '1, data);
    wait_cycles(2);
    check_rcv_mute("after the soft reset", 1'b0);
    write_reg(RegAcCtrl, 32'h0, 1'b0);

    // An acoustic fault survives the soft reset and keeps the receiver muted
    pulse_cycle(ac_fault_overload);
    write_reg(RegCtrl, 32'h5, 1'b0);
    do @(negedge clk); while (!dp_rst_n);
    wait_cycles(3);
    check_reg(RegAcFault, '1, 32'h2);
    check_rcv_mute("fault kept over the soft reset", 1'b1);
    write_and_expect_mute("fault cleared after the soft reset", RegAcFault, 32'h2, 1'b0);

    // The block reset clears the registers, counts and faults
    pulse_cycle(ac_fault_mpo);
    start_block_reset_with_write(RegIrqEnable, 32'h0);
    check_reg(RegAcVolume, '1, 32'h0);
    check_reg(RegAfcTapAddr, '1, 32'h0);
    check_reg(RegAcCounts, '1, 32'h0);
    check_reg(RegAcFault, '1, 32'h0);
    check_rcv_mute("after the block reset", 1'b1);
  endtask

  task automatic test_ac_coefficients();
    logic [31:0] data;
    bit err;
    // Fitted paths with the block stopped, auto increment across the whole range
    write_reg(RegCtrl, 32'h0, 1'b0);
    write_reg(RegCoefAddr, 32'h8000_0000 | 32'(FitPathBase - 1), 1'b0);
    for (int i = -1; i < int'(FitPathWords); i++) begin
      write_reg(RegCoefData, 32'hC000_0000 + 32'(i + 2), 1'b0);
    end
    check_reg(RegCoefAddr, '1, 32'h8000_0000 | 32'(CoefWordsAll));
    write_reg(RegCoefData, 32'h0, 1'b1);
    check_reg(RegCoefAddr, '1, 32'h8000_0000 | 32'(CoefWordsAll));
    expect_equal("filter word below the paths", coef_model[FitPathBase-1], 32'hC000_0001);
    expect_equal("first fitted word", coef_model[FitPathBase], 32'hC000_0002);
    expect_equal("last fitted word", coef_model[CoefWordsAll-1],
                 32'hC000_0000 + 32'(FitPathWords + 1));

    // While running only the fitted-path words are open
    write_reg(RegCtrl, 32'h1, 1'b0);
    write_reg(RegCoefAddr, 32'h8000_0000 | 32'(FitPathBase - 1), 1'b0);
    write_reg(RegCoefData, 32'h0, 1'b1);
    apb(1'b0, RegCoefData, '0, 4'h0, data, err);
    expect_equal("filter word read while running", err, 1);
    expect_equal("filter word read while running, data", data, 0);
    check_reg(RegCoefAddr, '1, 32'h8000_0000 | 32'(FitPathBase - 1));
    write_reg(RegCoefAddr, 32'h8000_0000 | 32'(FitPathBase), 1'b0);
    check_reg(RegCoefData, '1, 32'hC000_0002);
    write_reg(RegCoefData, 32'h00AB_CDEF, 1'b0);
    write_reg(RegCoefAddr, 32'h8000_0000 | 32'(CoefWordsAll - 2), 1'b0);
    write_reg(RegCoefData, 32'h0080_0000, 1'b0);
    write_reg(RegCoefData, 32'h007F_FFFF, 1'b0);
    write_reg(RegCoefData, 32'h0, 1'b1);
    check_reg(RegCoefAddr, '1, 32'h8000_0000 | 32'(CoefWordsAll));
    expect_equal("fitted word 1, written while running", coef_model[FitPathBase+1], 32'h00AB_CDEF);
    expect_equal("fitted word 126, written while running", coef_model[CoefWordsAll-2],
                 32'h0080_0000);
    expect_equal("fitted word 127, written while running", coef_model[CoefWordsAll-1],
                 32'h007F_FFFF);
    expect_equal("filter word untouched", coef_model[FitPathBase-1], 32'hC000_0001);

    // A fitted-word read in the first cycle after a soft reset while running
    write_reg(RegCoefAddr, 32'(FitPathBase + 1), 1'b0);
    write_reg(RegCtrl, 32'h5, 1'b0);
    do @(negedge clk); while (!dp_rst_n);
    begin
      int waited;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = RegCoefData;
      @(negedge clk);
      penable = 1'b1;
      finish_access("fitted word after the soft reset", data, err, waited);
    end
    expect_equal("fitted word after the soft reset, PSLVERR", err, 0);
    expect_equal("fitted word after the soft reset", data, 32'h00AB_CDEF);
    write_reg(RegCtrl, 32'h0, 1'b0);
  endtask

  initial begin
    $readmemh("ctrl_maps.hex", map_words);
    $readmemh("ctrl_expect.hex", map_expect);
    for (int i = 0; i < CoefWordsAll; i++) coef_model[i] = '0;
    for (int i = 0; i < int'(FitPathWords); i++) afc_taps[i] = '0;
    if (map_expect[0] !== 32'd1 || map_expect[ExpectWords] !== 32'd1 ||
        map_expect[2*ExpectWords] !== 32'd0 || map_expect[4*ExpectWords+1] !== 32'(RejCmdTimeout) ||
        map_expect[5*ExpectWords+1] !== 32'(RejChargeFloor) ||
        map_expect[AcMap*ExpectWords] !== 32'd1 ||
        map_expect[AcRejectMap*ExpectWords+1] !== 32'(RejAcGain) ||
        map_expect[AcRejectMap*ExpectWords+2] !== 32'd2) begin
      $fatal(1, "control maps are not the expected accept and reject set");
    end
    repeat (4) @(posedge clk);

    test_access_in_reset();
    test_first_access();
    test_registers();
    test_coefficients();
    test_soft_reset_timing();
    test_soft_reset_link_loss();
    test_lock_end_at_soft_reset();
    test_scrub_abort();
    test_maps();
    run_and_release();
    test_faults();
    test_crc_sweep();
    test_watchdog();
    test_event_log();
    test_event_switch();
    test_impedance();
    test_scrubber();
    test_sweep_two_banks();
    test_reset_link_lost();
    test_host_port();
    test_bin_registers();
    test_timed_commit();
    test_ac_commit_priority();
    test_ac_registers();
    test_ac_taps();
    test_ac_faults();
    test_ac_counts();
    test_ac_mute();
    test_ac_coefficients();

    expect_equal("fault events muted within one slot", worst_mute_latency <= int'(SlotCycles), 1);
    $display("worst fault-to-mute latency %0d cycles", worst_mute_latency);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
