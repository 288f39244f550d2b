// Assertions on blw_chan_select

module blw_chan_select_chk
  import blw_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             in_valid_i,
    input logic                             in_ready_i,
    input logic         [        ChanW-1:0] in_chan_i,
    input logic                             in_last_i,
    input loud_result_t                     in_data_i,
    input logic                             list_valid_i,
    input logic                             list_ready_i,
    input pulse_t                           list_pulse_i,
    input logic                             list_done_i,
    input logic         [  FrameSlotsW-1:0] list_count_i,
    input map_fields_t                      map_fields_i,
    input logic         [NumElectrodes-1:0] elec_disable_i,
    input logic                             qualify_i
);

  logic                     list_fire;
  logic                     done_fire;
  logic [NumElectrodes-1:0] used_q;
  logic [  NumChannels-1:0] chan_used_q;
  logic [  FrameSlotsW-1:0] entries_q;
  logic                     any_q;
  logic [        ChanW-1:0] last_slot_q;
  logic [NumElectrodes-1:0] disable_q;

  // The run-time mask may change after the candidates are marked. The scheduler checks
  // it again at issue, so the list is held to the mask of the marking cycle.
  always_ff @(posedge clk_i) begin
    if (qualify_i) begin
      disable_q <= elec_disable_i;
    end
  end

  assign list_fire = list_valid_i && list_ready_i;
  assign done_fire = list_done_i && list_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      used_q <= '0;
      chan_used_q <= '0;
      entries_q <= '0;
      any_q <= 1'b0;
      last_slot_q <= '0;
    end else begin
      if (done_fire) begin
        used_q <= '0;
        chan_used_q <= '0;
        entries_q <= '0;
        any_q <= 1'b0;
      end else if (list_fire) begin
        if (list_pulse_i.electrode < ElecW'(NumElectrodes)) begin
          used_q[list_pulse_i.electrode] <= 1'b1;
        end
        if (list_pulse_i.chan < ChanW'(NumChannels)) begin
          chan_used_q[list_pulse_i.chan] <= 1'b1;
        end
        entries_q <= entries_q + 1'b1;
        any_q <= 1'b1;
        last_slot_q <= list_pulse_i.slot;
      end
    end
  end

  // Channel stream
  blw_chan_stream_chk #(
      .DataT(loud_result_t),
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

  // Handshakes
  a_list_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_valid_i && !list_ready_i |=> list_valid_i && $stable(
      list_pulse_i
  ))
  else $error("%m: pulse changed or dropped while stalled");

  a_done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_done_i && !list_ready_i |=> list_done_i && $stable(
      list_count_i
  ))
  else $error("%m: done changed or dropped while stalled");

  a_done_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_done_i |-> !list_valid_i)
  else $error("%m: done together with a pulse");

  // Pulse list rules
  a_electrode_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_valid_i |-> list_pulse_i.electrode < ElecW'(NumElectrodes) && !used_q[list_pulse_i.electrode])
  else $error("%m: electrode %0d twice in one list", list_pulse_i.electrode);

  a_channel_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_valid_i |-> list_pulse_i.chan < ChanW'(NumChannels) && !chan_used_q[list_pulse_i.chan])
  else $error("%m: channel %0d twice in one list", list_pulse_i.chan);

  a_electrode_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_valid_i |-> map_fields_i.elec[list_pulse_i.electrode].enable &&
      !disable_q[list_pulse_i.electrode] && map_fields_i.chan[list_pulse_i.chan].enable)
  else $error("%m: pulse on disabled electrode %0d", list_pulse_i.electrode);

  a_electrode_of_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_valid_i |-> list_pulse_i.electrode == map_fields_i.chan[list_pulse_i.chan].electrode)
  else $error("%m: pulse electrode is not its channel's electrode");

  a_level_below_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_valid_i |-> list_pulse_i.level <= map_fields_i.elec[list_pulse_i.electrode].c_level)
  else $error("%m: level above C on electrode %0d", list_pulse_i.electrode);

  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_valid_i && any_q |-> list_pulse_i.slot > last_slot_q)
  else $error("%m: slots out of order");

  a_slot_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_valid_i && map_fields_i.strategy == StratNofM |->
      FrameSlotsW'(list_pulse_i.slot) == entries_q)
  else $error("%m: n-of-m pulse not packed into the first slots");

  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_done_i |-> list_count_i == entries_q)
  else $error("%m: count %0d after %0d entries", list_count_i, entries_q);

  a_count_at_most_n :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_done_i && map_fields_i.strategy == StratNofM |->
      list_count_i <= FrameSlotsW'(map_fields_i.n_select))
  else $error("%m: %0d pulses above n = %0d", list_count_i, map_fields_i.n_select);

endmodule

bind blw_chan_select blw_chan_select_chk u_chan_select_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .in_valid_i    (in.valid),
    .in_ready_i    (in.ready),
    .in_chan_i     (in.chan),
    .in_last_i     (in.last),
    .in_data_i     (in.data),
    .list_valid_i  (list.valid),
    .list_ready_i  (list.ready),
    .list_pulse_i  (list.pulse),
    .list_done_i   (list.done),
    .list_count_i  (list.count),
    .map_fields_i  (map.fields),
    .elec_disable_i(map.elec_disable),
    .qualify_i     (state_q == Qualify)
);
