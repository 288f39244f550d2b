// Acoustic path control and status, control unit to the acoustic units

interface blw_ac_ctrl_if;
  import blw_pkg::*;

  localparam int unsigned TapIndexW = $clog2(FitPathWords);

  // Control to the acoustic units
  logic                       rcv_mute;
  logic                       afc_freeze;
  logic                       afc_restart;
  logic [AcVolW-1:0]          volume;
  logic [TapIndexW-1:0]       tap_index;

  // Acoustic units to control
  logic                       rcv_enabled;
  logic                       ramping;
  logic                       limiting;
  logic [AfcMics-1:0]         adapting;
  logic                       align_init;
  logic signed [AfcTapW-1:0]  tap_value;
  logic                       fault_mpo;
  logic                       fault_overload;
  logic                       fault_align_ram;
  logic                       fault_path;
  logic                       overload;
  logic                       guard_reset;

  modport ctrl(
      output rcv_mute,
      output afc_freeze,
      output afc_restart,
      output volume,
      output tap_index,
      input rcv_enabled,
      input ramping,
      input limiting,
      input adapting,
      input align_init,
      input tap_value,
      input fault_mpo,
      input fault_overload,
      input fault_align_ram,
      input fault_path,
      input overload,
      input guard_reset
  );

  modport afc(
      input rcv_mute,
      input afc_freeze,
      input afc_restart,
      input tap_index,
      output adapting,
      output tap_value,
      output fault_path,
      output guard_reset
  );

  modport path(
      input rcv_mute,
      input volume,
      output ramping,
      output limiting,
      output align_init,
      output fault_align_ram
  );

  modport rcv(
      input rcv_mute,
      output rcv_enabled,
      output fault_mpo,
      output fault_overload,
      output overload
  );
endinterface
