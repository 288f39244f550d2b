// Control unit: registers, map banks and checker, swap, CRC sweep, scrubber, watchdog,
// event log, the fault and mute state and the acoustic path's control. The host reaches
// everything through the APB completer. Eleven unit event ports and our own internal
// events share one log, and the fault controller watches the events the log takes.

module blw_control
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        psel_i,
    input  logic                                        penable_i,
    input  logic                                        pwrite_i,
    input  logic                 [           11:0]      paddr_i,
    input  logic                 [           31:0]      pwdata_i,
    input  logic                 [            3:0]      pstrb_i,
    input  logic                 [            2:0]      pprot_i,
    output logic                 [           31:0]      prdata_o,
    output logic                                        pready_o,
    output logic                                        pslverr_o,
    output logic                                        irq_o,
    output logic                                        mute_o,
           blw_tick_if.dst                              tick,
           blw_map_if.ctrl                              compute_map,
           blw_map_if.ctrl                              playout_map,
           blw_mute_if.ctrl                             mute,
           blw_mem_if.req_side                          host_mem,
           blw_mem_if.req_side                          scrub_mem,
           blw_link_ctrl_if.ctrl                        link,
           blw_event_if.sink                            frontend_event,
           blw_event_if.sink                            beamformer_event,
           blw_event_if.sink                            filterbank_event,
           blw_event_if.sink                            loudness_event,
           blw_event_if.sink                            scheduler_event,
           blw_event_if.sink                            framer_event,
           blw_event_if.sink                            supervisor_event,
           blw_event_if.sink                            binaural_event,
           blw_event_if.sink                            afc_event,
           blw_event_if.sink                            ac_path_event,
           blw_event_if.sink                            receiver_event,
           blw_ac_ctrl_if.ctrl                          ac_ctrl,
    input  logic                 [    AfcMics-1:0]      fit_path_valid_i,
           blw_bin_if.ctrl                              bin,
    output logic                                        dp_rst_no,
    output logic                                        running_o,
    output logic                 [NumChannels-1:0][1:0] stream_sel_o,
    input  logic                                        fb_init_busy_i
);

  // Event sources, unit ports first
  localparam int unsigned SrcFrontend = 0;
  localparam int unsigned SrcBeamformer = 1;
  localparam int unsigned SrcFilterbank = 2;
  localparam int unsigned SrcLoudness = 3;
  localparam int unsigned SrcScheduler = 4;
  localparam int unsigned SrcFramer = 5;
  localparam int unsigned SrcSupervisor = 6;
  localparam int unsigned SrcBinaural = 7;
  localparam int unsigned SrcAfc = 8;
  localparam int unsigned SrcAcPath = 9;
  localparam int unsigned SrcReceiver = 10;
  localparam int unsigned NumUnitSources = 11;
  localparam int unsigned SrcVerdict = 11;
  localparam int unsigned SrcBusyReject = 12;
  localparam int unsigned SrcSwapCompute = 13;
  localparam int unsigned SrcSwapPlayout = 14;
  localparam int unsigned SrcWdogFirst = 15;
  localparam int unsigned SrcWdogFault = 16;
  localparam int unsigned SrcMapCrc = 17;
  localparam int unsigned SrcScrubCorrected = 18;
  localparam int unsigned SrcScrubDouble = 19;
  localparam int unsigned SrcImpDisable = 20;
  localparam int unsigned SrcResetLinkLost = 21;
  localparam int unsigned SrcTimedLate = 22;
  localparam int unsigned SrcTimedCancel = 23;
  localparam int unsigned NumSources = 24;
  localparam int unsigned EventDepth = 32;
  localparam int unsigned EventLevelW = $clog2(EventDepth) + 1;
  localparam int unsigned EventLostSumW = 7;

  // Register file
  logic run;
  logic host_mute;
  logic wdog_enable;
  logic [15:0] wdog_load;
  logic wdog_kick;
  logic [NumFaults-1:0] fault_clear;
  logic commit;
  logic staging_write;
  logic [31:0] staging_wdata;
  logic event_pop;
  logic [NumElectrodes-1:0] elec_disable;
  logic scrub_enable;
  logic [15:0] scrub_gap;
  logic host_req;
  logic host_we;
  logic [CoefAddrW-1:0] host_addr;
  logic [CoefDataW-1:0] host_wdata;
  logic imp_disable;
  logic [ElecW-1:0] imp_disable_elec;
  logic [MapAddrW-1:0] map_word;
  logic [31:0] staging_rdata;
  logic [31:0] active_rdata;

  // Map state
  logic staging_bank;
  logic compute_bank;
  logic playout_bank;
  logic compute_valid;
  logic playout_valid;
  logic swap_pending;
  logic compute_switch;
  logic playout_switch;
  map_image_t staging_image;
  logic check_start;
  logic check_busy;
  logic check_done;
  logic check_accepted;
  logic check_electric_accepted;
  reject_e check_reason;
  logic [7:0] check_index;
  map_derived_t check_derived;
  logic busy_reject;
  logic busy_reject_late_q;
  logic verdict;
  logic verdict_accepted;
  reject_e verdict_reason;
  logic [7:0] verdict_index;
  logic check_pass;

  // Timed commit
  logic timed_arm;
  logic [BinCountW-1:0] timed_slot;
  logic timed_cancel_write;
  logic timed_slot_reject;
  logic [7:0] timed_reject_index;
  logic timed_swap_allow;
  logic timed_cancel;
  logic timed_pending;
  logic timed_late;
  logic timed_cancelled;
  logic timed_done;
  logic timed_late_event;
  timed_late_e timed_late_reason;
  logic timed_cancel_event;

  // Sweep, scrubber, watchdog
  logic sweep_bank;
  logic [MapAddrW-1:0] sweep_word;
  logic [31:0] sweep_rdata;
  logic sweep_mismatch;
  logic sweep_mismatch_bank;
  logic sweep_clean;
  logic sweep_restart_q;
  logic [15:0] scrub_corrected_count;
  logic [15:0] scrub_sweeps;
  logic scrub_corrected;
  logic scrub_double;
  logic [EventArgW-1:0] scrub_location;
  logic wdog_first;
  logic wdog_fault;
  logic scrub_req;
  logic scrub_gnt;
  logic scrub_we;
  ram_id_e scrub_ram;
  logic [CoefAddrW-1:0] scrub_addr;
  logic [CoefDataW-1:0] scrub_wdata;

  // Log and faults
  logic [NumSources-1:0] src_valid;
  event_t src_evt[NumSources];
  logic [NumSources-1:0] src_ready;
  logic [NumSources-1:NumUnitSources] internal_lost;
  logic [EventLostSumW-1:0] lost_sum;
  logic event_empty;
  logic [EventLevelW-1:0] event_level;
  logic [15:0] event_dropped;
  logic [TimestampW-1:0] event_time;
  event_t event_head;
  logic event_taken;
  event_code_e event_taken_code;
  logic [NumFaults-1:0] fault_status;
  logic [NumFaults-1:0][TimestampW-1:0] fault_time;
  logic fault_pulse;
  logic release_armed;

  blw_apb_regs u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .irq_o              (irq_o),
      .timestamp_i        (tick.slot_count),
      .frame_count_i      (tick.frame_count),
      .map_valid_i        (compute_valid),
      .swap_pending_i     (swap_pending),
      .compute_bank_i     (compute_bank),
      .playout_bank_i     (playout_bank),
      .check_busy_i       (check_busy),
      .verdict_i          (verdict),
      .verdict_accepted_i (verdict_accepted),
      .verdict_reason_i   (verdict_reason),
      .verdict_index_i    (verdict_index),
      .muted_i            (mute_o),
      .release_armed_i    (release_armed),
      .fault_status_i     (fault_status),
      .fault_time_i       (fault_time),
      .fault_pulse_i      (fault_pulse),
      .wdog_first_i       (wdog_first),
      .init_busy_i        (fb_init_busy_i),
      .event_empty_i      (event_empty),
      .event_level_i      (event_level),
      .event_dropped_i    (event_dropped),
      .event_time_i       (event_time),
      .event_head_i       (event_head),
      .scrub_corrected_i  (scrub_corrected_count),
      .scrub_sweeps_i     (scrub_sweeps),
      .map_word_o         (map_word),
      .staging_rdata_i    (staging_rdata),
      .active_rdata_i     (active_rdata),
      .imp_low_i          (compute_map.fields.imp_low),
      .imp_high_i         (compute_map.fields.imp_high),
      .link_locked_i      (link.locked),
      .link_state_i       (link.state),
      .link_queue_level_i (link.queue_level),
      .link_cmd_waiting_i (link.cmd_waiting),
      .link_cmd_done_i    (link.cmd_done),
      .link_cmd_failed_i  (link.cmd_failed),
      .link_cmd_end_i     (link.cmd_end),
      .link_cmd_seq_i     (link.cmd_seq),
      .link_valid_frames_i(link.valid_frames),
      .report_valid_i     (link.report_valid),
      .report_electrode_i (link.report_electrode),
      .report_impedance_i (link.report_impedance),
      .report_compliance_i(link.report_compliance),
      .run_o              (run),
      .host_mute_o        (host_mute),
      .wdog_enable_o      (wdog_enable),
      .wdog_load_o        (wdog_load),
      .wdog_kick_o        (wdog_kick),
      .fault_clear_o      (fault_clear),
      .commit_o           (commit),
      .staging_write_o    (staging_write),
      .staging_wdata_o    (staging_wdata),
      .event_pop_o        (event_pop),
      .elec_disable_o     (elec_disable),
      .stream_sel_o       (stream_sel_o),
      .scrub_enable_o     (scrub_enable),
      .scrub_gap_o        (scrub_gap),
      .dp_rst_no          (dp_rst_no),
      .host_req_o         (host_req),
      .host_gnt_i         (host_mem.gnt),
      .host_we_o          (host_we),
      .host_addr_o        (host_addr),
      .host_wdata_o       (host_wdata),
      .host_rvalid_i      (host_mem.rvalid),
      .host_rdata_i       (host_mem.rdata),
      .cmd_valid_o        (link.cmd_valid),
      .cmd_ready_i        (link.cmd_ready),
      .cmd_opcode_o       (link.cmd_opcode),
      .cmd_arg_o          (link.cmd_arg),
      .imp_disable_o      (imp_disable),
      .imp_disable_elec_o (imp_disable_elec),
      .timed_arm_o        (timed_arm),
      .timed_slot_o       (timed_slot),
      .timed_cancel_o     (timed_cancel_write),
      .timed_pending_i    (timed_pending),
      .timed_late_i       (timed_late),
      .timed_cancelled_i  (timed_cancelled),
      .timed_done_i       (timed_done),
      .bin                (bin),
      .ac_enable_i        (compute_map.fields.ac.enable),
      .path_valid_i       (fit_path_valid_i),
      .path_error_i       (event_taken && (event_taken_code == EvAcPathError)),
      .ac_ctrl            (ac_ctrl)
  );

  assign running_o = run;


  assign host_mem.req   = host_req;
  assign host_mem.we    = host_we;
  assign host_mem.ram   = RamCoef;
  assign host_mem.addr  = host_addr;
  assign host_mem.wdata = host_wdata;

  // Commit, check and swap. The start is registered to keep the APB decode off the
  // checker, and it counts as a running check from the cycle after the write.
  logic start_q;
  logic checker_busy;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= commit && !check_busy && !swap_pending;
    end
  end

  assign check_busy  = checker_busy || start_q;
  assign check_start = start_q;
  assign busy_reject = commit && (check_busy || swap_pending);

  blw_map_checker u_checker (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (check_start),
      .image_i            (staging_image),
      .busy_o             (checker_busy),
      .done_o             (check_done),
      .accepted_o         (check_accepted),
      .reason_o           (check_reason),
      .index_o            (check_index),
      .electric_accepted_o(check_electric_accepted),
      .derived_o          (check_derived)
  );

  // A busy rejection that meets a verdict is reported one cycle later
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_reject_late_q <= 1'b0;
    end else begin
      busy_reject_late_q <= busy_reject && check_done;
    end
  end

  // The slot of a timed commit is judged after every checker rule
  blw_timed_commit u_timed (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .commit_start_i     (commit && !check_busy && !swap_pending),
      .arm_i              (timed_arm),
      .slot_i             (timed_slot),
      .check_done_i       (check_done),
      .check_accepted_i   (check_accepted),
      .electric_accepted_i(check_electric_accepted),
      .count_valid_i      (bin.count_valid),
      .shared_count_i     (bin.shared_count),
      .count_jump_i       (bin.count_jump),
      .compute_switch_i   (compute_switch),
      .cancel_i           (timed_cancel_write),
      .slot_reject_o      (timed_slot_reject),
      .reject_index_o     (timed_reject_index),
      .swap_allow_o       (timed_swap_allow),
      .cancel_o           (timed_cancel),
      .pending_o          (timed_pending),
      .late_o             (timed_late),
      .cancelled_o        (timed_cancelled),
      .done_o             (timed_done),
      .late_event_o       (timed_late_event),
      .late_reason_o      (timed_late_reason),
      .cancel_event_o     (timed_cancel_event)
  );

  reject_e check_verdict_reason;
  logic [7:0] check_verdict_index;

  always_comb begin
    check_pass = check_done && check_accepted && !timed_slot_reject;
    check_verdict_reason = timed_slot_reject ? RejCommitSlot : check_reason;
    check_verdict_index = timed_slot_reject ? timed_reject_index : check_index;
    verdict = check_done || busy_reject || busy_reject_late_q;
    verdict_accepted = check_pass;
    verdict_reason = check_done ? check_verdict_reason : RejBusy;
    verdict_index = check_done ? check_verdict_index : '0;
  end

  blw_map_swap u_swap (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .compute_tick_i  (tick.compute_tick),
      .playout_tick_i  (tick.playout_tick),
      .commit_pass_i   (check_pass),
      .swap_allow_i    (timed_swap_allow),
      .cancel_i        (timed_cancel),
      .staging_bank_o  (staging_bank),
      .compute_bank_o  (compute_bank),
      .playout_bank_o  (playout_bank),
      .compute_valid_o (compute_valid),
      .playout_valid_o (playout_valid),
      .swap_pending_o  (swap_pending),
      .compute_switch_o(compute_switch),
      .playout_switch_o(playout_switch)
  );

  blw_map_banks u_banks (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .staging_bank_i (staging_bank),
      .compute_bank_i (compute_bank),
      .playout_bank_i (playout_bank),
      .compute_valid_i(compute_valid),
      .playout_valid_i(playout_valid),
      .write_i        (staging_write),
      .write_word_i   (map_word),
      .write_data_i   (staging_wdata),
      .derived_write_i(check_pass),
      .derived_i      (check_derived),
      .elec_disable_i (elec_disable),
      .read_word_i    (map_word),
      .staging_rdata_o(staging_rdata),
      .active_rdata_o (active_rdata),
      .sweep_bank_i   (sweep_bank),
      .sweep_word_i   (sweep_word),
      .sweep_rdata_o  (sweep_rdata),
      .staging_image_o(staging_image),
      .compute_map    (compute_map),
      .playout_map    (playout_map)
  );

  // Sweep restarts one cycle after a bank switch, once the roles have settled
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sweep_restart_q <= 1'b0;
    end else begin
      sweep_restart_q <= compute_switch || playout_switch || (fault_clear != '0);
    end
  end

  blw_crc_sweep u_sweep (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .map_valid_i    (compute_valid),
      .compute_bank_i (compute_bank),
      .playout_bank_i (playout_bank),
      .restart_i      (sweep_restart_q),
      .read_bank_o    (sweep_bank),
      .read_word_o    (sweep_word),
      .read_data_i    (sweep_rdata),
      .mismatch_o     (sweep_mismatch),
      .mismatch_bank_o(sweep_mismatch_bank),
      .clean_o        (sweep_clean)
  );

  blw_scrubber u_scrubber (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (scrub_enable),
      .gap_i            (scrub_gap),
      .abort_i          (!dp_rst_no || fb_init_busy_i),
      .req_o            (scrub_req),
      .gnt_i            (scrub_gnt),
      .we_o             (scrub_we),
      .ram_o            (scrub_ram),
      .addr_o           (scrub_addr),
      .wdata_o          (scrub_wdata),
      .rvalid_i         (scrub_mem.rvalid),
      .rdata_i          (scrub_mem.rdata),
      .corrected_i      (scrub_mem.corrected),
      .uncorrectable_i  (scrub_mem.uncorrectable),
      .corrected_count_o(scrub_corrected_count),
      .sweep_count_o    (scrub_sweeps),
      .corrected_o      (scrub_corrected),
      .double_o         (scrub_double),
      .location_o       (scrub_location)
  );

  assign scrub_mem.req   = scrub_req;
  assign scrub_gnt       = scrub_mem.gnt;
  assign scrub_mem.we    = scrub_we;
  assign scrub_mem.ram   = scrub_ram;
  assign scrub_mem.addr  = scrub_addr;
  assign scrub_mem.wdata = scrub_wdata;

  blw_watchdog u_watchdog (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (wdog_enable),
      .load_i     (wdog_load),
      .kick_i     (wdog_kick),
      .slot_tick_i(tick.slot_tick),
      .first_o    (wdog_first),
      .fault_o    (wdog_fault)
  );

  // Unit event ports
  assign src_valid[SrcFrontend]   = frontend_event.valid;
  assign src_evt[SrcFrontend]     = frontend_event.evt;
  assign frontend_event.ready     = src_ready[SrcFrontend];
  assign src_valid[SrcBeamformer] = beamformer_event.valid;
  assign src_evt[SrcBeamformer]   = beamformer_event.evt;
  assign beamformer_event.ready   = src_ready[SrcBeamformer];
  assign src_valid[SrcFilterbank] = filterbank_event.valid;
  assign src_evt[SrcFilterbank]   = filterbank_event.evt;
  assign filterbank_event.ready   = src_ready[SrcFilterbank];
  assign src_valid[SrcLoudness]   = loudness_event.valid;
  assign src_evt[SrcLoudness]     = loudness_event.evt;
  assign loudness_event.ready     = src_ready[SrcLoudness];
  assign src_valid[SrcScheduler]  = scheduler_event.valid;
  assign src_evt[SrcScheduler]    = scheduler_event.evt;
  assign scheduler_event.ready    = src_ready[SrcScheduler];
  assign src_valid[SrcFramer]     = framer_event.valid;
  assign src_evt[SrcFramer]       = framer_event.evt;
  assign framer_event.ready       = src_ready[SrcFramer];
  assign src_valid[SrcSupervisor] = supervisor_event.valid;
  assign src_evt[SrcSupervisor]   = supervisor_event.evt;
  assign supervisor_event.ready   = src_ready[SrcSupervisor];
  assign src_valid[SrcBinaural]   = binaural_event.valid;
  assign src_evt[SrcBinaural]     = binaural_event.evt;
  assign binaural_event.ready     = src_ready[SrcBinaural];
  assign src_valid[SrcAfc]        = afc_event.valid;
  assign src_evt[SrcAfc]          = afc_event.evt;
  assign afc_event.ready          = src_ready[SrcAfc];
  assign src_valid[SrcAcPath]     = ac_path_event.valid;
  assign src_evt[SrcAcPath]       = ac_path_event.evt;
  assign ac_path_event.ready      = src_ready[SrcAcPath];
  assign src_valid[SrcReceiver]   = receiver_event.valid;
  assign src_evt[SrcReceiver]     = receiver_event.evt;
  assign receiver_event.ready     = src_ready[SrcReceiver];

  // Events the sources dropped because one of the same kind still waited
  always_comb begin
    lost_sum = EventLostSumW'(frontend_event.lost) + EventLostSumW'(beamformer_event.lost) +
        EventLostSumW'(filterbank_event.lost) + EventLostSumW'(loudness_event.lost) +
        EventLostSumW'(scheduler_event.lost) + EventLostSumW'(framer_event.lost) +
        EventLostSumW'(supervisor_event.lost) + EventLostSumW'(binaural_event.lost) +
        EventLostSumW'(afc_event.lost) + EventLostSumW'(ac_path_event.lost) +
        EventLostSumW'(receiver_event.lost);
    for (int s = NumUnitSources; s < NumSources; s++) begin
      lost_sum = lost_sum + EventLostSumW'(internal_lost[s]);
    end
  end

  // Link lost by a soft reset
  // The supervisor raises LinkLost itself when it leaves the locked state, but not
  // when the datapath reset clears its state. That reset lands at the end of the
  // first reset cycle, so we log only a drop seen from the second reset cycle on. A
  // drop seen in the first reset cycle was made by the supervisor in the cycle before,
  // which has raised its own record.
  logic link_locked_q;
  logic reset_held_q;
  logic reset_link_lost;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_locked_q <= 1'b0;
      reset_held_q  <= 1'b0;
    end else begin
      link_locked_q <= link.locked;
      reset_held_q  <= !dp_rst_no;
    end
  end

  assign reset_link_lost = link_locked_q && !link.locked && !dp_rst_no && reset_held_q;

  // Internal events, each held until the log takes it
  logic [NumSources-1:NumUnitSources] internal_set;
  event_t internal_evt[NumSources];

  always_comb begin
    internal_set = '0;
    for (int s = 0; s < NumSources; s++) internal_evt[s] = '0;

    internal_set[SrcVerdict] = check_done;
    internal_evt[SrcVerdict].code = check_pass ? EvMapAccepted : EvMapRejected;
    internal_evt[SrcVerdict].arg = {11'd0, check_verdict_reason, check_verdict_index};

    internal_set[SrcBusyReject] = busy_reject;
    internal_evt[SrcBusyReject].code = EvMapRejected;
    internal_evt[SrcBusyReject].arg = {11'd0, RejBusy, 8'd0};

    internal_set[SrcSwapCompute] = compute_switch;
    internal_evt[SrcSwapCompute].code = EvSwapCompute;
    internal_evt[SrcSwapCompute].arg = EventArgW'(staging_bank);

    internal_set[SrcSwapPlayout] = playout_switch;
    internal_evt[SrcSwapPlayout].code = EvSwapPlayout;
    internal_evt[SrcSwapPlayout].arg = EventArgW'(!playout_bank);

    internal_set[SrcWdogFirst] = wdog_first;
    internal_evt[SrcWdogFirst].code = EvWatchdogFirst;

    internal_set[SrcWdogFault] = wdog_fault;
    internal_evt[SrcWdogFault].code = EvFaultWatchdog;

    internal_set[SrcMapCrc] = sweep_mismatch;
    internal_evt[SrcMapCrc].code = EvFaultMapCrc;
    internal_evt[SrcMapCrc].arg = EventArgW'(sweep_mismatch_bank);

    internal_set[SrcScrubCorrected] = scrub_corrected;
    internal_evt[SrcScrubCorrected].code = EvScrubCorrected;
    internal_evt[SrcScrubCorrected].arg = scrub_location;

    internal_set[SrcScrubDouble] = scrub_double;
    internal_evt[SrcScrubDouble].code = EvFaultRamDed;
    internal_evt[SrcScrubDouble].arg = scrub_location;

    internal_set[SrcImpDisable] = imp_disable;
    internal_evt[SrcImpDisable].code = EvImpDisable;
    internal_evt[SrcImpDisable].arg = EventArgW'(imp_disable_elec);

    internal_set[SrcResetLinkLost] = reset_link_lost;
    internal_evt[SrcResetLinkLost].code = EvLinkLost;

    internal_set[SrcTimedLate] = timed_late_event;
    internal_evt[SrcTimedLate].code = EvTimedLate;
    internal_evt[SrcTimedLate].arg = EventArgW'(timed_late_reason);

    internal_set[SrcTimedCancel] = timed_cancel_event;
    internal_evt[SrcTimedCancel].code = EvTimedCancel;
  end

  for (genvar s = NumUnitSources; s < NumSources; s++) begin : g_internal
    event_t held_evt;

    blw_event_hold #(
        .ArgW  ($bits(event_t)),
        .CountW(1)
    ) u_hold (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .raise_count_i(internal_set[s]),
        .arg_i        (internal_evt[s]),
        .take_i       (src_ready[s]),
        .held_o       (src_valid[s]),
        .arg_o        (held_evt),
        .lost_o       (internal_lost[s])
    );

    assign src_evt[s] = held_evt;
  end

  blw_event_log #(
      .NumSources(NumSources),
      .Depth     (EventDepth),
      .LostW     (EventLostSumW)
  ) u_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .timestamp_i (tick.slot_count),
      .src_valid_i (src_valid),
      .src_evt_i   (src_evt),
      .src_ready_o (src_ready),
      .lost_i      (lost_sum),
      .pop_i       (event_pop),
      .empty_o     (event_empty),
      .level_o     (event_level),
      .dropped_o   (event_dropped),
      .head_time_o (event_time),
      .head_evt_o  (event_head),
      .taken_o     (event_taken),
      .taken_code_o(event_taken_code)
  );

  blw_fault_ctrl u_faults (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .timestamp_i    (tick.slot_count),
      .event_taken_i  (event_taken),
      .event_code_i   (event_taken_code),
      .link_locked_i  (link.locked),
      .host_mute_i    (host_mute),
      .run_i          (run),
      .map_valid_i    (compute_valid),
      .sweep_clean_i  (sweep_clean),
      .clear_i        (fault_clear),
      .fault_status_o (fault_status),
      .fault_time_o   (fault_time),
      .fault_pulse_o  (fault_pulse),
      .mute_o         (mute_o),
      .release_armed_o(release_armed),
      .mute           (mute)
  );

endmodule
