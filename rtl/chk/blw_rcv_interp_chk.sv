// Range and schedule invariants of the receiver interpolator

module blw_rcv_interp_chk
  import blw_pkg::*;
  import blw_rcv_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      clear_i,
    input logic                      slot_tick_i,
    input logic                      rise_en_i,
    input logic                      busy_i,
    input logic signed [RcvCicW-1:0] cic_last_i
);

  localparam logic signed [RcvCicW-1:0] SampleMax = RcvCicW'(2 ** (SampleW - 1) - 1);
  localparam logic signed [RcvCicW-1:0] SampleMin = -RcvCicW'(2 ** (SampleW - 1));

  logic signed [RcvCicW-1:0] cic_rounded;

  assign cic_rounded = (cic_last_i + (RcvCicW'(1) <<< (RcvCicShift - 1))) >>> RcvCicShift;

  // The CIC output fits a sample without saturation
  rcv_cic_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cic_rounded <= SampleMax) && (cic_rounded >= SampleMin));

  // The slot's schedule ends long before the CIC takes its first comb output
  rcv_schedule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_i |-> !rise_en_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) slot_tick_i |=> busy_i);

endmodule

bind blw_rcv_interp blw_rcv_interp_chk u_blw_rcv_interp_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .slot_tick_i(slot_tick_i),
    .rise_en_i  (rise_en_i),
    .busy_i     (step_q != StepIdle),
    .cic_last_i (integ_q[RcvCicOrder-1])
);
