// Scheduler testbench against a behavioural model of the list and issue rules

module tb_scheduler;
  import blw_pkg::*;

  // The scheduler never reads the slot phase, so a short slot keeps the run fast. It is
  // long enough for a prompt list to be complete before its boundary.
  localparam int SlotLen = 128;
  localparam int ComputeAt = 16;
  localparam int NumSlots = 6000;
  localparam int MuteProbeSlot = 1000;
  localparam int ResetSlot = 2500;
  localparam int PoisonResetSlot = 4200;
  localparam int WatchdogCycles = (NumSlots + 100) * SlotLen;

  localparam int DropBank = 1;
  localparam int DropDisabled = 2;
  localparam int DropInterval = 3;
  localparam int DropRepeat = 4;
  localparam int DropCount = 5;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  blw_tick_if tick ();
  blw_list_if list ();
  blw_map_if compute_map ();
  blw_map_if playout_map ();
  blw_mute_if mute ();
  blw_slot_if slot ();
  blw_event_if events ();
  logic pass_busy;

  blw_scheduler dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .blk_rst_ni (rst_n),
      .tick       (tick),
      .list       (list),
      .pass_busy_i(pass_busy),
      .compute_map(compute_map),
      .playout_map(playout_map),
      .mute       (mute),
      .slot       (slot),
      .events     (events)
  );

  // Test maps
  class TbMap;
    bit        valid;
    bit        bank;
    int        frame_slots;
    int        pulses;
    int        min_interval;
    bit [23:0] enabled;

    function void randomize_map(bit new_bank);
      valid = 1'b1;
      bank = new_bank;
      frame_slots = $urandom_range(20, 6);
      pulses = $urandom_range(frame_slots < 24 ? frame_slots : 24, 1);
      min_interval = ($urandom_range(3, 0) == 0) ? $urandom_range(3 * frame_slots, 0) :
          $urandom_range(frame_slots, 0);
      for (int e = 0; e < NumElectrodes; e++) begin
        enabled[e] = $urandom_range(9, 0) != 0;
      end
    endfunction
  endclass

  function automatic void drive_view(ref map_fields_t fields, ref map_derived_t derived,
                                     input TbMap m);
    fields  = '0;
    derived = '0;
    if (m == null) return;
    fields.frame_slots = FrameSlotsW'(m.frame_slots);
    fields.min_interval = 8'(m.min_interval);
    derived.pulses_per_frame = FrameSlotsW'(m.pulses);
    for (int e = 0; e < NumElectrodes; e++) begin
      fields.elec[e].enable = m.enabled[e];
    end
  endfunction

  // Model of one pulse list
  class ModelList;
    bit   open;
    bit   done;
    bit   late;
    bit   started;
    bit   watched;
    bit   armed;
    bit   poisoned;
    bit   flushed;
    bit   reset_flushed;
    TbMap map;
    int   count;
    int   received;
    bit   entry_valid    [NumChannels];
    int   entry_electrode[NumChannels];
    int   entry_level    [NumChannels];
  endclass

  // Selector job
  typedef struct {
    int position;
    int electrode;
    int level;
  } job_entry_t;

  // Timebase state
  int phase;
  int slot_number;
  int next_compute_slot;
  int playout_slot;
  int frame_count;
  bit tb_compute_tick;
  bit tb_playout_tick;
  bit tb_slot_tick;

  // Maps
  TbMap compute_now;
  TbMap playout_now;
  TbMap playout_next;
  bit bank_now;

  // Selector
  bit job_active;
  int job_delay;
  job_entry_t job_entries[$];
  int job_count;
  bit job_drive_valid;
  bit job_drive_done;

  // Filterbank pass: busy from the cycle after the tick that started it. A pass is
  // skipped now and then, as while the RAMs are cleared after a reset.
  bit pass_busy_level;
  bit skip_next_pass;
  int resets_done;
  int reset_left;
  bit fault_after_reset;
  bit fault_before_reset;
  bit poison_before_reset;
  int n_poison_cleared;
  bit after_reset_list;
  bit capture_pending;

  // Control side
  bit mute_level;
  bit armed_level;
  int armed_hold;
  int host_mute_hold;
  bit mute_probe_done;
  bit fault_now;
  bit [23:0] disable_mask;
  bit bank_glitch;

  // Model state
  ModelList latest;
  ModelList playing;
  bit play_active;
  int play_position;
  int play_pulses;
  bit [23:0] play_used;
  int last_issue[NumElectrodes];
  bit mute_prev;
  bit first_after_reset;
  event_t expected_events[$];

  // Statistics
  int checks;
  int errors;
  int n_issued;
  int n_drop[8];
  int n_overrun;
  int n_poisoned;
  int n_reset_poisoned;
  int n_release;
  int n_swaps;
  int n_stale;
  int n_incomplete;
  int n_unwatched;
  int n_reset_quiet;
  int n_skipped;
  int n_flushed;
  int n_late;

  function automatic void fail(string message);
    errors++;
    $error("slot %0d phase %0d: %s", slot_number, phase, message);
  endfunction

  // A reset flushes the lists, but a boundary that was due still comes, because the
  // timebase runs on. The list waiting for it is empty, has no map and is flushed, and a
  // fault before that boundary still poisons it.
  function automatic void reset_model();
    latest = new;
    latest.flushed = 1'b1;
    latest.reset_flushed = 1'b1;
    playing = null;
    play_active = 1'b0;
    play_position = 0;
    play_pulses = 0;
    play_used = '0;
    for (int e = 0; e < NumElectrodes; e++) last_issue[e] = -100000;
    mute_prev = 1'b0;
    expected_events.delete();
    job_active = 1'b0;
    job_entries.delete();
    pass_busy_level = 1'b0;
    capture_pending = 1'b0;
  endfunction

  // Selector job for a new list
  function automatic void start_job(TbMap m);
    int positions[$];
    int limit;
    int entries;
    int mode;
    job_entries.delete();
    limit = (m.frame_slots + 2 < NumChannels) ? m.frame_slots + 2 : NumChannels;
    for (int p = 0; p < limit; p++) positions.push_back(p);
    positions.shuffle();
    entries = $urandom_range(limit, 0);
    if ($urandom_range(3, 0) == 0) entries = (m.pulses + 2 < limit) ? m.pulses + 2 : limit;
    for (int i = 0; i < entries; i++) begin
      job_entry_t entry;
      entry.position = positions[i];
      entry.electrode = $urandom_range(NumElectrodes - 1, 0);
      entry.level = $urandom_range(255, 0);
      job_entries.push_back(entry);
    end
    job_count = entries;
    mode = $urandom_range(99, 0);
    if (mode < 4) begin
      job_delay = 2 * SlotLen + $urandom_range(SlotLen, 0);
      n_late++;
    end else if (mode < 6) begin
      job_delay = m.frame_slots * SlotLen + $urandom_range(2 * SlotLen, 0);
      n_late++;
    end else begin
      job_delay = $urandom_range(8, 1);
    end
    job_active = 1'b1;
  endfunction

  // Drive one cycle of inputs
  function automatic void drive_inputs();
    map_fields_t  fields;
    map_derived_t derived;

    tb_slot_tick = (phase == 0);
    tb_compute_tick = (phase == ComputeAt) && (slot_number == next_compute_slot);
    tb_playout_tick = (phase == 0) && (slot_number == playout_slot);

    tick.slot_tick = tb_slot_tick;
    tick.compute_tick = tb_compute_tick;
    tick.playout_tick = tb_playout_tick;
    tick.slot_phase = SlotPhaseW'(phase);
    tick.slot_count = slot_number;
    tick.frame_count = frame_count;
    tick.chip_en = 1'b0;
    tick.bit_en = 1'b0;
    tick.bt_sample_en = 1'b0;
    tick.pdm_clk = 1'b0;
    tick.pdm_fall_en = 1'b0;
    tick.pdm_rise_en = 1'b0;

    drive_view(fields, derived, compute_now);
    compute_map.fields = fields;
    compute_map.derived = derived;
    compute_map.valid = compute_now != null;
    compute_map.bank = compute_now != null ? compute_now.bank : 1'b0;
    compute_map.elec_disable = disable_mask;
    drive_view(fields, derived, playout_now);
    playout_map.fields = fields;
    playout_map.derived = derived;
    playout_map.valid = playout_now != null;
    playout_map.bank = (playout_now != null ? playout_now.bank : 1'b0) ^ bank_glitch;
    playout_map.elec_disable = disable_mask;

    // Selector, held while not ready
    job_drive_valid = 1'b0;
    job_drive_done = 1'b0;
    list.pulse = '0;
    list.count = '0;
    if (job_active && job_delay == 0) begin
      if (job_entries.size() > 0) begin
        job_drive_valid = 1'b1;
        list.pulse.slot = ChanW'(job_entries[0].position);
        list.pulse.chan = ChanW'(job_entries[0].position);
        list.pulse.electrode = ElecW'(job_entries[0].electrode);
        list.pulse.level = LevelW'(job_entries[0].level);
        job_drive_done = (job_entries.size() == 1) && ($urandom_range(1, 0) == 1);
      end else begin
        job_drive_done = 1'b1;
      end
      list.count = FrameSlotsW'(job_count);
    end
    list.valid = job_drive_valid;
    list.done = job_drive_done;
    pass_busy = pass_busy_level;

    mute.mute = mute_level;
    mute.release_armed = armed_level;
    mute.fault_pulse = fault_now;
    events.ready = $urandom_range(9, 0) < 7;
  endfunction

  // Boundary decision of the model
  function automatic void decide(output bit play_now, output bit release_now);
    bit mute_rise;
    bit flushed;
    bit whole;
    event_t ev;
    play_now = 1'b0;
    release_now = 1'b0;
    mute_rise = mute_level && !mute_prev;
    if (latest == null) return;
    if (after_reset_list) n_reset_quiet++;
    // A list poisoned before a reset loses its mark with the flush
    if (poison_before_reset && latest.reset_flushed && !latest.poisoned) n_poison_cleared++;
    poison_before_reset = 1'b0;
    flushed = latest.flushed || mute_rise;
    whole = latest.done && latest.count == latest.received;
    ev.arg = EventArgW'(frame_count);
    if (latest.poisoned) begin
      ev.code = EvListPoisoned;
      expected_events.push_back(ev);
      n_poisoned++;
      if (latest.reset_flushed) n_reset_poisoned++;
    end else if (flushed || latest.map == null) begin
      if (flushed && !latest.reset_flushed) n_flushed++;
    end else if (latest.late || !whole) begin
      if (latest.watched && !mute_rise) begin
        ev.code = EvListOverrun;
        expected_events.push_back(ev);
        n_overrun++;
        if (latest.late) n_stale++;
        else n_incomplete++;
        latest.poisoned = 1'b1;
      end else begin
        n_unwatched++;
      end
    end else if (!mute_level) begin
      play_now = 1'b1;
    end else if (armed_level && latest.armed) begin
      play_now = 1'b1;
      release_now = 1'b1;
      n_release++;
    end
  endfunction

  // Model step for one cycle, with outputs compared before the clock edge
  function automatic void model_step();
    bit play_now;
    bit release_now;
    bit mute_rise;
    ModelList source;
    bit active;
    int position;
    bit muted_now;
    bit expect_stim;
    int expect_electrode;
    int expect_level;
    int pulses_now;
    bit [23:0] used_now;
    TbMap m;

    play_now = 1'b0;
    release_now = 1'b0;
    mute_rise = mute_level && !mute_prev;
    if (tb_playout_tick) decide(play_now, release_now);

    checks++;
    if (mute.release_ok !== release_now) begin
      fail($sformatf("release_ok %b, model %b", mute.release_ok, release_now));
    end
    if (slot.valid !== tb_slot_tick) fail("slot valid not on the slot tick");
    if (list.ready !== (!tb_compute_tick && !first_after_reset)) begin
      fail("list ready not low exactly on the compute tick and the first cycle after reset");
    end

    if (tb_slot_tick) begin
      source = tb_playout_tick ? latest : playing;
      active = tb_playout_tick ? play_now : play_active;
      position = tb_playout_tick ? 0 : play_position;
      pulses_now = tb_playout_tick ? 0 : play_pulses;
      used_now = tb_playout_tick ? '0 : play_used;
      muted_now = mute_level && !release_now;
      expect_stim = 1'b0;
      expect_electrode = 0;
      expect_level = 0;
      if (active && !muted_now && position < NumChannels && source.entry_valid[position] &&
          position < source.map.frame_slots) begin
        int e;
        int reason;
        event_t ev;
        m = source.map;
        e = source.entry_electrode[position];
        reason = 0;
        if (bank_glitch && !tb_playout_tick) reason = DropBank;
        else if (!m.enabled[e] || disable_mask[e]) reason = DropDisabled;
        else if (slot_number - last_issue[e] < m.min_interval) reason = DropInterval;
        else if (used_now[e]) reason = DropRepeat;
        else if (pulses_now >= m.pulses) reason = DropCount;
        if (reason == 0) begin
          expect_stim = 1'b1;
          expect_electrode = e;
          expect_level = source.entry_level[position];
          used_now[e] = 1'b1;
          pulses_now++;
          last_issue[e] = slot_number;
          n_issued++;
        end else begin
          ev.code = EvPulseDropped;
          ev.arg = '0;
          ev.arg[11:8] = 4'(reason);
          ev.arg[4:0] = 5'(e);
          expected_events.push_back(ev);
          n_drop[reason]++;
        end
      end
      checks++;
      if (slot.stim !== expect_stim) begin
        fail($sformatf("stim %b, model %b (position %0d)", slot.stim, expect_stim, position));
      end else if (expect_stim && (slot.electrode !== ElecW'(expect_electrode) ||
                                   slot.level !== LevelW'(expect_level))) begin
        fail($sformatf(
             "pulse e%0d l%0d, model e%0d l%0d",
             slot.electrode,
             slot.level,
             expect_electrode,
             expect_level
             ));
      end
      if (slot.first_slot !== tb_playout_tick) fail("first_slot wrong");

      if (tb_playout_tick) begin
        play_active = play_now;
        if (play_now) playing = latest;
      end
      play_position = position + 1;
      play_pulses = pulses_now;
      play_used = used_now;
    end

    // Events leaving the scheduler
    if (events.valid && events.ready) begin
      checks++;
      if (expected_events.size() == 0) begin
        fail($sformatf("unexpected event %02x arg %06x", events.evt.code, events.evt.arg));
      end else begin
        event_t ev;
        ev = expected_events.pop_front();
        if (events.evt !== ev) begin
          fail($sformatf(
               "event %02x arg %06x, model %02x arg %06x",
               events.evt.code,
               events.evt.arg,
               ev.code,
               ev.arg
               ));
        end
      end
    end

    // List state at the end of the cycle
    if (fault_now) begin
      if (latest != null) latest.poisoned = 1'b1;
      if (playing != null) playing.poisoned = 1'b1;
    end
    if (capture_pending && latest != null && !latest.late) begin
      latest.started = pass_busy_level;
      latest.watched = pass_busy_level && compute_now != null && !latest.flushed && !mute_rise;
    end
    capture_pending = 1'b0;
    if (mute_rise) begin
      if (latest != null) begin
        latest.flushed = 1'b1;
        latest.watched = 1'b0;
      end
      if (playing != null) begin
        playing.flushed = 1'b1;
        playing.watched = 1'b0;
      end
      play_active = 1'b0;
    end
    if (!tb_compute_tick && latest != null && latest.open) begin
      if (job_drive_valid) begin
        latest.entry_valid[list.pulse.slot] = 1'b1;
        latest.entry_electrode[list.pulse.slot] = list.pulse.electrode;
        latest.entry_level[list.pulse.slot] = list.pulse.level;
        latest.received++;
      end
      if (job_drive_done) begin
        latest.open  = 1'b0;
        latest.done  = 1'b1;
        latest.count = list.count;
      end
    end
    if (tb_compute_tick) begin
      ModelList fresh;
      capture_pending = 1'b1;
      fresh = new;
      fresh.open = 1'b1;
      fresh.late = pass_busy_level || (latest != null && latest.open && latest.started);
      fresh.watched = fresh.late && latest != null && latest.watched && !mute_rise;
      fresh.armed = armed_level;
      fresh.poisoned = fault_now;
      fresh.flushed = mute_rise;
      latest = fresh;
    end
    mute_prev = mute_level;
  endfunction

  // Advance the stimulus to the next cycle
  function automatic void advance();
    // Selector handshake
    if (job_active && job_delay > 0) begin
      job_delay--;
      if (job_delay == 0) pass_busy_level = 1'b0;
    end else if (job_active && list.ready) begin
      if (job_drive_valid) begin
        void'(job_entries.pop_front());
        job_delay = $urandom_range(3, 0) == 0 ? $urandom_range(2, 1) : 0;
        if (job_drive_done) job_active = 1'b0;
      end else if (job_drive_done) begin
        job_active = 1'b0;
      end
    end

    // Maps and ticks
    if (tb_compute_tick) begin
      TbMap fresh;
      frame_count++;
      if (compute_now == null) begin
        if (slot_number > 30) begin
          fresh = new;
          bank_now = !bank_now;
          fresh.randomize_map(bank_now);
          compute_now = fresh;
          playout_now = fresh;
          n_swaps++;
        end
      end else if ($urandom_range(9, 0) < 3) begin
        fresh = new;
        bank_now = !bank_now;
        fresh.randomize_map(bank_now);
        compute_now = fresh;
        n_swaps++;
      end
      if (latest != null) latest.map = compute_now;
      playout_next = compute_now;
      next_compute_slot = slot_number + (compute_now != null ? compute_now.frame_slots : 6);
      playout_slot = slot_number + 1;
      after_reset_list = 1'b0;
      if (compute_now != null && !job_active && !pass_busy_level) begin
        after_reset_list = skip_next_pass;
        if (skip_next_pass || $urandom_range(29, 0) == 0) begin
          n_skipped++;
        end else begin
          start_job(compute_now);
          pass_busy_level = 1'b1;
        end
        skip_next_pass = 1'b0;
      end
    end
    if (tb_playout_tick) playout_now = playout_next;

    // Control: faults, host mute, release
    // Faults are more likely while a list is being filled, to reach poisoned lists
    fault_now = $urandom_range(job_active ? 299 : 4999, 0) == 0;
    if ((fault_after_reset || fault_before_reset) && rst_n) begin
      fault_now = 1'b1;
      fault_after_reset = 1'b0;
    end
    if (mute.release_ok) mute_level = 1'b0;
    if (fault_now) begin
      mute_level  = 1'b1;
      armed_level = 1'b0;
      armed_hold  = $urandom_range(30 * SlotLen, 2 * SlotLen);
    end else if (host_mute_hold == 0 && $urandom_range(job_active ? 999 : 4999, 0) == 0) begin
      mute_level = 1'b1;
      host_mute_hold = $urandom_range(20 * SlotLen, SlotLen);
    end else if (!mute_probe_done && !mute_level && host_mute_hold == 0 &&
                 slot_number >= MuteProbeSlot && playout_slot == slot_number + 1 &&
                 phase == ComputeAt + 8) begin
      // A host mute between a compute tick and its boundary, so that every run reaches a
      // list flushed by a mute
      mute_level = 1'b1;
      host_mute_hold = $urandom_range(20 * SlotLen, SlotLen);
      mute_probe_done = 1'b1;
    end
    if (host_mute_hold > 0) begin
      host_mute_hold--;
      armed_level = 1'b0;
    end else if (armed_hold > 0) begin
      armed_hold--;
      armed_level = 1'b0;
    end else if (compute_now != null) begin
      armed_level = $urandom_range(9, 0) != 0;
    end

    // Run-time disables
    if ($urandom_range(299, 0) == 0) disable_mask[$urandom_range(23, 0)] ^= 1'b1;
    if ($urandom_range(2999, 0) == 0) disable_mask = '0;

    phase++;
    if (phase == SlotLen) begin
      phase = 0;
      slot_number++;
      // A playout view on the wrong bank for a whole slot, as a control fault would give
      bank_glitch = $urandom_range(199, 0) == 0;
    end
  endfunction

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish");
  end

  initial begin
    phase = 0;
    slot_number = 0;
    next_compute_slot = 1;
    playout_slot = -1;
    frame_count = 0;
    compute_now = null;
    playout_now = null;
    playout_next = null;
    bank_now = 1'b0;
    mute_level = 1'b1;
    armed_level = 1'b0;
    armed_hold = 0;
    host_mute_hold = 0;
    mute_probe_done = 1'b0;
    fault_now = 1'b0;
    pass_busy_level = 1'b0;
    skip_next_pass = 1'b0;
    resets_done = 0;
    reset_left = 0;
    fault_after_reset = 1'b0;
    fault_before_reset = 1'b0;
    poison_before_reset = 1'b0;
    n_poison_cleared = 0;
    disable_mask = '0;
    bank_glitch = 1'b0;
    checks = 0;
    errors = 0;
    reset_model();

    rst_n = 1'b0;
    first_after_reset = 1'b1;
    drive_inputs();
    repeat (4) @(posedge clk);

    while (slot_number < NumSlots) begin
      @(negedge clk);
      // Two soft resets in mid-pass, after each of which the first pass is skipped as
      // while the history RAM is cleared. Neither that list nor the one cut short may
      // overrun. The second reset is followed by a fault before the boundary that was due.
      // The first one comes a cycle after a fault, so the list it flushes was poisoned.
      if (fault_before_reset) begin
        fault_before_reset = 1'b0;
        poison_before_reset = 1'b1;
        reset_left = 6;
        resets_done++;
      end else if (resets_done < 2 && pass_busy_level &&
                   slot_number >= (resets_done == 0 ? ResetSlot : PoisonResetSlot)) begin
        if (resets_done == 0) begin
          fault_before_reset = 1'b1;
        end else begin
          reset_left = 6;
          resets_done++;
          fault_after_reset = 1'b1;
        end
      end
      rst_n = (reset_left == 0);
      if (reset_left > 0) reset_left--;
      drive_inputs();
      #1;
      if (rst_n) begin
        model_step();
        first_after_reset = 1'b0;
      end else begin
        reset_model();
        first_after_reset = 1'b1;
        skip_next_pass = 1'b1;
      end
      advance();
    end

    $display("issued %0d, dropped bank %0d disabled %0d interval %0d repeat %0d count %0d",
             n_issued, n_drop[DropBank], n_drop[DropDisabled], n_drop[DropInterval],
             n_drop[DropRepeat], n_drop[DropCount]);
    $display("overrun %0d (busy at the tick %0d, incomplete at the boundary %0d, late jobs %0d)",
             n_overrun, n_stale, n_incomplete, n_late);
    $display("late or incomplete but not watched %0d (after a reset %0d), skipped passes %0d",
             n_unwatched, n_reset_quiet, n_skipped);
    $display(
        "poisoned %0d (after a reset %0d, cleared by a reset %0d), flushed by a mute %0d, releases %0d, swaps %0d",
        n_poisoned, n_reset_poisoned, n_poison_cleared, n_flushed, n_release, n_swaps);
    if (n_issued == 0 || n_drop[DropBank] == 0 || n_drop[DropDisabled] == 0 || n_drop[DropInterval] == 0 ||
        n_drop[DropRepeat] == 0 || n_drop[DropCount] == 0 || n_stale == 0 || n_incomplete == 0 ||
        n_unwatched == 0 || n_skipped == 0 || resets_done < 2 || n_reset_quiet == 0 ||
        n_poisoned == 0 || n_reset_poisoned == 0 || n_poison_cleared == 0 || n_release < 2 ||
        n_swaps < 5 || n_flushed == 0) begin
      fail("a scenario of the test was never reached");
    end
    if (expected_events.size() > 1) fail("expected events were never sent");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
