// Front-end sample streams and event port

module blw_frontend_chk
  import blw_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    running_i,
    input logic   [SlotPhaseW-1:0] slot_phase_i,
    input logic                    front_hb_valid_i,
    input logic                    rear_hb_valid_i,
    input logic                    front_valid_i,
    input logic                    rear_valid_i,
    input logic                    aux_valid_i,
    input logic                    slip_i,
    input logic                    slip_drop_i,
    input logic                    evt_valid_i,
    input logic                    evt_ready_i,
    input event_t                  evt_i
);

  // One sample per slot on every stream, at the sample phase
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (front_valid_i == rear_valid_i) && (front_valid_i == aux_valid_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    front_valid_i |-> int'(slot_phase_i) == SamplePhase);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(slot_phase_i) == SamplePhase) && running_i |-> front_valid_i);

  // Decimators finish between the last dump and the sample phase
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_hb_valid_i == rear_hb_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    front_hb_valid_i |-> (int'(slot_phase_i) > SampleDumpPhase)
        && (int'(slot_phase_i) < SamplePhase));

  // Resampler slips come three cycles after the read that found them
  assert property (@(posedge clk_i) disable iff (!rst_ni) slip_i |-> $past(aux_valid_i, 3));
  assert property (@(posedge clk_i) disable iff (!rst_ni) slip_drop_i |-> slip_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_valid_i && (evt_i.code == EvI2sSlip) |-> evt_i.arg <= EventArgW'(1));

  // Event held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_valid_i && !evt_ready_i |=> evt_valid_i && $stable(
      evt_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_valid_i |-> (evt_i.code == EvMicFlags) || (evt_i.code == EvI2sSlip));

endmodule

bind blw_frontend blw_frontend_chk u_blw_frontend_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .running_i       (running_q),
    .slot_phase_i    (tick.slot_phase),
    .front_hb_valid_i(front_hb_valid),
    .rear_hb_valid_i (rear_hb_valid),
    .front_valid_i   (front.valid),
    .rear_valid_i    (rear.valid),
    .aux_valid_i     (aux.valid),
    .slip_i          (slip),
    .slip_drop_i     (slip_drop),
    .evt_valid_i     (events.valid),
    .evt_ready_i     (events.ready),
    .evt_i           (events.evt)
);

bind blw_frontend blw_event_reset_chk #(
    .Raises          (2),
    .StablePort      (1'b1),
    .FirstCycleRaises(2'b10)
) u_blw_event_reset_chk (
    .clk_i     (clk_i),
    .blk_rst_ni(blk_rst_ni),
    .rst_ni    (rst_ni),
    .raise_i   ({mic_raise, slip_raise}),
    .lost_i    (events.lost),
    .valid_i   (events.valid),
    .ready_i   (events.ready),
    .evt_i     (events.evt)
);
