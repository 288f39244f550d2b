// Command frame request, supervisor to framer; the handshake marks transmission

interface blw_cmd_if;
  import blw_pkg::*;

  logic      valid;
  logic      ready;
  cmd_body_t cmd;

  modport tx(output valid, input ready, output cmd);
  modport rx(input valid, output ready, input cmd);
endinterface
