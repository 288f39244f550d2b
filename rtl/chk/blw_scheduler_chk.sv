// Bound checker of the pulse scheduler

module blw_scheduler_chk
  import blw_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     slot_tick_i,
    input logic                     playout_tick_i,
    input logic                     compute_tick_i,
    input logic                     slot_valid_i,
    input logic                     slot_stim_i,
    input logic                     slot_first_i,
    input logic   [      ElecW-1:0] slot_electrode_i,
    input logic                     list_valid_i,
    input logic                     list_ready_i,
    input logic                     list_done_i,
    input pulse_t                   list_pulse_i,
    input logic   [FrameSlotsW-1:0] list_count_i,
    input logic                     mute_i,
    input logic                     release_ok_i,
    input logic                     event_valid_i,
    input logic                     event_ready_i,
    input event_t                   event_i
);

  logic [NumElectrodes-1:0] used_q;
  logic [  NumChannels-1:0] written_q;
  logic [  FrameSlotsW-1:0] received_q;
  logic                     done_seen_q;

  // Electrodes of the running frame and positions of the list being filled
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      used_q <= '0;
      written_q <= '0;
      received_q <= '0;
      done_seen_q <= 1'b0;
    end else begin
      if (slot_valid_i) begin
        if (slot_first_i) begin
          used_q <= '0;
        end
        if (slot_stim_i && slot_electrode_i < ElecW'(NumElectrodes)) begin
          used_q[slot_electrode_i] <= 1'b1;
        end
      end
      if (compute_tick_i) begin
        written_q   <= '0;
        received_q  <= '0;
        done_seen_q <= 1'b0;
      end else begin
        if (list_valid_i && list_ready_i && list_pulse_i.slot < ChanW'(NumChannels)) begin
          written_q[list_pulse_i.slot] <= 1'b1;
          received_q <= received_q + 1'b1;
        end
        if (list_done_i && list_ready_i) begin
          done_seen_q <= 1'b1;
        end
      end
    end
  end

  // Slot interface
  slot_on_tick_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_valid_i |-> slot_tick_i);
  slot_every_tick_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_tick_i |-> slot_valid_i);
  stim_with_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_stim_i |-> slot_valid_i);
  first_on_boundary_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_first_i |-> playout_tick_i);
  electrode_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_i && slot_stim_i |-> slot_electrode_i < ElecW'(NumElectrodes));
  electrode_once_per_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_i && slot_stim_i && !slot_first_i |-> !used_q[slot_electrode_i]);

  // Mute
  no_stim_while_muted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mute_i && !release_ok_i |-> !(slot_valid_i && slot_stim_i));
  release_on_boundary_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_ok_i |-> playout_tick_i && mute_i);

  // List handshake
  list_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_valid_i && !list_ready_i |=> list_valid_i && $stable(
      list_pulse_i
  ));
  list_slot_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_valid_i |-> list_pulse_i.slot < ChanW'(NumChannels));
  list_slot_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_valid_i && list_ready_i && !compute_tick_i |-> !written_q[list_pulse_i.slot]);
  list_nothing_after_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_seen_q && !compute_tick_i |-> !list_valid_i && !list_done_i);
  list_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_done_i && list_ready_i && !compute_tick_i |->
      list_count_i == received_q + FrameSlotsW'(list_valid_i));
  list_closed_on_tick_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) compute_tick_i |-> !list_ready_i);

  // Event handshake
  event_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i && !event_ready_i |=> event_valid_i && $stable(
      event_i
  ));

endmodule

bind blw_scheduler blw_scheduler_chk u_scheduler_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .slot_tick_i     (tick.slot_tick),
    .playout_tick_i  (tick.playout_tick),
    .compute_tick_i  (tick.compute_tick),
    .slot_valid_i    (slot.valid),
    .slot_stim_i     (slot.stim),
    .slot_first_i    (slot.first_slot),
    .slot_electrode_i(slot.electrode),
    .list_valid_i    (list.valid),
    .list_ready_i    (list.ready),
    .list_done_i     (list.done),
    .list_pulse_i    (list.pulse),
    .list_count_i    (list.count),
    .mute_i          (mute.mute),
    .release_ok_i    (mute.release_ok),
    .event_valid_i   (events.valid),
    .event_ready_i   (events.ready),
    .event_i         (events.evt)
);

bind blw_scheduler blw_event_reset_chk #(
    .Raises    (1),
    .StablePort(1'b1)
) u_blw_event_reset_chk (
    .clk_i     (clk_i),
    .blk_rst_ni(blk_rst_ni),
    .rst_ni    (rst_ni),
    .raise_i   (event_count != 0),
    .lost_i    (events.lost),
    .valid_i   (events.valid),
    .ready_i   (events.ready),
    .evt_i     (events.evt)
);
