// Assertions on blw_loudness

module blw_loudness_chk
  import blw_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      in_valid_i,
    input logic                      in_ready_i,
    input logic         [ ChanW-1:0] in_chan_i,
    input logic                      in_last_i,
    input nr_result_t                in_data_i,
    input logic                      out_valid_i,
    input logic                      out_ready_i,
    input logic         [ ChanW-1:0] out_chan_i,
    input logic                      out_last_i,
    input loud_result_t              out_data_i,
    input logic                      fault_valid_i,
    input logic                      fault_ready_i,
    input event_t                    fault_evt_i,
    input map_fields_t               map_fields_i,
    input map_derived_t              map_derived_i,
    input logic                      compare_i,
    input logic         [ ElecW-1:0] a_electrode_i,
    input logic         [LevelW-1:0] a_level_i,
    input logic         [ ElecW-1:0] b_electrode_i,
    input logic         [LevelW-1:0] b_level_i,
    input logic                      a_valid_i,
    input logic                      b_start_i,
    input logic                      b_busy_i,
    input logic                      b_done_i
);

  // The filterbank delivers a channel every 64 cycles, so path B must answer
  // within that many to keep pace.
  localparam int unsigned BudgetCycles = 64;

  // A testbench that forces one path sets this to expect a mismatch.
  bit   allow_mismatch = 1'b0;

  logic in_fire;
  logic differ;

  assign in_fire = in_valid_i && in_ready_i;
  assign differ  = (a_electrode_i != b_electrode_i) || (a_level_i != b_level_i);

  // Channel streams
  blw_chan_stream_chk #(
      .DataT(nr_result_t),
      .Label("input")
  ) u_in_stream_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_i),
      .ready_i(in_ready_i),
      .chan_i (in_chan_i),
      .last_i (in_last_i),
      .data_i (in_data_i)
  );

  blw_chan_stream_chk #(
      .DataT(loud_result_t),
      .Label("output")
  ) u_out_stream_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(out_valid_i),
      .ready_i(out_ready_i),
      .chan_i (out_chan_i),
      .last_i (out_last_i),
      .data_i (out_data_i)
  );

  // Handshakes
  a_fault_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_valid_i && !fault_ready_i |=> fault_valid_i && $stable(
      fault_evt_i
  ))
  else $error("%m: fault event changed or dropped while pending");

  a_fault_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_valid_i |-> fault_evt_i.code == EvFaultLoudness && fault_evt_i.arg < EventArgW'(NumChannels))
  else $error("%m: fault event with a wrong code or channel");

  // Two paths
  a_paths_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni || allow_mismatch) compare_i |-> !differ)
  else
    $error(
        "%m: path A (%0d, %0d) and path B (%0d, %0d) disagree",
        a_electrode_i,
        a_level_i,
        b_electrode_i,
        b_level_i
    );

  a_mismatch_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      compare_i |=> out_valid_i && out_data_i.mismatch == $past(
      differ
  ))
  else $error("%m: mismatch bit does not follow the comparison");

  a_mismatch_raises :
  assert property (@(posedge clk_i) disable iff (!rst_ni) compare_i && differ |=> fault_valid_i)
  else $error("%m: mismatch without a fault event");

  a_path_b_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_start_i |-> ##[1:BudgetCycles] b_done_i)
  else $error("%m: path B took longer than %0d cycles", BudgetCycles);

  a_path_b_idle_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_start_i |-> !b_busy_i)
  else $error("%m: path B started while busy");

  a_one_answer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_fire |=> !a_valid_i [* 8] ##1 a_valid_i)
  else $error("%m: path A answer not nine cycles after the start");

  // Safety limits of the output level
  a_level_below_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_i && out_data_i.electrode < ElecW'(NumElectrodes) |->
      out_data_i.level <= map_fields_i.elec[out_data_i.electrode].c_level &&
      out_data_i.level <= map_derived_i.charge_level[out_data_i.electrode])
  else
    $error(
        "%m: level %0d above C or the charge level of electrode %0d",
        out_data_i.level,
        out_data_i.electrode
    );

endmodule

bind blw_loudness blw_loudness_chk u_loudness_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_valid_i   (in.valid),
    .in_ready_i   (in.ready),
    .in_chan_i    (in.chan),
    .in_last_i    (in.last),
    .in_data_i    (in.data),
    .out_valid_i  (out.valid),
    .out_ready_i  (out.ready),
    .out_chan_i   (out.chan),
    .out_last_i   (out.last),
    .out_data_i   (out.data),
    .fault_valid_i(fault.valid),
    .fault_ready_i(fault.ready),
    .fault_evt_i  (fault.evt),
    .map_fields_i (map.fields),
    .map_derived_i(map.derived),
    .compare_i    (state_q == Busy && both_have),
    .a_electrode_i(a_electrode_q),
    .a_level_i    (a_level_q),
    .b_electrode_i(b_electrode_q),
    .b_level_i    (b_level_q),
    .a_valid_i    (a_valid),
    .b_start_i    (in_fire),
    .b_busy_i     (b_busy),
    .b_done_i     (b_done)
);

bind blw_loudness blw_event_reset_chk #(
    .Raises    (1),
    .StablePort(1'b1)
) u_blw_event_reset_chk (
    .clk_i     (clk_i),
    .blk_rst_ni(blk_rst_ni),
    .rst_ni    (rst_ni),
    .raise_i   (raise),
    .lost_i    (fault.lost),
    .valid_i   (fault.valid),
    .ready_i   (fault.ready),
    .evt_i     (fault.evt)
);
