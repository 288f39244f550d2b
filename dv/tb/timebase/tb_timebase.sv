// Timebase testbench: every strobe against a slot-by-slot model of the phase sequence

module tb_timebase;
  import blw_pkg::*;
  import blw_bin_pkg::*;

  localparam int unsigned MaxCycles = 3_000_000;
  localparam int unsigned RandomSlots = 240;

  logic clk;
  logic rst_n;

  blw_tick_if tick ();
  blw_map_if map ();
  blw_bin_if bin ();

  logic stimulating;
  bin_adjust_e adjust;
  logic [BinStepW-1:0] adjust_cycles;

  assign bin.adjust = adjust;
  assign bin.adjust_cycles = adjust_cycles;

  blw_timebase u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .stimulating_i(stimulating),
      .tick         (tick),
      .map          (map),
      .bin          (bin)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Map view driven like the control unit does
  logic map_valid;
  logic [FrameSlotsW-1:0] map_frame_slots;

  always_comb begin
    map.valid = map_valid;
    map.bank = 1'b0;
    map.fields = '0;
    map.fields.frame_slots = map_frame_slots;
    map.derived = '0;
    map.elec_disable = '0;
  end

  // Reference model
  // Each slot is built at its start as the list of phases it shows, one entry per
  // cycle, from the request seen in that cycle. Strobes fire on the first entry of
  // a phase only.
  longint unsigned cycle;
  int unsigned slot_phases[$];
  bit slot_first[$];
  int unsigned offset;
  longint unsigned slot_index;
  longint unsigned next_compute_slot;
  longint unsigned compute_seen;
  longint unsigned pending_read;
  bit playout_due;
  bit playout_now;
  int unsigned errors;
  int unsigned checks;
  int unsigned ticks_checked;
  int unsigned spacing_seen[int unsigned];
  int unsigned length_seen[int unsigned];
  int unsigned kinds_seen[int unsigned];
  bit stepped_slot;
  bit step_cut_seen;
  longint unsigned last_rise;
  longint unsigned last_chip;
  bit step_since_rise;
  bit step_since_chip;
  int unsigned spacing_checks;

  function automatic int unsigned frame_from_view();
    if (!map_valid) return NoMapFrameSlots;
    if (map_frame_slots < FrameSlotsMin) return FrameSlotsMin;
    return map_frame_slots;
  endfunction

  function automatic void build_slot(input bin_adjust_e kind, input int unsigned cycles,
                                     input bit stim);
    int unsigned extra;
    slot_phases.delete();
    slot_first.delete();
    stepped_slot = 1'b0;
    for (int unsigned phase = 0; phase < SlotCycles; phase++) begin
      extra = 0;
      if (kind == AdjShorten && phase == 120) continue;
      if (kind == AdjExtend) begin
        if (phase == 100 && (cycles % 4) >= 1) extra = 1;
        if (phase == 140 && (cycles % 4) >= 2) extra = 1;
        if (phase == 180 && (cycles % 4) == 3) extra = 1;
      end
      if (kind == AdjStep && !stim && phase == SlotCycles - 1) begin
        extra = cycles;
        stepped_slot = (cycles != 0);
      end
      slot_phases.push_back(phase);
      slot_first.push_back(1'b1);
      repeat (extra) begin
        slot_phases.push_back(phase);
        slot_first.push_back(1'b0);
      end
    end
    kinds_seen[int'(kind)] = 1;
  endfunction

  task automatic check(input logic got, input logic want, input string what);
    checks++;
    if (got !== want) begin
      errors++;
      $error("cycle %0d slot %0d offset %0d: %s is %b, expected %b", cycle, slot_index, offset,
             what, got, want);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned phase;
      bit first;
      longint unsigned expected_count;

      // A new slot starts when the last one is used up
      if (cycle == 0 || offset == slot_phases.size()) begin
        if (cycle != 0) begin
          length_seen[slot_phases.size()] = 1;
          slot_index++;
        end
        offset = 0;
        build_slot(bin_adjust_e'(adjust), int'(adjust_cycles), stimulating);
        playout_now = playout_due;
        playout_due = 1'b0;
      end
      phase = slot_phases[offset];
      first = slot_first[offset];

      check(tick.slot_tick, offset == 0, "slot_tick");
      checks++;
      if (tick.slot_phase !== SlotPhaseW'(phase)) begin
        errors++;
        $error("cycle %0d: slot_phase %0d, expected %0d", cycle, tick.slot_phase, phase);
      end
      check(tick.pdm_clk, (phase % PdmDiv) < PdmDiv / 2, "pdm_clk");
      check(tick.pdm_fall_en, first && (phase % PdmDiv) == PdmDiv / 2 - 1, "pdm_fall_en");
      check(tick.pdm_rise_en, first && (phase % PdmDiv) == PdmDiv - 1, "pdm_rise_en");
      check(tick.chip_en, first && (phase % LinkChipCycles) == FrameStartPhase, "chip_en");
      check(tick.bit_en, first && (phase % LinkBitCycles) == FrameStartPhase, "bit_en");
      check(tick.bt_sample_en, (cycle % 10) == 0, "bt_sample_en");
      check(tick.compute_tick, first && phase == ComputePhase && slot_index == next_compute_slot,
            "compute_tick");
      check(tick.playout_tick, offset == 0 && playout_now, "playout_tick");
      check(bin.slot_tick, offset == 0, "bin.slot_tick");
      check(bin.stimulating, stimulating, "bin.stimulating");

      expected_count = slot_index + ((offset == 0) ? 0 : 1);
      checks++;
      if (tick.slot_count !== TimestampW'(expected_count) || bin.slot_count !== tick.slot_count) begin
        errors++;
        $error("cycle %0d: slot_count %0d, expected %0d", cycle, tick.slot_count, expected_count);
      end
      checks++;
      if (tick.frame_count !== TimestampW'(compute_seen)) begin
        errors++;
        $error("cycle %0d: frame_count %0d, expected %0d", cycle, tick.frame_count, compute_seen);
      end

      // Stimulation during the held phase ends the step
      if (stepped_slot && phase == SlotCycles - 1 && stimulating) begin
        if (!first && slot_phases.size() > offset + 1) step_cut_seen = 1'b1;
        while (slot_phases.size() > offset + 1) begin
          void'(slot_phases.pop_back());
          void'(slot_first.pop_back());
        end
      end

      // Enable spacing, outside slots that take a step
      if (stepped_slot && !first) begin
        step_since_rise = 1'b1;
        step_since_chip = 1'b1;
      end
      if (tick.pdm_rise_en) begin
        if (last_rise != 0 && !step_since_rise) begin
          spacing_checks++;
          if (cycle - last_rise < PdmDiv - 1 || cycle - last_rise > PdmDiv + 1) begin
            errors++;
            $error("cycle %0d: PDM period of %0d cycles", cycle, cycle - last_rise);
          end
        end
        last_rise = cycle;
        step_since_rise = 1'b0;
      end
      if (tick.chip_en) begin
        if (last_chip != 0 && !step_since_chip) begin
          spacing_checks++;
          if (cycle - last_chip < ChipCyclesMin || cycle - last_chip > ChipCyclesMax) begin
            errors++;
            $error("cycle %0d: chip of %0d cycles", cycle, cycle - last_chip);
          end
        end
        last_chip = cycle;
        step_since_chip = 1'b0;
      end

      // The view is read one cycle after the tick
      if (pending_read != 0 && cycle == pending_read) begin
        int unsigned frame;
        frame = frame_from_view();
        next_compute_slot = slot_index + frame;
        spacing_seen[frame] = 1;
      end
      if (first && phase == ComputePhase && slot_index == next_compute_slot) begin
        pending_read = cycle + 1;
        playout_due  = 1'b1;
        compute_seen++;
        ticks_checked++;
      end
      if (offset == 0) playout_now = 1'b0;
      offset++;
      cycle++;
    end
  end

  // Stimulus: map changes on the tick edge, like a bank swap, and at random times
  task automatic wait_compute(input int unsigned count);
    repeat (count) begin
      @(posedge clk);
      while (!tick.compute_tick) @(posedge clk);
    end
  endtask

  task automatic set_on_tick(input logic valid, input int unsigned frame);
    wait_compute(1);
    map_valid <= valid;
    map_frame_slots <= FrameSlotsW'(frame);
  endtask

  // A request is set up after one slot tick and taken at the next one
  task automatic request(input bin_adjust_e kind, input int unsigned cycles, input bit stim);
    @(posedge clk);
    while (!tick.slot_tick) @(posedge clk);
    adjust <= kind;
    adjust_cycles <= BinStepW'(cycles);
    stimulating <= stim;
  endtask

  initial begin
    int unsigned draw;
    rst_n = 1'b0;
    map_valid = 1'b0;
    map_frame_slots = '0;
    stimulating = 1'b0;
    adjust = AdjNone;
    adjust_cycles = '0;
    cycle = 0;
    offset = 0;
    slot_index = 0;
    next_compute_slot = 0;
    playout_due = 1'b0;
    playout_now = 1'b0;
    compute_seen = 0;
    pending_read = 0;
    errors = 0;
    checks = 0;
    ticks_checked = 0;
    last_rise = 0;
    last_chip = 0;
    step_since_rise = 1'b0;
    step_since_chip = 1'b0;
    spacing_checks = 0;
    step_cut_seen = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // No map: 6 slots
    wait_compute(3);

    // Map with F = 48, then 6, then a change in mid-frame
    set_on_tick(1'b1, FrameSlotsMax);
    wait_compute(2);
    set_on_tick(1'b1, FrameSlotsMin);
    wait_compute(2);
    repeat (7000) @(posedge clk);
    map_frame_slots <= 6'd17;
    wait_compute(3);

    // A change one cycle after the tick is not seen until the next frame
    wait_compute(1);
    @(posedge clk);
    map_frame_slots <= 6'd9;
    wait_compute(3);

    // Map withdrawn, then a value below the minimum
    set_on_tick(1'b0, 30);
    wait_compute(2);
    set_on_tick(1'b1, 2);
    wait_compute(2);
    repeat (100) @(posedge clk);

    // Every request once, stimulating and not
    set_on_tick(1'b1, 7);
    for (int unsigned extra = 0; extra <= BinExtendMax; extra++) begin
      request(AdjExtend, extra, 1'b1);
    end
    request(AdjExtend, 7, 1'b1);
    request(AdjShorten, 0, 1'b1);
    request(AdjNone, 0, 1'b1);
    request(AdjShorten, 0, 1'b0);
    request(AdjStep, 1, 1'b0);
    request(AdjStep, 37, 1'b0);
    request(AdjStep, BinStepMax, 1'b0);
    request(AdjStep, 0, 1'b0);
    request(AdjStep, 500, 1'b1);
    request(AdjNone, 0, 1'b0);

    // Stimulation that starts during a step cuts it short
    request(AdjStep, 1000, 1'b0);
    request(AdjNone, 0, 1'b0);
    while (tick.slot_phase != SlotPhaseW'(SlotCycles - 1)) @(posedge clk);
    repeat (200) @(posedge clk);
    stimulating <= 1'b1;
    request(AdjNone, 0, 1'b0);

    // A request withdrawn before the tick has no effect
    @(posedge clk);
    while (!tick.slot_tick) @(posedge clk);
    adjust <= AdjExtend;
    adjust_cycles <= BinStepW'(3);
    repeat (1000) @(posedge clk);
    adjust <= AdjNone;

    // Random requests, with F changing under them
    for (int unsigned slot = 0; slot < RandomSlots; slot++) begin
      draw = $urandom_range(0, 99);
      if (slot % 50 == 25) begin
        map_frame_slots <= FrameSlotsW'($urandom_range(FrameSlotsMin, FrameSlotsMax));
      end
      if (draw < 40) begin
        request(AdjExtend, $urandom_range(0, 3), 1'b1);
      end else if (draw < 60) begin
        request(AdjShorten, 0, 1'b1);
      end else if (draw < 70) begin
        request(AdjStep, $urandom_range(1, 300), $urandom_range(0, 1));
      end else begin
        request(AdjNone, 0, $urandom_range(0, 1));
      end
    end
    request(AdjNone, 0, 1'b0);
    wait_compute(2);
    repeat (100) @(posedge clk);

    if (!spacing_seen.exists(
            NoMapFrameSlots
        ) || !spacing_seen.exists(
            FrameSlotsMax
        ) || !spacing_seen.exists(
            17
        ) || !spacing_seen.exists(
            9
        )) begin
      errors++;
      $error("not every frame length was exercised");
    end
    for (int unsigned length = SlotCyclesMin; length <= SlotCyclesMax; length++) begin
      if (!length_seen.exists(length)) begin
        errors++;
        $error("no slot of %0d cycles", length);
      end
    end
    if (!length_seen.exists(SlotCycles + BinStepMax) || !step_cut_seen) begin
      errors++;
      $error("the longest step or a step cut short was not exercised");
    end
    if (errors == 0 && checks > 0 && ticks_checked > 10 && spacing_checks > 1000) begin
      $display("checked %0d compute ticks, %0d slots, %0d strobes, %0d enable spacings",
               ticks_checked, slot_index, checks, spacing_checks);
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

endmodule
