// Feedback canceller stream timing, sequence schedule, loads and events

module blw_afc_chk
  import blw_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       blk_rst_ni,
    input logic                       front_valid_i,
    input logic                       rear_valid_i,
    input logic signed [ SampleW-1:0] front_i,
    input logic signed [ SampleW-1:0] rear_i,
    input logic                       active_i,
    input logic                       front_out_valid_i,
    input logic                       rear_out_valid_i,
    input logic signed [ SampleW-1:0] front_out_i,
    input logic signed [ SampleW-1:0] rear_out_i,
    input logic                       reference_valid_i,
    input logic                       idle_i,
    input logic                       start_i,
    input logic                       push_i,
    input logic                       finish_i,
    input logic                       issue_valid_i,
    input logic                       prod_valid_i,
    input logic                       rcv_mute_i,
    input logic                       freeze_i,
    input logic        [ AfcMics-1:0] update_i,
    input logic                       update_valid_i,
    input logic                       update_mic_i,
    input logic        [ AfcMics-1:0] apply_i,
    input logic        [ AfcMics-1:0] guard_reset_i,
    input logic                       guard_counted_i,
    input logic        [ AfcMics-1:0] guard_raise_i,
    input logic                       fault_counted_i,
    input logic        [ AfcMics-1:0] fault_raise_i,
    input logic                       req_valid_i,
    input logic                       req_ready_i,
    input logic        [AfcTapIdxW:0] req_index_i,
    input logic                       rsp_valid_i,
    input logic                       evt_valid_i,
    input logic                       evt_ready_i,
    input event_t                     evt_i
);

  localparam int unsigned OutstandingW = AfcTapIdxW + 2;

  logic [OutstandingW-1:0] outstanding_q;

  // Output one cycle after input, in every mode
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_out_valid_i == $past(
      front_valid_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rear_out_valid_i == $past(rear_valid_i));

  // Pass-through while the acoustic path is off
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    front_valid_i && !active_i |=> front_out_i == $past(
      front_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rear_valid_i && !active_i |=> rear_out_i == $past(
      rear_i
  ));

  // Samples and references meet an idle sequencer, so the schedule ends in time
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_valid_i |-> idle_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rear_valid_i |-> idle_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) reference_valid_i |-> idle_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_i |-> !issue_valid_i && !prod_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_i |-> !issue_valid_i && !prod_valid_i);

  // No adaptation while muted or frozen
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && (rcv_mute_i || freeze_i) |=> update_i == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_valid_i |-> update_i[update_mic_i]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_valid_i |-> !idle_i);

  // Loads apply at a start, one guard reset at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_i != '0 |-> start_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(guard_reset_i[0] && guard_reset_i[1]));

  // Every counted guard reset and path fault is raised in the same cycle, also in the
  // first cycle of a datapath reset
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      guard_counted_i == (guard_raise_i != '0));
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      fault_counted_i == (fault_raise_i != '0));

  // Fit port request held until taken, responses never ahead of requests
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_ready_i |=> req_valid_i && $stable(
      req_index_i
  ));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(req_valid_i && req_ready_i)
          - OutstandingW'(rsp_valid_i);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i |-> outstanding_q != '0 || (req_valid_i && req_ready_i));

  // Event held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_valid_i && !evt_ready_i |=> evt_valid_i && $stable(
      evt_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_valid_i |-> (evt_i.code == EvFaultAcPath) || (evt_i.code == EvAcGuardReset)
        || (evt_i.code == EvAcRestart));

endmodule

bind blw_afc blw_afc_chk u_blw_afc_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .blk_rst_ni(blk_rst_ni),
    .front_valid_i(front.valid),
    .rear_valid_i(rear.valid),
    .front_i(front.data),
    .rear_i(rear.data),
    .active_i(mic_active),
    .front_out_valid_i(front_out.valid),
    .rear_out_valid_i(rear_out.valid),
    .front_out_i(front_out.data),
    .rear_out_i(rear_out.data),
    .reference_valid_i(reference.valid),
    .idle_i(op_q == OpIdle),
    .start_i(op_q == OpStart),
    .push_i(op_q == OpPush),
    .finish_i(op_q == OpFinish),
    .issue_valid_i(u_mac.issue_valid_q),
    .prod_valid_i(prod_valid),
    .rcv_mute_i(ac_ctrl.rcv_mute),
    .freeze_i(ac_ctrl.afc_freeze),
    .update_i(update_q),
    .update_valid_i(update_valid_q),
    .update_mic_i(update_mic_q),
    .apply_i(apply),
    .guard_reset_i(guard_reset),
    .guard_counted_i(ac_ctrl.guard_reset),
    .guard_raise_i(u_events.raise[2*AfcMics-1:AfcMics]),
    .fault_counted_i(ac_ctrl.fault_path),
    .fault_raise_i(u_events.raise[AfcMics-1:0]),
    .req_valid_i(fit.req_valid),
    .req_ready_i(fit.req_ready),
    .req_index_i(fit.req_index),
    .rsp_valid_i(fit.rsp_valid),
    .evt_valid_i(events.valid),
    .evt_ready_i(events.ready),
    .evt_i(events.evt)
);

bind blw_afc_events blw_event_reset_chk #(
    .Raises          (6),
    .StablePort      (1'b1),
    .FirstCycleRaises(6'b001111)
) u_blw_event_reset_chk (
    .clk_i     (clk_i),
    .blk_rst_ni(blk_rst_ni),
    .rst_ni    (rst_ni),
    .raise_i   (raise),
    .lost_i    (events.lost),
    .valid_i   (events.valid),
    .ready_i   (events.ready),
    .evt_i     (events.evt)
);
