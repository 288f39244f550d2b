// Binaural registers, 0x0A0 to 0x0C0.
// The host port hands us its captured request, and we give back whether the address
// is ours, whether the write is refused, and the read value. Configuration goes to the
// link on the shared binaural view, and the mailbox write and the read of a delivered
// word act in the access cycle of their transfer.

module blw_bin_regs
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [         11:0] addr_i,
    input  logic [         31:0] wdata_i,
    input  logic                 write_i,
    input  logic                 write_ok_i,
    input  logic                 read_ok_i,
    output logic                 hit_o,
    output logic                 read_only_o,
    output logic                 error_o,
    output logic [         31:0] read_value_o,
    output logic [IrqTimedDone:IrqBinChange] irq_set_o,
    output logic                 arm_o,
    output logic [BinCountW-1:0] commit_slot_o,
    output logic                 cancel_o,
    input  logic                 timed_pending_i,
    input  logic                 timed_late_i,
    input  logic                 timed_cancelled_i,
    input  logic                 timed_done_i,
           blw_bin_if.ctrl       bin
);

  localparam int OffsetMax = int'(BinOffsetMax);

  // Address decode
  logic hit_ctrl;
  logic hit_timing;
  logic hit_status;
  logic hit_shared_count;
  logic hit_mail_tx;
  logic hit_mail_rx;
  logic hit_mail_status;
  logic hit_commit_slot;
  logic hit_commit_ctrl;

  assign hit_ctrl         = (addr_i == RegBinCtrl);
  assign hit_timing       = (addr_i == RegBinTiming);
  assign hit_status       = (addr_i == RegBinStatus);
  assign hit_shared_count = (addr_i == RegBinSharedCount);
  assign hit_mail_tx      = (addr_i == RegBinMailTx);
  assign hit_mail_rx      = (addr_i == RegBinMailRx);
  assign hit_mail_status  = (addr_i == RegBinMailStatus);
  assign hit_commit_slot  = (addr_i == RegBinCommitSlot);
  assign hit_commit_ctrl  = (addr_i == RegBinCommitCtrl);

  assign hit_o = hit_ctrl || hit_timing || hit_status || hit_shared_count || hit_mail_tx ||
      hit_mail_rx || hit_mail_status || hit_commit_slot || hit_commit_ctrl;
  assign read_only_o = hit_status || hit_shared_count || hit_mail_rx || hit_mail_status;

  // Register state
  logic                             enable_q;
  bin_role_e                        role_q;
  logic        [ BinDownSlotsW-1:0] down_slots_q;
  logic        [BinModemDelayW-1:0] modem_delay_q;
  logic signed [    BinOffsetW-1:0] offset_q;
  logic                             arm_q;
  logic        [     BinCountW-1:0] commit_slot_q;
  logic                             mismatch_q;

  // Reserved bits are ignored on write
  /* verilator lint_off UNUSEDSIGNAL */
  bin_ctrl_reg_t   ctrl_wdata;
  bin_timing_reg_t timing_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctrl_wdata   = bin_ctrl_reg_t'(wdata_i);
  assign timing_wdata = bin_timing_reg_t'(wdata_i);

  // Refused writes
  logic timing_error;
  logic ctrl_error;
  logic mail_error;

  assign timing_error = hit_timing && (enable_q ||
      (timing_wdata.modem_delay > BinModemDelayW'(BinModemDelayMax)) ||
      (int'(timing_wdata.offset) > OffsetMax) || (int'(timing_wdata.offset) < -OffsetMax));
  assign ctrl_error = hit_ctrl && enable_q && ctrl_wdata.enable &&
      ((ctrl_wdata.role != role_q) || (ctrl_wdata.down_slots != down_slots_q));
  assign mail_error = hit_mail_tx && (bin.mail_tx_busy || !enable_q);

  assign error_o = write_i && (timing_error || ctrl_error || mail_error);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      role_q        <= BinLeader;
      down_slots_q  <= '0;
      modem_delay_q <= '0;
      offset_q      <= '0;
      arm_q         <= 1'b0;
      commit_slot_q <= '0;
    end else begin
      if (write_ok_i && hit_ctrl) begin
        enable_q     <= ctrl_wdata.enable;
        role_q       <= ctrl_wdata.role;
        down_slots_q <= ctrl_wdata.down_slots;
      end
      if (write_ok_i && hit_timing) begin
        modem_delay_q <= timing_wdata.modem_delay;
        offset_q      <= timing_wdata.offset;
      end
      if (write_ok_i && hit_commit_slot) begin
        commit_slot_q <= wdata_i;
      end
      if (write_ok_i && hit_commit_ctrl) begin
        arm_q <= wdata_i[0];
      end
    end
  end

  // Interrupt causes
  // A disabled link reports nothing, and its mismatch flag is low then.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mismatch_q <= 1'b0;
    end else begin
      mismatch_q <= bin.role_mismatch;
    end
  end

  always_comb begin
    irq_set_o = '0;
    irq_set_o[IrqBinChange] = bin.state_change ||
        (enable_q && bin.role_mismatch && !mismatch_q);
    irq_set_o[IrqMailRx] = bin.mail_rx_new;
    irq_set_o[IrqMailTxDone] = bin.mail_tx_done;
    irq_set_o[IrqTimedDone] = timed_done_i;
  end

  // Read values
  bin_ctrl_reg_t        ctrl_value;
  bin_timing_reg_t      timing_value;
  bin_status_reg_t      status_value;
  bin_mail_status_reg_t mail_status_value;
  bin_commit_ctrl_reg_t commit_ctrl_value;

  always_comb begin
    ctrl_value            = '0;
    ctrl_value.enable     = enable_q;
    ctrl_value.role       = role_q;
    ctrl_value.down_slots = down_slots_q;

    timing_value             = '0;
    timing_value.modem_delay = modem_delay_q;
    timing_value.offset      = offset_q;

    status_value               = '0;
    status_value.state         = bin.state;
    status_value.far_role      = bin.far_role;
    status_value.role_mismatch = bin.role_mismatch;
    status_value.count_valid   = bin.count_valid;
    status_value.agc_linked    = bin.agc_linked;
    status_value.phase_error   = bin.phase_error;

    mail_status_value          = '0;
    mail_status_value.tx_busy  = bin.mail_tx_busy;
    mail_status_value.rx_valid = bin.mail_rx_valid;
    mail_status_value.tx_num   = bin.mail_tx_num;
    mail_status_value.rx_num   = bin.mail_rx_num;
    mail_status_value.lost     = bin.mail_lost;

    commit_ctrl_value           = '0;
    commit_ctrl_value.arm       = arm_q;
    commit_ctrl_value.pending   = timed_pending_i;
    commit_ctrl_value.late      = timed_late_i;
    commit_ctrl_value.cancelled = timed_cancelled_i;
  end

  always_comb begin
    read_value_o = '0;
    if (hit_ctrl) read_value_o = ctrl_value;
    if (hit_timing) read_value_o = timing_value;
    if (hit_status) read_value_o = status_value;
    if (hit_shared_count) read_value_o = bin.shared_count;
    if (hit_mail_rx) read_value_o = bin.mail_rx_word;
    if (hit_mail_status) read_value_o = mail_status_value;
    if (hit_commit_slot) read_value_o = commit_slot_q;
    if (hit_commit_ctrl) read_value_o = commit_ctrl_value;
  end

  // Link configuration and mailbox
  // The write is refused unless the mailbox is idle and enabled, so it is always taken
  // in the access cycle.
  assign bin.enable        = enable_q;
  assign bin.role          = role_q;
  assign bin.down_slots    = down_slots_q;
  assign bin.modem_delay   = modem_delay_q;
  assign bin.offset        = offset_q;
  assign bin.mail_tx_valid = write_ok_i && hit_mail_tx;
  assign bin.mail_tx_word  = wdata_i;
  assign bin.mail_rx_read  = read_ok_i && hit_mail_rx;

  assign arm_o         = arm_q;
  assign commit_slot_o = commit_slot_q;
  assign cancel_o      = write_ok_i && hit_commit_ctrl && wdata_i[1];

endmodule
