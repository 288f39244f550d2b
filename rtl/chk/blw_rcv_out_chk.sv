// Mute, MPO, output and event invariants of the receiver output

module blw_rcv_out_chk
  import blw_pkg::*;
#(
    parameter int unsigned CountW = 16
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      blk_rst_ni,
    input logic                      slot_tick_i,
    input logic                      active_i,
    input logic                      muted_i,
    input logic signed [SampleW-1:0] modulator_input_i,
    input logic                      interp_valid_i,
    input logic signed [SampleW-1:0] interp_data_i,
    input logic        [ AcMpoW-1:0] mpo_i,
    input logic        [ AcMpoW-1:0] mpo_limit_i,
    input logic                      armed_i,
    input logic                      fault_mpo_i,
    input logic                      overload_i,
    input logic                      fault_overload_i,
    input logic        [ CountW-1:0] overload_count_i,
    input logic                      mpo_counted_i,
    input logic                      mpo_raise_i,
    input logic                      fault_overload_counted_i,
    input logic                      fault_overload_raise_i,
    input logic                      overload_counted_i,
    input logic                      overload_raise_i,
    input logic                      event_valid_i,
    input logic                      event_ready_i,
    input event_t                    event_i,
    input logic                      rcv_pdm_i,
    input logic                      rcv_en_i
);

  logic [SampleW-1:0] magnitude;
  logic over_bound;
  logic en_q;
  logic [AcMpoW-1:0] mpo_limit_q;
  logic slot_tick_q;
  logic off_q;
  logic report_due_q;
  logic [1:0] cause_q;
  logic event_held_q;
  event_t event_q;
  logic blk_run_q;
  logic dp_reset_q;
  logic [CountW-1:0] overload_count_q;
  logic [CountW-1:0] overload_count_next;

  assign magnitude  = interp_data_i[SampleW-1] ? SampleW'(-interp_data_i) : SampleW'(interp_data_i);
  assign over_bound = magnitude > {1'b0, mpo_limit_i, AcMpoShift'(0)};

  // Last cycle's view. A sample above the bound is due for a report when the next cycle
  // finds the comparator armed and the bound unchanged.
  always_ff @(posedge clk_i) begin
    en_q             <= rcv_en_i;
    mpo_limit_q      <= mpo_limit_i;
    slot_tick_q      <= slot_tick_i;
    off_q            <= !active_i;
    report_due_q     <= active_i && interp_valid_i && over_bound;
    cause_q          <= {cause_q[0], interp_valid_i && (over_bound || slot_tick_i)};
    event_held_q     <= event_valid_i && !event_ready_i;
    event_q          <= event_i;
    blk_run_q        <= blk_rst_ni;
    dp_reset_q       <= !rst_ni;
    overload_count_q <= overload_count_i;
  end

  assign overload_count_next = (overload_i && overload_count_q != '1) ? overload_count_q + 1'b1
      : overload_count_q;

  // Mute reaches the modulator in one cycle
  rcv_mute_input_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) muted_i |=> modulator_input_i == '0);

  // Both outputs low while off and during reset
  rcv_outputs_reset_a :
  assert property (@(posedge clk_i) !rst_ni |=> !rcv_pdm_i && !rcv_en_i);
  rcv_outputs_off_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active_i |=> !rcv_pdm_i && !rcv_en_i);

  // The driver enable moves on the slot tick, or drops when the path goes off
  rcv_en_rise_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rcv_en_i && !en_q |-> slot_tick_q);
  rcv_en_fall_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rcv_en_i && en_q |-> slot_tick_q || off_q);
  rcv_en_mute_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_tick_i && muted_i |=> !rcv_en_i);

  // The comparator bound never falls below the map's MPO
  rcv_mpo_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_i |-> mpo_limit_i >= mpo_i);

  // Every sample above the bound is reported, unless its slot already reported one, and
  // every report has a sample above the bound behind it (or one that a bound falling
  // at the slot tick left above)
  rcv_mpo_report_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    report_due_q && armed_i && active_i && (mpo_limit_i == mpo_limit_q) |=> fault_mpo_i);
  rcv_mpo_cause_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_mpo_i |-> cause_q[1]);

  // A repeated overload is an overload
  rcv_overload_fault_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_overload_i |-> overload_i);

  // The overload count steps with the overload strobe, as AC_COUNTS does a cycle later,
  // and holds through a datapath reset
  rcv_count_step_a :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
    blk_run_q |-> overload_count_i == overload_count_next);
  rcv_count_reset_a :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
    blk_run_q && dp_reset_q |-> overload_count_i == overload_count_q);

  // Every counted fault and overload is raised in the same cycle, also in the first cycle
  // of a datapath reset
  rcv_raise_mpo_a :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni) mpo_counted_i == mpo_raise_i);
  rcv_raise_fault_overload_a :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
    fault_overload_counted_i == fault_overload_raise_i);
  rcv_raise_overload_a :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
    overload_counted_i == overload_raise_i);

  // Event handshake
  rcv_event_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_held_q |-> event_valid_i && (event_i == event_q));
  rcv_event_code_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_valid_i |-> event_i.code inside {EvAcOverload, EvFaultAcOverload, EvFaultAcMpo});

  // Cover points
  cov_rcv_fault_mpo :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_mpo_i);
  cov_rcv_fault_overload :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_overload_i);
  cov_rcv_overload_alone :
  cover property (@(posedge clk_i) disable iff (!rst_ni) overload_i && !fault_overload_i);
  cov_rcv_mpo_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && mpo_limit_i > mpo_i);
  cov_rcv_unmute :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(muted_i) && active_i);

endmodule

bind blw_rcv_out blw_rcv_out_chk #(
    .CountW(CountW)
) u_blw_rcv_out_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .blk_rst_ni              (blk_rst_ni),
    .slot_tick_i             (tick.slot_tick),
    .active_i                (active),
    .muted_i                 (muted),
    .modulator_input_i       (modulator_input),
    .interp_valid_i          (interp_valid),
    .interp_data_i           (interp_data),
    .mpo_i                   (mpo_q),
    .mpo_limit_i             (mpo_limit),
    .armed_i                 (armed_q),
    .fault_mpo_i             (fault_mpo_q),
    .overload_i              (overload_q),
    .fault_overload_i        (fault_overload_q),
    .overload_count_i        (overload_count_q),
    .mpo_counted_i           (ac_ctrl.fault_mpo),
    .mpo_raise_i             (u_mpo_hold.raise_count_i),
    .fault_overload_counted_i(ac_ctrl.fault_overload),
    .fault_overload_raise_i  (u_fault_overload_hold.raise_count_i),
    .overload_counted_i      (ac_ctrl.overload),
    .overload_raise_i        (u_overload_hold.raise_count_i),
    .event_valid_i           (events.valid),
    .event_ready_i           (events.ready),
    .event_i                 (events.evt),
    .rcv_pdm_i               (rcv_pdm_o),
    .rcv_en_i                (rcv_en_o)
);

bind blw_rcv_out blw_event_reset_chk #(
    .Raises          (3),
    .StablePort      (1'b1),
    .FirstCycleRaises(3'b111)
) u_blw_event_reset_chk (
    .clk_i(clk_i),
    .blk_rst_ni(blk_rst_ni),
    .rst_ni(rst_ni),
    .raise_i({
      u_mpo_hold.raise_count_i, u_fault_overload_hold.raise_count_i, u_overload_hold.raise_count_i
    }),
    .lost_i(events.lost),
    .valid_i(events.valid),
    .ready_i(events.ready),
    .evt_i(events.evt)
);
