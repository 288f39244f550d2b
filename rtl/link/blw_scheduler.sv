// Pulse scheduler
//
// We keep two pulse lists: the selector fills one after each compute tick while the
// other plays, one entry per slot, and the filled list takes over at its playout
// boundary, the next slot tick, if it is complete, unpoisoned and allowed by the mute
// state. A list that is late (its pass still ran at the next compute tick, or it is
// not complete at its boundary) plays idle and is logged as an overrun, but only when
// its pass started after the last reset, flush and map-less state. Every entry is
// checked again as it issues (electrode enable, minimum interval, one pulse per
// electrode and frame, pulse count), and a failing entry becomes an idle slot.

module blw_scheduler
  import blw_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            blk_rst_ni,
          blw_tick_if.dst  tick,
          blw_list_if.rx   list,
    input logic            pass_busy_i,
          blw_map_if.unit  compute_map,
          blw_map_if.unit  playout_map,
          blw_mute_if.play mute,
          blw_slot_if.tx   slot,
          blw_event_if.src events
);

  localparam int unsigned NumLists = 2;
  localparam int unsigned PositionW = 6;
  localparam int unsigned IntervalW = 8;
  localparam int unsigned DropReasonW = 4;
  localparam int unsigned ChanSpan = 2 ** ChanW;
  localparam int unsigned ElecSpan = 2 ** ElecW;

  typedef struct packed {
    logic [ElecW-1:0]  electrode;
    logic [LevelW-1:0] level;
  } entry_t;

  typedef struct packed {
    logic                   open;
    logic                   complete;
    logic                   late;
    logic                   started;
    logic                   watched;
    logic                   armed;
    logic                   poisoned;
    logic                   flushed;
    logic                   map_valid;
    logic                   bank;
    logic [FrameSlotsW-1:0] count;
    logic [FrameSlotsW-1:0] received;
  } list_tag_t;

  // Subset of a map view that the issue checks read
  typedef struct packed {
    logic                     valid;
    logic                     bank;
    logic [NumElectrodes-1:0] enabled;
    logic [IntervalW-1:0]     min_interval;
    logic [FrameSlotsW-1:0]   pulses_per_frame;
    logic [FrameSlotsW-1:0]   frame_slots;
  } issue_view_t;

  entry_t       [     NumLists-1:0][NumChannels-1:0] entry_q;
  logic         [     NumLists-1:0][NumChannels-1:0] entry_valid_q;
  list_tag_t    [     NumLists-1:0]                  tag_q;
  list_tag_t    [     NumLists-1:0]                  tag_d;

  logic                                              running_q;
  logic                                              fill_sel_q;
  logic                                              play_sel_q;
  logic                                              playing_q;
  logic                                              bank_capture_q;
  logic                                              mute_q;
  logic         [    PositionW-1:0]                  position_q;
  logic         [  FrameSlotsW-1:0]                  pulses_q;
  logic         [NumElectrodes-1:0]                  used_q;
  logic         [NumElectrodes-1:0][  IntervalW-1:0] since_q;

  logic                                              event_pending;
  event_t                                            event_q;

  logic                                              mute_rise;
  logic                                              list_accept;
  logic                                              new_fill;

  // Boundary decision
  logic                                              candidate_poisoned;
  logic                                              candidate_map_valid;
  logic                                              candidate_armed;
  logic                                              candidate_whole;
  logic                                              candidate_flushed;
  logic                                              candidate_late;
  logic                                              candidate_watched;
  logic                                              fill_late;
  logic                                              play_now;
  logic                                              release_now;
  logic                                              poisoned_event;
  logic                                              overrun_event;

  // Issue
  issue_view_t                                       compute_view;
  issue_view_t                                       playout_view;
  issue_view_t                                       view;
  logic                                              slot_list;
  logic                                              slot_active;
  logic         [    PositionW-1:0]                  slot_position;
  logic         [        ChanW-1:0]                  slot_index;
  entry_t                                            slot_entry;
  logic                                              slot_has_entry;
  logic                                              elec_in_range;
  logic         [        ElecW-1:0]                  elec_index;
  entry_t       [     ChanSpan-1:0]                  slot_entries;
  logic         [     ChanSpan-1:0]                  slot_valids;
  logic         [     ElecSpan-1:0]                  enabled_span;
  logic         [     ElecSpan-1:0]                  used_span;
  logic         [     ElecSpan-1:0][  IntervalW-1:0] since_span;
  logic                                              muted_now;
  logic         [  FrameSlotsW-1:0]                  pulses_now;
  logic         [NumElectrodes-1:0]                  used_now;
  logic                                              bank_ok;
  logic                                              enable_ok;
  logic                                              interval_ok;
  logic                                              repeat_ok;
  logic                                              count_ok;
  logic                                              issue;
  logic                                              drop_event;
  logic         [   EventLostW-1:0]                  event_count;
  drop_reason_e                                      drop_reason;

  event_t                                            new_event_data;

  assign mute_rise   = mute.mute && !mute_q;
  assign new_fill    = !play_sel_q;
  assign list_accept = list.ready && tag_q[fill_sel_q].open;

  // Map views
  always_comb begin
    compute_view.valid = compute_map.valid;
    compute_view.bank = compute_map.bank;
    compute_view.min_interval = compute_map.fields.min_interval;
    compute_view.pulses_per_frame = compute_map.derived.pulses_per_frame;
    compute_view.frame_slots = compute_map.fields.frame_slots;
    playout_view.valid = playout_map.valid;
    playout_view.bank = playout_map.bank;
    playout_view.min_interval = playout_map.fields.min_interval;
    playout_view.pulses_per_frame = playout_map.derived.pulses_per_frame;
    playout_view.frame_slots = playout_map.fields.frame_slots;
    for (int e = 0; e < NumElectrodes; e++) begin
      compute_view.enabled[e] = compute_map.fields.elec[e].enable && !compute_map.elec_disable[e];
      playout_view.enabled[e] = playout_map.fields.elec[e].enable && !playout_map.elec_disable[e];
    end
  end

  // The playout view switches at the end of the boundary cycle, so the boundary slot
  // reads the compute view instead. It still holds the new list's map there, because
  // that list's compute tick was in the slot before and the next one is F - 1 slots on.
  assign view = tick.playout_tick ? compute_view : playout_view;

  // Boundary decision
  assign candidate_poisoned = tag_q[fill_sel_q].poisoned;
  assign candidate_map_valid = tag_q[fill_sel_q].map_valid;
  assign candidate_armed = tag_q[fill_sel_q].armed;
  assign candidate_whole = tag_q[fill_sel_q].complete &&
      (tag_q[fill_sel_q].count == tag_q[fill_sel_q].received);
  assign candidate_flushed = tag_q[fill_sel_q].flushed || mute_rise;
  assign candidate_late = tag_q[fill_sel_q].late;
  assign candidate_watched = tag_q[fill_sel_q].watched && !mute_rise;

  // A pass still running at a compute tick, or the tail of a started list still
  // arriving, would land in the new list, so that list never plays
  assign fill_late = pass_busy_i || (tag_q[fill_sel_q].open && tag_q[fill_sel_q].started);

  always_comb begin
    play_now = 1'b0;
    release_now = 1'b0;
    poisoned_event = 1'b0;
    overrun_event = 1'b0;
    if (tick.playout_tick && rst_ni) begin
      if (candidate_poisoned) begin
        poisoned_event = 1'b1;
      end else if (candidate_flushed || !candidate_map_valid) begin
        // flushed by a mute, or computed without a map: idle and silent
        play_now = 1'b0;
      end else if (candidate_late || !candidate_whole) begin
        overrun_event = candidate_watched;
      end else if (!mute.mute) begin
        play_now = 1'b1;
      end else if (mute.release_armed && candidate_armed) begin
        play_now = 1'b1;
        release_now = 1'b1;
      end
    end
  end

  assign mute.release_ok = release_now;

  // Slot content
  assign slot_list = tick.playout_tick ? fill_sel_q : play_sel_q;
  assign slot_active = tick.playout_tick ? play_now : playing_q;
  assign slot_position = tick.playout_tick ? '0 : position_q;
  assign slot_index = (slot_position < PositionW'(NumChannels)) ? slot_position[ChanW-1:0] : '0;

  // Reads go through zero-padded copies so that no index can pass the end of an array
  assign slot_entries = (ChanSpan * $bits(entry_t))'(entry_q[slot_list]);
  assign slot_valids = ChanSpan'(entry_valid_q[slot_list]);
  assign enabled_span = ElecSpan'(view.enabled);
  assign used_span = ElecSpan'(used_now);
  assign since_span = (ElecSpan * IntervalW)'(since_q);

  assign slot_has_entry = slot_active && (slot_position < PositionW'(NumChannels)) &&
      slot_valids[slot_index] && (slot_position < PositionW'(view.frame_slots));
  assign slot_entry = slot_entries[slot_index];

  assign elec_in_range = slot_entry.electrode < ElecW'(NumElectrodes);
  assign elec_index = slot_entry.electrode;
  assign muted_now = mute.mute && !release_now;
  assign pulses_now = tick.playout_tick ? '0 : pulses_q;
  assign used_now = tick.playout_tick ? '0 : used_q;

  // Issue checks
  assign bank_ok = view.valid && (view.bank == tag_q[slot_list].bank);
  assign enable_ok = elec_in_range && enabled_span[elec_index];
  assign interval_ok = since_span[elec_index] >= view.min_interval;
  assign repeat_ok = !used_span[elec_index];
  assign count_ok = pulses_now < view.pulses_per_frame;

  always_comb begin
    drop_reason = DropBank;
    if (!bank_ok) begin
      drop_reason = DropBank;
    end else if (!enable_ok) begin
      drop_reason = DropDisabled;
    end else if (!interval_ok) begin
      drop_reason = DropInterval;
    end else if (!repeat_ok) begin
      drop_reason = DropRepeat;
    end else if (!count_ok) begin
      drop_reason = DropCount;
    end
  end

  assign issue = slot.valid && slot_has_entry && !muted_now &&
      bank_ok && enable_ok && interval_ok && repeat_ok && count_ok;
  assign drop_event = slot.valid && slot_has_entry && !muted_now && !issue;

  assign slot.valid = tick.slot_tick && rst_ni;
  assign slot.stim = issue;
  assign slot.first_slot = slot.valid && tick.playout_tick;
  assign slot.electrode = issue ? slot_entry.electrode : '0;
  assign slot.level = issue ? slot_entry.level : '0;

  // List tags
  always_comb begin
    tag_d = tag_q;

    // A fault poisons both lists, finished or not, so that a list computed before
    // the fault can never be released after it. The playing list's flag is not
    // read again, because only the list waiting for its boundary is judged.
    for (int l = 0; l < NumLists; l++) begin
      if (mute.fault_pulse) begin
        tag_d[l].poisoned = 1'b1;
      end
      if (mute_rise) begin
        tag_d[l].flushed = 1'b1;
        tag_d[l].watched = 1'b0;
      end
    end

    if (overrun_event) begin
      tag_d[fill_sel_q].poisoned = 1'b1;
    end

    if (list_accept) begin
      if (list.valid) begin
        tag_d[fill_sel_q].received = tag_q[fill_sel_q].received + 1'b1;
      end
      if (list.done) begin
        tag_d[fill_sel_q].open = 1'b0;
        tag_d[fill_sel_q].complete = 1'b1;
        tag_d[fill_sel_q].count = list.count;
      end
    end

    // The pass started with this tick if the MAC is busy one cycle later. Only a
    // started pass with a map, not yet flushed, is watched for overrun.
    if (bank_capture_q) begin
      tag_d[fill_sel_q].bank = compute_map.bank;
      tag_d[fill_sel_q].map_valid = compute_map.valid;
      if (!tag_q[fill_sel_q].late) begin
        tag_d[fill_sel_q].started = pass_busy_i;
        tag_d[fill_sel_q].watched = pass_busy_i && compute_map.valid &&
            !tag_q[fill_sel_q].flushed && !mute_rise;
      end
    end

    // A late list inherits the watch of the list whose pass overran
    if (tick.compute_tick) begin
      tag_d[new_fill] = '0;
      tag_d[new_fill].open = 1'b1;
      tag_d[new_fill].late = fill_late;
      tag_d[new_fill].watched = fill_late && tag_q[fill_sel_q].watched && !mute_rise;
      tag_d[new_fill].armed = mute.release_armed;
      tag_d[new_fill].poisoned = mute.fault_pulse;
      tag_d[new_fill].flushed = mute_rise;
    end
  end

  // Events
  always_comb begin
    new_event_data = '0;
    new_event_data.arg = tick.frame_count[EventArgW-1:0];
    if (poisoned_event) begin
      new_event_data.code = EvListPoisoned;
    end else if (overrun_event) begin
      new_event_data.code = EvListOverrun;
    end else if (drop_event) begin
      new_event_data.code = EvPulseDropped;
      new_event_data.arg = '0;
      new_event_data.arg[8+:DropReasonW] = drop_reason;
      new_event_data.arg[ElecW-1:0] = slot_entry.electrode;
    end
  end

  // Events that meet in one cycle, or find the last one still waiting, are counted
  assign event_count = EventLostW'(poisoned_event) + EventLostW'(overrun_event) +
      EventLostW'(drop_event);

  blw_event_hold #(
      .ArgW  ($bits(event_t)),
      .CountW(EventLostW)
  ) u_event_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(event_count),
      .arg_i        (new_event_data),
      .take_i       (event_pending && events.ready),
      .held_o       (event_pending),
      .arg_o        (event_q),
      .lost_o       (events.lost)
  );

  assign events.valid = event_pending;
  assign events.evt   = event_q;
  assign list.ready   = running_q && !tick.compute_tick;

  // Control state
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      tag_q <= '0;
      entry_valid_q <= '0;
      fill_sel_q <= 1'b0;
      play_sel_q <= 1'b0;
      playing_q <= 1'b0;
      bank_capture_q <= 1'b0;
      mute_q <= 1'b0;
      position_q <= '0;
      pulses_q <= '0;
      used_q <= '0;
      since_q <= '1;
    end else begin
      running_q <= 1'b1;
      tag_q <= tag_d;
      bank_capture_q <= tick.compute_tick;
      mute_q <= mute.mute;

      if (tick.compute_tick) begin
        fill_sel_q <= new_fill;
        entry_valid_q[new_fill] <= '0;
      end else if (list_accept && list.valid && (list.pulse.slot < ChanW'(NumChannels))) begin
        entry_valid_q[fill_sel_q][list.pulse.slot] <= 1'b1;
      end

      if (tick.playout_tick && play_now) begin
        play_sel_q <= fill_sel_q;
      end

      if (mute_rise) begin
        playing_q <= 1'b0;
      end else if (tick.playout_tick) begin
        playing_q <= play_now;
      end

      if (slot.valid) begin
        position_q <= (slot_position == '1) ? slot_position : slot_position + 1'b1;
        pulses_q <= pulses_now + FrameSlotsW'(issue);
        used_q <= used_now;
        for (int e = 0; e < NumElectrodes; e++) begin
          if (since_q[e] != '1) begin
            since_q[e] <= since_q[e] + 1'b1;
          end
        end
        if (issue) begin
          used_q[elec_index]  <= 1'b1;
          since_q[elec_index] <= IntervalW'(1);
        end
      end
    end
  end

  // List entries hold data only, their valid bits are reset
  always_ff @(posedge clk_i) begin
    if (list_accept && list.valid && (list.pulse.slot < ChanW'(NumChannels))) begin
      entry_q[fill_sel_q][list.pulse.slot].electrode <= list.pulse.electrode;
      entry_q[fill_sel_q][list.pulse.slot].level <= list.pulse.level;
    end
  end

endmodule
