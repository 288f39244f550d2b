// Event or fault request, held by its source until taken

interface blw_event_if;
  import blw_pkg::*;

  logic                  valid;
  logic                  ready;
  event_t                evt;
  // A new event that found its kind still pending is dropped and counted here
  logic [EventLostW-1:0] lost;

  modport src(output valid, input ready, output evt, output lost);
  modport sink(input valid, output ready, input evt, input lost);
  modport mon(input valid, input ready, input evt, input lost);
endinterface
