// Event or fault request, held by its source until taken

interface blw_event_if;
  import blw_pkg::*;

  logic   valid;
  logic   ready;
  event_t evt;

  modport src(output valid, input ready, output evt);
  modport sink(input valid, output ready, input evt);
  modport mon(input valid, input ready, input evt);
endinterface
