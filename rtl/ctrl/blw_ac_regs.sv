// Acoustic path registers, 0x0D0 to 0x0E8, and the receiver mute.
// The host port hands us its captured request, as it does to the binaural registers.
// The acoustic units set AC_FAULT and AC_COUNTS with their strobes, so a fault whose
// record the event log drops still leaves its bit. The receiver mute is the AND of its
// terms taken through one flop, and all three acoustic units see the same line.

module blw_ac_regs
  import blw_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic               [       11:0] addr_i,
    input  logic               [       31:0] wdata_i,
    input  logic                             write_ok_i,
    input  logic                             read_ok_i,
    output logic                             hit_o,
    output logic                             read_only_o,
    output logic               [       31:0] read_value_o,
    output logic                             fault_irq_o,
    output logic                             event_irq_o,
    input  logic                             map_valid_i,
    input  logic                             ac_enable_i,
    input  logic                             run_i,
    input  logic                             map_crc_fault_i,
    input  logic                             watchdog_fault_i,
    input  logic                             dp_rst_ni,
    input  logic               [AfcMics-1:0] path_valid_i,
    input  logic                             path_error_i,
           blw_ac_ctrl_if.ctrl               ac_ctrl
);

  localparam int unsigned CountW = 16;
  localparam int unsigned TapIndexW = $clog2(FitPathWords);
  localparam int unsigned AutoIncrementBit = 31;
  localparam logic [AcVolW-1:0] VolumeOne = AcVolW'(AcVolOne);

  // AC_CTRL and AC_FAULT bits
  localparam int unsigned CtrlRcvMute = 0;
  localparam int unsigned CtrlAfcFreeze = 1;
  localparam int unsigned CtrlAfcRestart = 2;
  localparam int unsigned FaultMpo = 0;
  localparam int unsigned FaultOverload = 1;
  localparam int unsigned FaultAlignRam = 2;
  localparam int unsigned FaultPath = 3;
  localparam int unsigned NumAcFaults = 4;

  typedef struct packed {
    logic [22:0]        reserved;
    logic               align_init;
    logic [AfcMics-1:0] adapting;
    logic [AfcMics-1:0] path_valid;
    logic               limiting;
    logic               ramping;
    logic               rcv_muted;
    logic               rcv_enabled;
  } ac_status_t;

  // Address decode
  logic hit_ctrl;
  logic hit_volume;
  logic hit_status;
  logic hit_fault;
  logic hit_tap_addr;
  logic hit_tap_data;
  logic hit_counts;

  assign hit_ctrl = (addr_i == RegAcCtrl);
  assign hit_volume = (addr_i == RegAcVolume);
  assign hit_status = (addr_i == RegAcStatus);
  assign hit_fault = (addr_i == RegAcFault);
  assign hit_tap_addr = (addr_i == RegAfcTapAddr);
  assign hit_tap_data = (addr_i == RegAfcTapData);
  assign hit_counts = (addr_i == RegAcCounts);

  assign hit_o = hit_ctrl || hit_volume || hit_status || hit_fault || hit_tap_addr ||
      hit_tap_data || hit_counts;
  assign read_only_o = hit_status || hit_tap_data || hit_counts;

  // Register state
  logic                   rcv_mute_q;
  logic                   afc_freeze_q;
  logic                   afc_restart_q;
  logic [     AcVolW-1:0] volume_q;
  logic [NumAcFaults-1:0] fault_q;
  logic [  TapIndexW-1:0] tap_index_q;
  logic                   tap_auto_q;
  logic [     CountW-1:0] overload_count_q;
  logic [     CountW-1:0] guard_count_q;
  logic                   mute_q;

  logic [NumAcFaults-1:0] fault_set;

  assign fault_set[FaultMpo]      = ac_ctrl.fault_mpo;
  assign fault_set[FaultOverload] = ac_ctrl.fault_overload;
  assign fault_set[FaultAlignRam] = ac_ctrl.fault_align_ram;
  assign fault_set[FaultPath]     = ac_ctrl.fault_path;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rcv_mute_q       <= 1'b0;
      afc_freeze_q     <= 1'b0;
      afc_restart_q    <= 1'b0;
      volume_q         <= '0;
      fault_q          <= '0;
      tap_index_q      <= '0;
      tap_auto_q       <= 1'b0;
      overload_count_q <= '0;
      guard_count_q    <= '0;
    end else begin
      // Control and volume
      if (write_ok_i && hit_ctrl) begin
        rcv_mute_q   <= wdata_i[CtrlRcvMute];
        afc_freeze_q <= wdata_i[CtrlAfcFreeze];
      end
      afc_restart_q <= write_ok_i && hit_ctrl && wdata_i[CtrlAfcRestart];
      if (write_ok_i && hit_volume) begin
        volume_q <= wdata_i[AcVolW-1:0];
      end

      // Sticky faults, a cause wins over a clear
      for (int f = 0; f < NumAcFaults; f++) begin
        if (fault_set[f]) begin
          fault_q[f] <= 1'b1;
        end else if (write_ok_i && hit_fault && wdata_i[f]) begin
          fault_q[f] <= 1'b0;
        end
      end

      // Tap address, stepped by a read of the tap
      if (write_ok_i && hit_tap_addr) begin
        tap_index_q <= wdata_i[TapIndexW-1:0];
        tap_auto_q  <= wdata_i[AutoIncrementBit];
      end else if (read_ok_i && hit_tap_data && tap_auto_q) begin
        tap_index_q <= tap_index_q + 1'b1;
      end

      // Counts
      if (ac_ctrl.overload && (overload_count_q != '1)) begin
        overload_count_q <= overload_count_q + 1'b1;
      end
      if (ac_ctrl.guard_reset && (guard_count_q != '1)) begin
        guard_count_q <= guard_count_q + 1'b1;
      end
    end
  end

  // Receiver mute
  logic play;

  assign play = map_valid_i && ac_enable_i && run_i && !rcv_mute_q && (fault_q == '0) &&
      !map_crc_fault_i && !watchdog_fault_i && dp_rst_ni && !ac_ctrl.align_init;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mute_q <= 1'b1;
    end else begin
      mute_q <= !play;
    end
  end

  // Read values
  ac_status_t status_value;

  always_comb begin
    status_value             = '0;
    status_value.rcv_enabled = ac_ctrl.rcv_enabled;
    status_value.rcv_muted   = map_valid_i && ac_enable_i && mute_q;
    status_value.ramping     = ac_ctrl.ramping;
    status_value.limiting    = ac_ctrl.limiting;
    status_value.path_valid  = path_valid_i;
    status_value.adapting    = ac_ctrl.adapting;
    status_value.align_init  = ac_ctrl.align_init;
  end

  always_comb begin
    read_value_o = '0;
    if (hit_ctrl) read_value_o = 32'({afc_freeze_q, rcv_mute_q});
    if (hit_volume) read_value_o = 32'(volume_q);
    if (hit_status) read_value_o = status_value;
    if (hit_fault) read_value_o = 32'(fault_q);
    if (hit_tap_addr) read_value_o = {tap_auto_q, {(31 - TapIndexW) {1'b0}}, tap_index_q};
    if (hit_tap_data) begin
      read_value_o = {{(32 - AfcTapW) {ac_ctrl.tap_value[AfcTapW-1]}}, ac_ctrl.tap_value};
    end
    if (hit_counts) read_value_o = {guard_count_q, overload_count_q};
  end

  // Interrupt causes
  assign fault_irq_o         = |fault_set;
  assign event_irq_o         = ac_ctrl.guard_reset || path_error_i;

  // To the acoustic units
  assign ac_ctrl.rcv_mute    = mute_q;
  assign ac_ctrl.afc_freeze  = afc_freeze_q;
  assign ac_ctrl.afc_restart = afc_restart_q;
  assign ac_ctrl.volume      = (volume_q > VolumeOne) ? VolumeOne : volume_q;
  assign ac_ctrl.tap_index   = tap_index_q;

endmodule
