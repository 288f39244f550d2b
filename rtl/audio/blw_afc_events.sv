// Event port of the feedback cancellers: one pending place per kind and microphone,
// offered as path faults first, then guard resets, then restarts, mic 0 first

module blw_afc_events
  import blw_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          blk_rst_ni,
    input logic                          fault_i,
    input logic                          fault_mic_i,
    input logic            [AfcMics-1:0] guard_i,
    input logic                          guard_power_i,
    input logic            [AfcMics-1:0] restart_i,
          blw_event_if.src               events
);

  localparam int unsigned Kinds = 3;
  localparam int unsigned Places = Kinds * AfcMics;
  localparam int unsigned ArgW = 2;

  localparam event_code_e PlaceCode[Places] = '{
      EvFaultAcPath,
      EvFaultAcPath,
      EvAcGuardReset,
      EvAcGuardReset,
      EvAcRestart,
      EvAcRestart
  };

  logic [Places-1:0] raise;
  logic [ArgW-1:0] raise_arg[Places];
  logic [Places-1:0] held;
  logic [ArgW-1:0] held_arg[Places];
  logic [Places-1:0] take;
  logic [Places-1:0] lost;
  logic found;
  event_code_e first_code;
  logic [ArgW-1:0] first_arg;

  logic evt_valid_q;
  event_t evt_q;

  // Raises. Path faults and guard resets come from registers that the datapath reset
  // clears, so in reset they can be high in its first cycle only, with a cause found
  // before it. They raise there, as AC_FAULT and AC_COUNTS count them. A restart is formed
  // in the cycle itself and does not take effect in reset, so it stays gated.
  always_comb begin
    for (int unsigned m = 0; m < AfcMics; m++) begin
      raise[m] = fault_i && (fault_mic_i == m[0]);
      raise[AfcMics+m] = guard_i[m];
      raise[2*AfcMics+m] = rst_ni && restart_i[m];
      raise_arg[m] = ArgW'(m);
      raise_arg[AfcMics+m] = {guard_power_i, m[0]};
      raise_arg[2*AfcMics+m] = ArgW'(m);
    end
  end

  for (genvar i = 0; i < Places; i++) begin : g_place
    blw_event_hold #(
        .ArgW  (ArgW),
        .CountW(1)
    ) u_hold (
        .clk_i        (clk_i),
        .rst_ni       (blk_rst_ni),
        .raise_count_i(raise[i]),
        .arg_i        (raise_arg[i]),
        .take_i       (take[i]),
        .held_o       (held[i]),
        .arg_o        (held_arg[i]),
        .lost_o       (lost[i])
    );
  end

  // Highest pending place
  always_comb begin
    found = 1'b0;
    first_code = EvAcRestart;
    first_arg = '0;
    take = '0;
    for (int i = 0; i < Places; i++) begin
      if (held[i] && !found) begin
        found = 1'b1;
        first_code = PlaceCode[i];
        first_arg = held_arg[i];
        take[i] = !evt_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q <= '{code: EvAcRestart, arg: '0};
    end else if (evt_valid_q) begin
      if (events.ready) begin
        evt_valid_q <= 1'b0;
      end
    end else if (found) begin
      evt_valid_q <= 1'b1;
      evt_q <= '{code: first_code, arg: EventArgW'(first_arg)};
    end
  end

  assign events.valid = evt_valid_q;
  assign events.evt   = evt_q;
  assign events.lost  = EventLostW'($countones(lost));

endmodule
