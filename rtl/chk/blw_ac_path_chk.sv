// Acoustic forward path: clamp bound, mute, fixed latency, RAM clear and events

module blw_ac_path_chk
  import blw_pkg::*;
  import blw_ac_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      blk_rst_ni,
    input logic                      beam_valid_i,
    input logic                      out_valid_i,
    input logic signed [SampleW-1:0] out_data_i,
    input logic        [SampleW-1:0] clamp_i,
    input logic        [ AcMpoW-1:0] mpo_i,
    input logic                      mute_i,
    input logic                      ram_req_i,
    input logic                      ram_we_i,
    input logic                      align_init_i,
    input logic                      xover_start_i,
    input logic                      xover_busy_i,
    input logic                      shift_start_i,
    input logic                      shift_busy_i,
    input logic                      shift_on_i,
    input logic                      limiting_i,
    input logic                      ramping_i,
    input logic                      fault_i,
    input logic                      fault_counted_i,
    input logic                      fault_raise_i,
    input logic                      single_i,
    input logic                      event_valid_i,
    input logic                      event_ready_i,
    input event_t                    event_i
);

  localparam int unsigned Latency = 179;
  localparam int unsigned MuteWindow = 20;
  localparam int unsigned SinceW = $clog2(Latency + 2);
  localparam int unsigned MuteRunW = $clog2(MuteWindow + 1);
  localparam int unsigned BoundW = 2 * AcMpoW;

  logic [ SampleW-1:0] magnitude;
  logic [  SinceW-1:0] since_beam_q;
  logic [MuteRunW-1:0] mute_run_q;

  // Counters stand in for deep $past terms, which the simulator keeps as long shift chains.
  // Both start saturated, so nothing after reset looks like an old beam sample or mute.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_beam_q <= '1;
    end else if (beam_valid_i) begin
      since_beam_q <= SinceW'(1);
    end else if (since_beam_q != '1) begin
      since_beam_q <= since_beam_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mute_run_q <= MuteRunW'(MuteWindow);
    end else if (!mute_i) begin
      mute_run_q <= '0;
    end else if (mute_run_q != MuteRunW'(MuteWindow)) begin
      mute_run_q <= mute_run_q + 1'b1;
    end
  end

  assign magnitude = out_data_i[SampleW-1] ? SampleW'(-out_data_i) : SampleW'(out_data_i);

  // Clamp level of the sample in the path, from its own MPO. Only one sample is in the
  // path at a time, so the MPO taken with the last beam sample belongs to the output.
  logic [AcMpoW-1:0] sample_mpo_q;
  logic [BoundW-1:0] bound;
  logic [BoundW-1:0] mpo_level;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sample_mpo_q <= '0;
    end else if (beam_valid_i) begin
      sample_mpo_q <= mpo_i;
    end
  end

  assign bound     = (BoundW'(sample_mpo_q) * BoundW'(AcClampScale)) >> AcClampShift;
  assign mpo_level = BoundW'(sample_mpo_q) << AcMpoShift;

  // Output bound and mute
  a_clamp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i |-> BoundW'(magnitude) <= bound)
  else $error("%m: receiver sample %0d above the clamp level %0d", out_data_i, bound);

  a_clamp_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i |-> BoundW'(clamp_i) == bound)
  else $error("%m: clamp level %0d, the MPO %0d gives %0d", clamp_i, sample_mpo_q, bound);

  a_within_mpo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i |-> BoundW'(magnitude) <= mpo_level)
  else $error("%m: receiver sample %0d above the MPO level %0d", out_data_i, mpo_level);

  a_muted_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i && $past(
      mute_i
  ) |-> out_data_i == '0)
  else $error("%m: receiver sample %0d while muted", out_data_i);

  // One receiver sample per beam sample, a fixed latency later, one sample in the path
  a_one_in_path :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beam_valid_i |=> !beam_valid_i [* Latency])
  else $error("%m: beam sample while the previous one is still in the path");

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beam_valid_i |-> ##Latency out_valid_i)
  else $error("%m: no receiver sample %0d cycles after a beam sample", Latency);

  a_no_extra :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_i |-> since_beam_q == SinceW'(Latency))
  else $error("%m: receiver sample without a beam sample");

  // Sequenced stages start only when idle
  a_xover_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xover_start_i |-> !xover_busy_i)
  else $error("%m: crossover sample while the previous one is running");

  a_shift_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_start_i |-> !shift_busy_i)
  else $error("%m: shift sample while the previous one is running");

  // The RAM is read only after it was cleared
  a_read_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_req_i && !ram_we_i |-> !align_init_i)
  else $error("%m: alignment RAM read while it is being cleared");

  // Events stay until taken, and a double error always raises one. The port reads the
  // places directly, so a double error replaces a waiting correction on the port.
  a_event_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_valid_i && !event_ready_i |=> event_valid_i)
  else $error("%m: event withdrawn before it was taken");

  a_event_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_valid_i && !event_ready_i |=> $stable(
      event_i
  ) || ($past(
      fault_i
  ) && $past(
      event_i.code
  ) == EvRamCorrected && event_i.code == EvFaultAcRam))
  else $error("%m: event changed before it was taken, not to a new double error");

  a_fault_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_i |=> event_valid_i)
  else $error("%m: alignment RAM double error without an event");

  // Every counted double error is raised in the same cycle, also in the first cycle of a
  // datapath reset
  a_fault_raise :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni) fault_counted_i == fault_raise_i)
  else $error("%m: AC_FAULT strobe and fault raise differ");

  // Cover points
  cov_ac_clamp_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_i && !mute_i && clamp_i != '0 && magnitude == clamp_i);
  cov_ac_limiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i && limiting_i);
  cov_ac_ramp_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(ramping_i) && !mute_i);
  cov_ac_mute_in_path :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_i && mute_run_q != '0 && mute_run_q < MuteRunW'(MuteWindow));
  cov_ac_shift_on :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i && shift_on_i);
  cov_ac_ram_single :
  cover property (@(posedge clk_i) disable iff (!rst_ni) single_i);
  cov_ac_ram_double :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_i);
  cov_ac_sample_after_reset :
  cover property (@(posedge clk_i) $rose(rst_ni) ##0 beam_valid_i);

endmodule

bind blw_ac_path blw_ac_path_chk u_blw_ac_path_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .blk_rst_ni     (blk_rst_ni),
    .beam_valid_i   (beam.valid),
    .out_valid_i    (rcv_sample.valid),
    .out_data_i     (rcv_sample.data),
    .clamp_i        (clamp_level),
    .mpo_i          (map.fields.ac.mpo),
    .mute_i         (ac_ctrl.rcv_mute),
    .ram_req_i      (u_align.ram_req),
    .ram_we_i       (u_align.ram_we),
    .align_init_i   (align_init),
    .xover_start_i  (aligned_valid),
    .xover_busy_i   (u_xover.busy_q),
    .shift_start_i  (gained_valid),
    .shift_busy_i   (u_shift.busy_q),
    .shift_on_i     (shift_hz_q != '0),
    .limiting_i     (limiting),
    .ramping_i      (ramping),
    .fault_i        (align_double),
    .fault_counted_i(ac_ctrl.fault_align_ram),
    .fault_raise_i  (u_fault_hold.raise_count_i != '0),
    .single_i       (align_single),
    .event_valid_i  (events.valid),
    .event_ready_i  (events.ready),
    .event_i        (events.evt)
);

bind blw_ac_path blw_event_reset_chk #(
    .Raises          (2),
    .StablePort      (1'b0),
    .FirstCycleRaises(2'b11)
) u_blw_event_reset_chk (
    .clk_i     (clk_i),
    .blk_rst_ni(blk_rst_ni),
    .rst_ni    (rst_ni),
    .raise_i   ({u_fault_hold.raise_count_i != '0, u_fix_hold.raise_count_i != '0}),
    .lost_i    (events.lost),
    .valid_i   (events.valid),
    .ready_i   (events.ready),
    .evt_i     (events.evt)
);
