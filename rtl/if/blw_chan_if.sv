// Channel stream of per-frame records, valid and ready

interface blw_chan_if #(
    parameter type payload_t = logic
);
  import blw_pkg::*;

  logic             valid;
  logic             ready;
  logic [ChanW-1:0] chan;
  logic             last;
  payload_t         data;

  modport tx(output valid, input ready, output chan, output last, output data);
  modport rx(input valid, output ready, input chan, input last, input data);
  modport mon(input valid, input ready, input chan, input last, input data);
endinterface
