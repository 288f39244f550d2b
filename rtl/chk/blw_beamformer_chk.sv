// Beamformer sample handshake, latency and tap state

module blw_beamformer_chk
  import blw_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   front_valid_i,
    input logic   rear_valid_i,
    input logic   idle_i,
    input logic   finish_i,
    input logic   adaptive_i,
    input logic   taps_zero_i,
    input logic   taps_clear_i,
    input logic   update_valid_i,
    input logic   power_equal_i,
    input logic   out_valid_i,
    input logic   evt_valid_i,
    input logic   evt_ready_i,
    input event_t evt_i
);

  localparam int unsigned MaxLatency = 120;

  // The sample streams are taken every time
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_valid_i == rear_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_valid_i |-> idle_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    front_valid_i |=> ##[0:MaxLatency] out_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i |-> $past(finish_i));

  // Taps stay cleared outside adaptive mode
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && finish_i && !adaptive_i |=> taps_zero_i);

  // The last tap write of a sample lands before the guard reads the taps
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(update_valid_i && (finish_i || idle_i)));
  // Output power restarts from the forward power with the taps
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    taps_clear_i |=> taps_zero_i && power_equal_i);

  // Event held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_valid_i && !evt_ready_i |=> evt_valid_i && $stable(
      evt_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_valid_i |-> (evt_i.code == EvBfReset) || (evt_i.code == EvMicsBothOut));

endmodule

bind blw_beamformer blw_beamformer_chk u_blw_beamformer_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .front_valid_i(front.valid),
    .rear_valid_i(rear.valid),
    .idle_i(op_q == OpIdle),
    .finish_i(op_q == OpFinish),
    .adaptive_i(adaptive),
    .taps_zero_i  ({taps_q[0], taps_q[1], taps_q[2], taps_q[3],
                    taps_q[4], taps_q[5], taps_q[6], taps_q[7]} == '0),
    .taps_clear_i(taps_clear),
    .update_valid_i(update_valid_q),
    .power_equal_i(out_power_q == fwd_power_q),
    .out_valid_i(out.valid),
    .evt_valid_i(events.valid),
    .evt_ready_i(events.ready),
    .evt_i(events.evt)
);

bind blw_beamformer blw_event_reset_chk #(
    .Raises    (2),
    .StablePort(1'b1)
) u_blw_event_reset_chk (
    .clk_i     (clk_i),
    .blk_rst_ni(blk_rst_ni),
    .rst_ni    (rst_ni),
    .raise_i   ({both_raise, reset_raise}),
    .lost_i    (events.lost),
    .valid_i   (events.valid),
    .ready_i   (events.ready),
    .evt_i     (events.evt)
);
