// Mute, fault and release handshake between control and the playout side

interface blw_mute_if;
  logic mute;
  logic release_armed;
  logic fault_pulse;
  logic release_ok;

  modport ctrl(output mute, output release_armed, output fault_pulse, input release_ok);
  modport play(input mute, input release_armed, input fault_pulse, output release_ok);
endinterface
