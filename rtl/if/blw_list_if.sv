// Pulse list from the selector to the scheduler

interface blw_list_if;
  import blw_pkg::*;

  logic                   valid;
  logic                   ready;
  pulse_t                 pulse;
  logic                   done;
  logic [FrameSlotsW-1:0] count;

  modport tx(output valid, input ready, output pulse, output done, output count);
  modport rx(input valid, output ready, input pulse, input done, input count);
  modport mon(input valid, input ready, input pulse, input done, input count);
endinterface
