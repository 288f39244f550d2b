// APB4 completer and register file.
// The request is captured in the setup phase, and the access phase decodes and writes
// from that capture, so no port reaches a register or map bank flop through logic.
// Writes complete in their first access cycle. Reads register their data in that cycle
// and complete one cycle later, and COEF_DATA holds PREADY low until the coefficient RAM
// has answered. A transfer whose setup phase fell in reset is captured again in its
// first access cycle after it.

module blw_apb_regs
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   psel_i,
    input  logic                                                   penable_i,
    input  logic                                                   pwrite_i,
    input  logic               [             11:0]                 paddr_i,
    input  logic               [             31:0]                 pwdata_i,
    input  logic               [              3:0]                 pstrb_i,
    // PPROT is accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [              2:0]                 pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               [             31:0]                 prdata_o,
    output logic                                                   pready_o,
    output logic                                                   pslverr_o,
    output logic                                                   irq_o,
    input  logic               [   TimestampW-1:0]                 timestamp_i,
    input  logic               [   TimestampW-1:0]                 frame_count_i,
    input  logic                                                   map_valid_i,
    input  logic                                                   swap_pending_i,
    input  logic                                                   compute_bank_i,
    input  logic                                                   playout_bank_i,
    input  logic                                                   check_busy_i,
    input  logic                                                   verdict_i,
    input  logic                                                   verdict_accepted_i,
    input  reject_e                                                verdict_reason_i,
    input  logic               [              7:0]                 verdict_index_i,
    input  logic                                                   muted_i,
    input  logic                                                   release_armed_i,
    input  logic               [    NumFaults-1:0]                 fault_status_i,
    input  logic               [    NumFaults-1:0][TimestampW-1:0] fault_time_i,
    input  logic                                                   fault_pulse_i,
    input  logic                                                   wdog_first_i,
    input  logic                                                   init_busy_i,
    input  logic                                                   event_empty_i,
    input  logic               [              5:0]                 event_level_i,
    input  logic               [             15:0]                 event_dropped_i,
    input  logic               [   TimestampW-1:0]                 event_time_i,
    input  event_t                                                 event_head_i,
    input  logic               [             15:0]                 scrub_corrected_i,
    input  logic               [             15:0]                 scrub_sweeps_i,
    output logic               [     MapAddrW-1:0]                 map_word_o,
    input  logic               [             31:0]                 staging_rdata_i,
    input  logic               [             31:0]                 active_rdata_i,
    input  logic               [             15:0]                 imp_low_i,
    input  logic               [             15:0]                 imp_high_i,
    input  logic                                                   link_locked_i,
    input  logic               [              1:0]                 link_state_i,
    input  logic               [              3:0]                 link_queue_level_i,
    input  logic                                                   link_cmd_waiting_i,
    input  logic                                                   link_cmd_done_i,
    input  logic                                                   link_cmd_failed_i,
    input  logic                                                   link_cmd_end_i,
    input  logic               [              3:0]                 link_cmd_seq_i,
    input  logic               [              7:0]                 link_valid_frames_i,
    input  logic                                                   report_valid_i,
    input  logic               [        ElecW-1:0]                 report_electrode_i,
    input  logic               [              9:0]                 report_impedance_i,
    input  logic                                                   report_compliance_i,
    output logic                                                   run_o,
    output logic                                                   host_mute_o,
    output logic                                                   wdog_enable_o,
    output logic               [             15:0]                 wdog_load_o,
    output logic                                                   wdog_kick_o,
    output logic               [    NumFaults-1:0]                 fault_clear_o,
    output logic                                                   commit_o,
    output logic                                                   staging_write_o,
    output logic               [             31:0]                 staging_wdata_o,
    output logic                                                   event_pop_o,
    output logic               [NumElectrodes-1:0]                 elec_disable_o,
    output logic               [  NumChannels-1:0][           1:0] stream_sel_o,
    output logic                                                   scrub_enable_o,
    output logic               [             15:0]                 scrub_gap_o,
    output logic                                                   dp_rst_no,
    output logic                                                   host_req_o,
    input  logic                                                   host_gnt_i,
    output logic                                                   host_we_o,
    output logic               [    CoefAddrW-1:0]                 host_addr_o,
    output logic               [    CoefDataW-1:0]                 host_wdata_o,
    input  logic                                                   host_rvalid_i,
    input  logic               [    CoefDataW-1:0]                 host_rdata_i,
    output logic                                                   cmd_valid_o,
    input  logic                                                   cmd_ready_i,
    output cmd_opcode_e                                            cmd_opcode_o,
    output logic               [             23:0]                 cmd_arg_o,
    output logic                                                   imp_disable_o,
    output logic               [        ElecW-1:0]                 imp_disable_elec_o,
    output logic                                                   timed_arm_o,
    output logic               [    BinCountW-1:0]                 timed_slot_o,
    output logic                                                   timed_cancel_o,
    input  logic                                                   timed_pending_i,
    input  logic                                                   timed_late_i,
    input  logic                                                   timed_cancelled_i,
    input  logic                                                   timed_done_i,
           blw_bin_if.ctrl                                         bin,
    input  logic                                                   ac_enable_i,
    input  logic               [      AfcMics-1:0]                 path_valid_i,
    input  logic                                                   path_error_i,
           blw_ac_ctrl_if.ctrl                                     ac_ctrl
);

  localparam int unsigned IrqAcFault = IrqTimedDone + 1;
  localparam int unsigned IrqAcEvent = IrqAcFault + 1;
  localparam int unsigned IrqW = IrqAcEvent + 1;
  localparam int unsigned IrqEvent = 0;
  localparam int unsigned IrqFault = 1;
  localparam int unsigned IrqMapDone = 2;
  localparam int unsigned IrqWdog = 3;
  localparam int unsigned IrqCmdDone = 4;
  localparam int unsigned IrqLinkChange = 5;
  localparam int unsigned IrqImpReport = 6;
  localparam int unsigned SoftResetCycles = 16;
  localparam int unsigned SoftCountW = $clog2(SoftResetCycles + 1);
  localparam int unsigned ReasonIndexW = 8;
  localparam int unsigned LinkStateW = 2;
  localparam int unsigned CmdQueueDepth = 4;
  localparam logic [1:0] StreamInvalid = 2'd3;
  localparam logic [CoefAddrW-1:0] FitPathFirst = CoefAddrW'(FitPathBase);
  localparam logic [CoefAddrW-1:0] CoefWordsAll = CoefAddrW'(FitPathBase + FitPathWords);

  // Request capture
  logic setup;
  logic access;
  logic capture;
  logic request_q;
  logic [11:0] addr_q;
  logic [31:0] wdata_q;
  logic [3:0] strb_q;
  logic write_q;
  logic host_opcode;
  logic aligned;

  assign setup   = psel_i && !penable_i;
  assign access  = psel_i && penable_i;
  assign capture = setup || (access && !request_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      addr_q  <= '0;
      wdata_q <= '0;
      strb_q  <= '0;
      write_q <= 1'b0;
    end else if (capture) begin
      addr_q  <= paddr_i;
      wdata_q <= pwdata_i;
      strb_q  <= pstrb_i;
      write_q <= pwrite_i;
    end
  end

  assign aligned = (addr_q[1:0] == 2'b00);

  // Address decode
  logic hit_id, hit_ctrl, hit_status, hit_irq_status, hit_irq_enable, hit_fault_status;
  logic hit_fault_clear, hit_map_commit, hit_map_status, hit_elec_disable, hit_elec_auto;
  logic hit_wdog_load, hit_wdog_kick, hit_timestamp, hit_frame_count, hit_coef_addr;
  logic hit_coef_data, hit_stream0, hit_stream1, hit_event_count, hit_event_time;
  logic hit_event_data, hit_fault_time, hit_link_status, hit_cmd_push, hit_cmd_status;
  logic hit_scrub_ctrl, hit_scrub_status, hit_impedance, hit_staging, hit_active;
  logic mapped, read_only;
  logic hit_bin, bin_read_only;
  logic hit_ac, ac_read_only;

  always_comb begin
    hit_id = aligned && (addr_q == RegId);
    hit_ctrl = aligned && (addr_q == RegCtrl);
    hit_status = aligned && (addr_q == RegStatus);
    hit_irq_status = aligned && (addr_q == RegIrqStatus);
    hit_irq_enable = aligned && (addr_q == RegIrqEnable);
    hit_fault_status = aligned && (addr_q == RegFaultStatus);
    hit_fault_clear = aligned && (addr_q == RegFaultClear);
    hit_map_commit = aligned && (addr_q == RegMapCommit);
    hit_map_status = aligned && (addr_q == RegMapStatus);
    hit_elec_disable = aligned && (addr_q == RegElecDisable);
    hit_elec_auto = aligned && (addr_q == RegElecAutoDisable);
    hit_wdog_load = aligned && (addr_q == RegWdogLoad);
    hit_wdog_kick = aligned && (addr_q == RegWdogKick);
    hit_timestamp = aligned && (addr_q == RegTimestamp);
    hit_frame_count = aligned && (addr_q == RegFrameCount);
    hit_coef_addr = aligned && (addr_q == RegCoefAddr);
    hit_coef_data = aligned && (addr_q == RegCoefData);
    hit_stream0 = aligned && (addr_q == RegStreamSel0);
    hit_stream1 = aligned && (addr_q == RegStreamSel1);
    hit_event_count = aligned && (addr_q == RegEventCount);
    hit_event_time = aligned && (addr_q == RegEventTime);
    hit_event_data = aligned && (addr_q == RegEventData);
    hit_link_status = aligned && (addr_q == RegLinkStatus);
    hit_cmd_push = aligned && (addr_q == RegCmdPush);
    hit_cmd_status = aligned && (addr_q == RegCmdStatus);
    hit_scrub_ctrl = aligned && (addr_q == RegScrubCtrl);
    hit_scrub_status = aligned && (addr_q == RegScrubStatus);
    hit_fault_time   = aligned && (addr_q[11:5] == RegFaultTime[11:5]) &&
        (addr_q[4:2] < 3'(NumFaults));
    hit_impedance    = aligned && (addr_q[11:8] == RegImpedance[11:8]) &&
        (addr_q[7:2] < 6'(NumElectrodes));
    hit_staging = aligned && (addr_q[11:9] == RegMapStaging[11:9]);
    hit_active = aligned && (addr_q[11:9] == RegMapActive[11:9]);

    mapped = hit_id || hit_ctrl || hit_status || hit_irq_status || hit_irq_enable ||
        hit_fault_status || hit_fault_clear || hit_map_commit || hit_map_status ||
        hit_elec_disable || hit_elec_auto || hit_wdog_load || hit_wdog_kick ||
        hit_timestamp || hit_frame_count || hit_coef_addr || hit_coef_data ||
        hit_stream0 || hit_stream1 || hit_event_count || hit_event_time ||
        hit_event_data || hit_fault_time || hit_link_status || hit_cmd_push ||
        hit_cmd_status || hit_scrub_ctrl || hit_scrub_status || hit_impedance ||
        hit_staging || hit_active || hit_bin || hit_ac;
    read_only = bin_read_only || ac_read_only || hit_id || hit_status || hit_fault_status || hit_map_status ||
        hit_timestamp || hit_frame_count || hit_event_count || hit_event_time ||
        hit_event_data || hit_fault_time || hit_link_status || hit_cmd_status ||
        hit_scrub_status || hit_impedance || hit_active;
  end

  // Register state
  logic run_q;
  logic host_mute_q;
  logic imp_auto_q;
  logic wdog_enable_q;
  logic [SoftCountW-1:0] soft_count_q;
  logic [IrqW-1:IrqFault] irq_flags_q;
  logic [IrqW-1:0] irq_pending;
  logic [IrqW-1:0] irq_enable_q;
  logic irq_q;
  logic [NumElectrodes-1:0] elec_disable_q;
  logic [NumElectrodes-1:0] elec_auto_q;
  logic [15:0] wdog_load_q;
  logic [NumChannels-1:0][1:0] stream_sel_q;
  logic scrub_enable_q;
  logic [15:0] scrub_gap_q;
  logic [NumElectrodes-1:0][11:0] impedance_q;
  logic last_accepted_q;
  reject_e last_reason_q;
  logic [ReasonIndexW-1:0] last_index_q;
  logic cmd_valid_q;
  cmd_opcode_e cmd_opcode_q;
  logic [23:0] cmd_arg_q;
  logic [31:0] rdata_q;
  logic [LinkStateW-1:0] link_state_q;
  logic dp_rst_nq;

  // Coefficient access
  logic coef_idle;
  logic coef_done;
  logic coef_rvalid;
  logic [CoefAddrW-1:0] coef_addr;
  logic coef_auto;

  // Error cases
  logic strobe_error;
  logic coef_error;
  logic stream_invalid;
  logic fixed_error;
  logic stream_error;
  logic cmd_full;
  logic cmd_error;
  logic error;
  logic bin_error;
  logic soft_reset_busy;

  assign soft_reset_busy = (soft_count_q != '0);
  assign strobe_error = write_q && (strb_q != 4'hF);

  // A stream field of 3 has no stream behind it
  always_comb begin
    stream_invalid = 1'b0;
    for (int c = 0; c < 16; c++) begin
      if ((hit_stream0 || (c < NumChannels - 16)) && (wdata_q[2*c+:2] == StreamInvalid)) begin
        stream_invalid = 1'b1;
      end
    end
  end

  assign host_opcode = (wdata_q[27:24] == CmdStatusPoll) || (wdata_q[27:24] == CmdMeasSetup);

  // Errors that depend on the address and data only
  always_comb begin
    fixed_error = 1'b0;
    if (!mapped) begin
      fixed_error = 1'b1;
    end else if (write_q) begin
      fixed_error = strobe_error || read_only ||
          (hit_map_commit && (wdata_q != CommitKey)) ||
          (hit_wdog_kick && (wdata_q != KickKey)) ||
          ((hit_stream0 || hit_stream1) && stream_invalid) ||
          (hit_cmd_push && !host_opcode);
    end
  end

  // Fitted-path words stay open while running, the filter words do not
  assign coef_error = coef_idle && (init_busy_i || soft_reset_busy || (coef_addr >= CoefWordsAll) ||
      (run_q && (coef_addr < FitPathFirst)));
  assign stream_error = run_q;
  assign cmd_full = cmd_valid_q || (link_queue_level_i >= 4'(CmdQueueDepth));
  assign cmd_error = cmd_full || soft_reset_busy;

  assign error = fixed_error || (hit_coef_data && coef_error) ||
      ((hit_stream0 || hit_stream1) && write_q && stream_error) ||
      (hit_cmd_push && write_q && cmd_error) || (hit_bin && bin_error) ||
      (hit_staging && write_q && (check_busy_i || swap_pending_i));

  // Access sequence. The first access cycle decides every error and performs a write.
  // A read registers its data there and completes in the next cycle, and a COEF_DATA
  // access completes when the coefficient port is done.
  logic first;
  logic coef_start;
  logic read_start;
  logic write_done;
  logic pending_q;
  logic coef_busy_q;
  logic read_error_q;
  logic complete;
  logic write_ok;

  assign first      = request_q && !pending_q;
  assign coef_start = first && hit_coef_data && !error;
  assign read_start = first && !write_q && !coef_start;
  assign write_done = first && write_q && !coef_start;
  assign complete   = rst_ni && (write_done || (pending_q && (!coef_busy_q || coef_done)));
  assign write_ok   = write_done && !error;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      request_q    <= 1'b0;
      pending_q    <= 1'b0;
      coef_busy_q  <= 1'b0;
      read_error_q <= 1'b0;
    end else begin
      if (capture) begin
        request_q <= 1'b1;
      end else if (complete) begin
        request_q <= 1'b0;
      end
      if (complete) begin
        pending_q   <= 1'b0;
        coef_busy_q <= 1'b0;
      end else if (coef_start || read_start) begin
        pending_q   <= 1'b1;
        coef_busy_q <= coef_start;
      end
      if (read_start) begin
        read_error_q <= error;
      end else if (coef_start) begin
        read_error_q <= 1'b0;
      end
    end
  end

  // The event bit follows the log level and is not stored
  always_comb begin
    irq_pending = '0;
    irq_pending[IrqW-1:IrqFault] = irq_flags_q;
    irq_pending[IrqEvent] = !event_empty_i;
  end

  // Binaural registers
  logic [31:0] bin_read_value;
  logic [IrqTimedDone:IrqBinChange] bin_irq_set;

  blw_bin_regs u_bin_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .addr_i           (addr_q),
      .wdata_i          (wdata_q),
      .write_i          (write_q),
      .write_ok_i       (write_ok),
      .read_ok_i        (read_start && !error),
      .hit_o            (hit_bin),
      .read_only_o      (bin_read_only),
      .error_o          (bin_error),
      .read_value_o     (bin_read_value),
      .irq_set_o        (bin_irq_set),
      .arm_o            (timed_arm_o),
      .commit_slot_o    (timed_slot_o),
      .cancel_o         (timed_cancel_o),
      .timed_pending_i  (timed_pending_i),
      .timed_late_i     (timed_late_i),
      .timed_cancelled_i(timed_cancelled_i),
      .timed_done_i     (timed_done_i),
      .bin              (bin)
  );

  // Acoustic registers and the receiver mute
  logic [31:0] ac_read_value;
  logic ac_fault_irq;
  logic ac_event_irq;

  blw_ac_regs u_ac_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .addr_i          (addr_q),
      .wdata_i         (wdata_q),
      .write_ok_i      (write_ok),
      .read_ok_i       (read_start && !error),
      .hit_o           (hit_ac),
      .read_only_o     (ac_read_only),
      .read_value_o    (ac_read_value),
      .fault_irq_o     (ac_fault_irq),
      .event_irq_o     (ac_event_irq),
      .map_valid_i     (map_valid_i),
      .ac_enable_i     (ac_enable_i),
      .run_i           (run_q),
      .map_crc_fault_i (fault_status_i[FaultMapCrc]),
      .watchdog_fault_i(fault_status_i[FaultWatchdog]),
      .dp_rst_ni       (dp_rst_nq),
      .path_valid_i    (path_valid_i),
      .path_error_i    (path_error_i),
      .ac_ctrl         (ac_ctrl)
  );

  // Read mux, sampled in the first access cycle
  logic [31:0] read_value;

  always_comb begin
    read_value = '0;
    if (hit_id) read_value = BlockId;
    if (hit_ctrl)
      read_value = {27'd0, wdog_enable_q, imp_auto_q, soft_reset_busy, host_mute_q, run_q};
    if (hit_status) begin
      read_value = {
        22'd0,
        check_busy_i,
        playout_bank_i,
        compute_bank_i,
        release_armed_i,
        link_cmd_waiting_i,
        init_busy_i,
        link_locked_i,
        muted_i,
        swap_pending_i,
        map_valid_i
      };
    end
    if (hit_irq_status) read_value = 32'(irq_pending);
    if (hit_irq_enable) read_value = 32'(irq_enable_q);
    if (hit_fault_status) read_value = 32'(fault_status_i);
    if (hit_map_status) begin
      read_value = {
        12'd0,
        map_valid_i,
        swap_pending_i,
        playout_bank_i,
        compute_bank_i,
        last_index_q,
        1'b0,
        last_reason_q,
        last_accepted_q,
        check_busy_i
      };
    end
    if (hit_elec_disable) read_value = 32'(elec_disable_q);
    if (hit_elec_auto) read_value = 32'(elec_auto_q);
    if (hit_wdog_load) read_value = 32'(wdog_load_q);
    if (hit_timestamp) read_value = timestamp_i;
    if (hit_frame_count) read_value = frame_count_i;
    if (hit_coef_addr) read_value = {coef_auto, 19'd0, coef_addr};
    if (hit_stream0) read_value = stream_sel_q[15:0];
    if (hit_stream1) read_value = 32'(stream_sel_q[NumChannels-1:16]);
    if (hit_event_count) read_value = {event_dropped_i, 10'd0, event_level_i};
    if (hit_event_time) read_value = event_time_i;
    if (hit_event_data) read_value = event_head_i;
    for (int f = 0; f < NumFaults; f++) begin
      if (hit_fault_time && (addr_q[4:2] == 3'(f))) read_value = fault_time_i[f];
    end
    if (hit_link_status) begin
      read_value = {16'd0, link_valid_frames_i, link_cmd_seq_i, 2'd0, link_state_i};
    end
    if (hit_cmd_status) begin
      read_value = {
        20'd0,
        link_cmd_seq_i,
        1'b0,
        link_cmd_failed_i,
        link_cmd_done_i,
        link_cmd_waiting_i,
        1'b0,
        link_queue_level_i[2:0]
      };
    end
    if (hit_scrub_ctrl) read_value = {scrub_gap_q, 15'd0, scrub_enable_q};
    if (hit_scrub_status) read_value = {scrub_sweeps_i, scrub_corrected_i};
    for (int e = 0; e < NumElectrodes; e++) begin
      if (hit_impedance && (addr_q[7:2] == 6'(e))) read_value = 32'(impedance_q[e]);
    end
    if (hit_staging) read_value = staging_rdata_i;
    if (hit_active) read_value = active_rdata_i;
    if (hit_bin) read_value = bin_read_value;
    if (hit_ac) read_value = ac_read_value;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (read_start) begin
      rdata_q <= error ? '0 : read_value;
    end else if (coef_rvalid) begin
      rdata_q <= host_rdata_i;
    end
  end

  // Coefficient port
  blw_coef_port u_coef_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (coef_start),
      .write_i         (write_q),
      .wdata_i         (wdata_q),
      .addr_write_i    (write_ok && hit_coef_addr),
      .addr_wdata_i    (wdata_q),
      .idle_o          (coef_idle),
      .done_o          (coef_done),
      .rvalid_o        (coef_rvalid),
      .addr_o          (coef_addr),
      .auto_increment_o(coef_auto),
      .host_req_o      (host_req_o),
      .host_gnt_i      (host_gnt_i),
      .host_we_o       (host_we_o),
      .host_addr_o     (host_addr_o),
      .host_wdata_o    (host_wdata_o),
      .host_rvalid_i   (host_rvalid_i)
  );

  // Register writes
  logic [IrqW-1:0] irq_set;
  logic report_in_range;
  logic report_already_disabled;
  logic report_out_of_range;
  logic report_disables;

  assign report_in_range = report_electrode_i < ElecW'(NumElectrodes);

  always_comb begin
    report_already_disabled = 1'b0;
    for (int e = 0; e < NumElectrodes; e++) begin
      if (report_electrode_i == ElecW'(e)) report_already_disabled = elec_auto_q[e];
    end
  end
  assign report_out_of_range = (16'(report_impedance_i) < imp_low_i) ||
      (16'(report_impedance_i) > imp_high_i);
  assign report_disables = report_valid_i && report_in_range && imp_auto_q && map_valid_i &&
      report_out_of_range;

  always_comb begin
    irq_set = '0;
    irq_set[IrqFault] = fault_pulse_i;
    irq_set[IrqMapDone] = verdict_i;
    irq_set[IrqWdog] = wdog_first_i;
    irq_set[IrqCmdDone] = link_cmd_end_i;
    irq_set[IrqLinkChange] = (link_state_i != link_state_q);
    irq_set[IrqImpReport] = report_valid_i && report_in_range;
    irq_set[IrqTimedDone:IrqBinChange] = bin_irq_set;
    irq_set[IrqAcFault] = ac_fault_irq;
    irq_set[IrqAcEvent] = ac_event_irq;
  end

  // Link and command state are taken over in reset, so leaving reset raises no interrupt
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q           <= 1'b0;
      host_mute_q     <= 1'b0;
      imp_auto_q      <= 1'b0;
      wdog_enable_q   <= 1'b0;
      soft_count_q    <= '0;
      dp_rst_nq       <= 1'b1;
      irq_flags_q     <= '0;
      irq_enable_q    <= '0;
      irq_q           <= 1'b0;
      elec_disable_q  <= '0;
      elec_auto_q     <= '0;
      wdog_load_q     <= '0;
      stream_sel_q    <= '0;
      scrub_enable_q  <= 1'b0;
      scrub_gap_q     <= '0;
      impedance_q     <= '0;
      last_accepted_q <= 1'b0;
      last_reason_q   <= RejNone;
      last_index_q    <= '0;
      cmd_valid_q     <= 1'b0;
      cmd_opcode_q    <= CmdNop;
      cmd_arg_q       <= '0;
      link_state_q    <= link_state_i;
    end else begin
      link_state_q <= link_state_i;

      // Control bits and the soft datapath reset
      if (write_ok && hit_ctrl) begin
        run_q         <= wdata_q[0];
        host_mute_q   <= wdata_q[1];
        imp_auto_q    <= wdata_q[3];
        wdog_enable_q <= wdata_q[4];
      end
      if (write_ok && hit_ctrl && wdata_q[2]) begin
        soft_count_q <= SoftCountW'(SoftResetCycles);
      end else if (soft_reset_busy && !((soft_count_q == SoftCountW'(1)) && !coef_idle)) begin
        // The last reset cycle waits for a coefficient access to finish
        soft_count_q <= soft_count_q - 1'b1;
      end
      dp_rst_nq <= !((write_ok && hit_ctrl && wdata_q[2]) ||
                     (soft_count_q > SoftCountW'(1)) ||
                     ((soft_count_q == SoftCountW'(1)) && !coef_idle));

      // Interrupts
      for (int b = IrqFault; b < IrqW; b++) begin
        if (irq_set[b]) begin
          irq_flags_q[b] <= 1'b1;
        end else if (write_ok && hit_irq_status && wdata_q[b]) begin
          irq_flags_q[b] <= 1'b0;
        end
      end
      if (write_ok && hit_irq_enable) begin
        irq_enable_q <= wdata_q[IrqW-1:0];
      end
      irq_q <= |(irq_pending & irq_enable_q);

      // Electrodes and impedance reports
      if (write_ok && hit_elec_disable) begin
        elec_disable_q <= wdata_q[NumElectrodes-1:0];
      end
      for (int e = 0; e < NumElectrodes; e++) begin
        if (report_valid_i && report_in_range && (report_electrode_i == ElecW'(e))) begin
          impedance_q[e] <= {1'b1, report_compliance_i, report_impedance_i};
        end
        // Only a report that sets the bit wins over a clear in the same cycle
        if (report_disables && (report_electrode_i == ElecW'(e))) begin
          elec_auto_q[e] <= 1'b1;
        end else if (write_ok && hit_elec_auto && wdata_q[e]) begin
          elec_auto_q[e] <= 1'b0;
        end
      end

      // Watchdog, streams, scrubber
      if (write_ok && hit_wdog_load) begin
        wdog_load_q <= wdata_q[15:0];
      end
      if (write_ok && hit_stream0) begin
        stream_sel_q[15:0] <= wdata_q;
      end
      if (write_ok && hit_stream1) begin
        stream_sel_q[NumChannels-1:16] <= wdata_q[2*(NumChannels-16)-1:0];
      end
      if (write_ok && hit_scrub_ctrl) begin
        scrub_enable_q <= wdata_q[0];
        scrub_gap_q    <= wdata_q[31:16];
      end

      // Map verdicts
      if (verdict_i) begin
        last_accepted_q <= verdict_accepted_i;
        last_reason_q   <= verdict_reason_i;
        last_index_q    <= verdict_index_i;
      end

      // Host commands
      if (cmd_valid_q && cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
      if (write_ok && hit_cmd_push) begin
        cmd_valid_q  <= 1'b1;
        cmd_opcode_q <= cmd_opcode_e'(wdata_q[27:24]);
        cmd_arg_q    <= wdata_q[23:0];
      end
    end
  end

  // Impedance auto-disable events
  logic imp_disable_q;
  logic [ElecW-1:0] imp_disable_elec_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      imp_disable_q      <= 1'b0;
      imp_disable_elec_q <= '0;
    end else begin
      imp_disable_q <= report_disables && !report_already_disabled;
      imp_disable_elec_q <= report_electrode_i;
    end
  end

  // Outputs
  assign prdata_o           = rdata_q;
  assign pready_o           = complete;
  assign pslverr_o          = complete && (pending_q ? read_error_q : error);
  assign irq_o              = irq_q;
  assign map_word_o         = addr_q[MapAddrW+1:2];
  assign run_o              = run_q;
  assign host_mute_o        = host_mute_q;
  assign wdog_enable_o      = wdog_enable_q;
  assign wdog_load_o        = wdog_load_q;
  assign wdog_kick_o        = write_ok && hit_wdog_kick;
  assign fault_clear_o      = (write_ok && hit_fault_clear) ? wdata_q[NumFaults-1:0] : '0;
  assign commit_o           = write_ok && hit_map_commit;
  assign staging_write_o    = write_ok && hit_staging;
  assign staging_wdata_o    = wdata_q;
  assign event_pop_o        = read_start && !error && hit_event_data && !event_empty_i;
  assign elec_disable_o     = elec_disable_q | elec_auto_q;
  assign stream_sel_o       = stream_sel_q;
  assign scrub_enable_o     = scrub_enable_q;
  assign scrub_gap_o        = scrub_gap_q;
  assign dp_rst_no          = dp_rst_nq;
  assign cmd_valid_o        = cmd_valid_q;
  assign cmd_opcode_o       = cmd_opcode_q;
  assign cmd_arg_o          = cmd_arg_q;
  assign imp_disable_o      = imp_disable_q;
  assign imp_disable_elec_o = imp_disable_elec_q;

endmodule
