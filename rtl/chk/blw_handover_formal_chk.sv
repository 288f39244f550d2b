// List handover at the playout boundary and the overrun rule of the pulse scheduler

module blw_handover_formal_chk
  import blw_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     slot_tick_i,
    input logic                     compute_tick_i,
    input logic                     playout_tick_i,
    input logic                     list_valid_i,
    input logic                     list_ready_i,
    input pulse_t                   list_pulse_i,
    input logic                     list_done_i,
    input logic   [FrameSlotsW-1:0] list_count_i,
    input logic                     pass_busy_i,
    input logic                     compute_valid_i,
    input logic                     mute_i,
    input logic                     release_ok_i,
    input logic                     slot_stim_i,
    input logic   [      ElecW-1:0] slot_electrode_i,
    input logic   [     LevelW-1:0] slot_level_i,
    input logic                     event_valid_i,
    input logic                     event_ready_i,
    input event_t                   event_i
);

  localparam int unsigned PositionW = 6;

  // Lists as the selector sent them, one per compute tick
  logic                                      mute_q;
  logic                                      mute_rise;
  logic                                      accept;
  logic                                      fill_q;
  logic                                      frame_q;
  logic                                      framed_q;
  logic   [  PositionW-1:0]                  position_q;
  logic   [  PositionW-1:0]                  position;
  logic   [            1:0][NumChannels-1:0] has_q;
  pulse_t [            1:0][NumChannels-1:0] entry_q;
  logic                                      done_q;
  logic                                      busy_at_tick_q;
  logic                                      flushed_at_tick_q;
  logic                                      fresh_q;
  logic                                      armed_q;
  logic   [FrameSlotsW-1:0]                  received_q;
  logic   [FrameSlotsW-1:0]                  count_q;
  logic                                      whole;
  logic                                      overrun;
  logic                                      silent_q;
  logic                                      frame_list;
  logic                                      frame_silent;
  logic                                      compute_tick_q;
  logic                                      pass_busy_q;
  logic                                      boundary_due_q;
  logic                                      ticked_q;
  pulse_t                                    expected;

  assign mute_rise = mute_i && !mute_q;
  assign accept = list_valid_i && list_ready_i;
  assign whole = done_q && (count_q == received_q);
  assign overrun = playout_tick_i && armed_q && !mute_rise && !whole;
  assign position = playout_tick_i ? '0 : position_q;
  assign frame_list = playout_tick_i ? fill_q : frame_q;
  assign frame_silent = playout_tick_i ? overrun : silent_q;
  assign expected = entry_q[frame_list][position[ChanW-1:0]];

  // The timebase and the filterbank may run on through a scheduler reset
  always_ff @(posedge clk_i) begin
    compute_tick_q <= compute_tick_i;
    pass_busy_q    <= pass_busy_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mute_q            <= 1'b0;
      ticked_q          <= 1'b0;
      boundary_due_q    <= 1'b0;
      fill_q            <= 1'b0;
      frame_q           <= 1'b0;
      framed_q          <= 1'b0;
      position_q        <= '0;
      has_q             <= '0;
      done_q            <= 1'b0;
      busy_at_tick_q    <= 1'b0;
      flushed_at_tick_q <= 1'b0;
      fresh_q           <= 1'b0;
      armed_q           <= 1'b0;
      received_q        <= '0;
      count_q           <= '0;
      silent_q          <= 1'b0;
    end else begin
      mute_q <= mute_i;

      if (compute_tick_i) begin
        ticked_q       <= 1'b1;
        boundary_due_q <= 1'b1;
      end else if (slot_tick_i) begin
        boundary_due_q <= 1'b0;
      end

      if (compute_tick_i) begin
        fill_q            <= !fill_q;
        has_q[!fill_q]    <= '0;
        done_q            <= 1'b0;
        busy_at_tick_q    <= pass_busy_i;
        flushed_at_tick_q <= mute_rise;
        fresh_q           <= 1'b1;
        armed_q           <= 1'b0;
        received_q        <= '0;
      end else begin
        if (accept) begin
          received_q <= received_q + 1'b1;
          if (list_pulse_i.slot < ChanW'(NumChannels)) begin
            has_q[fill_q][list_pulse_i.slot]   <= 1'b1;
            entry_q[fill_q][list_pulse_i.slot] <= list_pulse_i;
          end
        end
        if (list_done_i && list_ready_i && !done_q) begin
          done_q  <= 1'b1;
          count_q <= list_count_i;
        end
        // Armed when a pass starts with a map, until a mute flushes the list
        if (fresh_q) begin
          fresh_q <= 1'b0;
          armed_q <= !busy_at_tick_q && pass_busy_i && compute_valid_i && !flushed_at_tick_q &&
              !mute_rise;
        end else if (mute_rise) begin
          armed_q <= 1'b0;
        end
      end

      if (playout_tick_i) begin
        frame_q  <= fill_q;
        framed_q <= 1'b1;
        silent_q <= overrun;
      end
      if (slot_tick_i && position != '1) begin
        position_q <= position + 1'b1;
      end
    end
  end

  // Rules of the surroundings that the proof assumes
  handover_boundary_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ticked_q |-> playout_tick_i == (slot_tick_i && boundary_due_q))
  else $error("%m: playout tick is not the first slot tick after the compute tick");

  handover_pass_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_busy_i && !pass_busy_q |-> compute_tick_q)
  else $error("%m: a pass started without a compute tick");

  handover_list_ends_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_q && !compute_tick_i |-> !list_valid_i)
  else $error("%m: list entry after the end of the list");

  handover_event_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_tick_i && event_valid_i |-> event_ready_i)
  else $error("%m: scheduler event still waiting at a slot tick");

  // A pulse comes from the list handed over at its frame's boundary and from the entry
  // of its own slot, so a list never plays twice and two lists never mix
  handover_framed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_stim_i |-> framed_q || playout_tick_i)
  else $error("%m: pulse before any list was handed over");

  handover_own_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_stim_i |-> position < PositionW'(NumChannels) &&
      has_q[frame_list][position[ChanW-1:0]] && slot_electrode_i == expected.electrode &&
      slot_level_i == expected.level)
  else
    $error(
        "%m: slot %0d plays electrode %0d level %0d, not the entry of its list",
        position,
        slot_electrode_i,
        slot_level_i
    );

  // An armed list that is not whole at its boundary never plays and is logged
  handover_overrun_silent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_stim_i |-> !frame_silent)
  else $error("%m: pulse from a list that overran");

  handover_overrun_no_release_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overrun |-> !release_ok_i)
  else $error("%m: mute released on a list that overran");

  handover_overrun_logged_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      overrun |=> event_valid_i && (event_i.code == EvListOverrun || event_i.code == EvListPoisoned))
  else $error("%m: overrun not logged");

endmodule

bind blw_scheduler blw_handover_formal_chk u_handover_formal_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .slot_tick_i     (tick.slot_tick),
    .compute_tick_i  (tick.compute_tick),
    .playout_tick_i  (tick.playout_tick),
    .list_valid_i    (list.valid),
    .list_ready_i    (list.ready),
    .list_pulse_i    (list.pulse),
    .list_done_i     (list.done),
    .list_count_i    (list.count),
    .pass_busy_i     (pass_busy_i),
    .compute_valid_i (compute_map.valid),
    .mute_i          (mute.mute),
    .release_ok_i    (mute.release_ok),
    .slot_stim_i     (slot.stim),
    .slot_electrode_i(slot.electrode),
    .slot_level_i    (slot.level),
    .event_valid_i   (events.valid),
    .event_ready_i   (events.ready),
    .event_i         (events.evt)
);
