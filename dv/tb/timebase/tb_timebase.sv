// Timebase testbench: every strobe against a cycle-count model

module tb_timebase;
  import blw_pkg::*;

  localparam int unsigned MaxCycles = 2_000_000;

  logic clk;
  logic rst_n;

  blw_tick_if tick ();
  blw_map_if map ();

  blw_timebase u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tick(tick),
      .map(map)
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
  longint unsigned cycle;
  longint unsigned next_compute;
  longint unsigned next_playout;
  longint unsigned compute_seen;
  int unsigned errors;
  int unsigned checks;
  int unsigned ticks_checked;
  int unsigned spacing_seen[int unsigned];

  function automatic int unsigned frame_from_view();
    if (!map_valid) return NoMapFrameSlots;
    if (map_frame_slots < FrameSlotsMin) return FrameSlotsMin;
    return map_frame_slots;
  endfunction

  task automatic check(input logic got, input logic want, input string what);
    checks++;
    if (got !== want) begin
      errors++;
      $error("cycle %0d: %s is %b, expected %b", cycle, what, got, want);
    end
  endtask

  longint unsigned last_compute;
  longint unsigned pending_read;

  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned phase;
      longint unsigned slots_seen;
      phase = int'(cycle % SlotCycles);
      check(tick.slot_tick, phase == 0, "slot_tick");
      checks++;
      if (tick.slot_phase !== SlotPhaseW'(phase)) begin
        errors++;
        $error("cycle %0d: slot_phase %0d, expected %0d", cycle, tick.slot_phase, phase);
      end
      check(tick.pdm_clk, (cycle % PdmDiv) < PdmDiv / 2, "pdm_clk");
      check(tick.pdm_fall_en, (cycle % PdmDiv) == PdmDiv / 2 - 1, "pdm_fall_en");
      check(tick.pdm_rise_en, (cycle % PdmDiv) == PdmDiv - 1, "pdm_rise_en");
      check(tick.chip_en, (cycle % LinkChipCycles) == FrameStartPhase, "chip_en");
      check(tick.bit_en, (cycle % LinkBitCycles) == FrameStartPhase, "bit_en");
      check(tick.bt_sample_en, (cycle % 10) == 0, "bt_sample_en");
      check(tick.compute_tick, cycle == next_compute, "compute_tick");
      check(tick.playout_tick, cycle == next_playout, "playout_tick");

      slots_seen = (cycle + SlotCycles - 1) / SlotCycles;
      checks++;
      if (tick.slot_count !== TimestampW'(slots_seen)) begin
        errors++;
        $error("cycle %0d: slot_count %0d, expected %0d", cycle, tick.slot_count, slots_seen);
      end
      checks++;
      if (tick.frame_count !== TimestampW'(compute_seen)) begin
        errors++;
        $error("cycle %0d: frame_count %0d, expected %0d", cycle, tick.frame_count, compute_seen);
      end

      // The view is read one cycle after the tick
      if (pending_read != 0 && cycle == pending_read) begin
        int unsigned frame;
        frame = frame_from_view();
        next_compute = last_compute + longint'(frame) * SlotCycles;
        spacing_seen[frame] = 1;
      end
      if (cycle == next_compute) begin
        last_compute = cycle;
        pending_read = cycle + 1;
        next_playout = cycle - ComputePhase + SlotCycles;
        compute_seen++;
        ticks_checked++;
      end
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

  initial begin
    rst_n = 1'b0;
    map_valid = 1'b0;
    map_frame_slots = '0;
    cycle = 0;
    next_compute = ComputePhase;
    next_playout = '1;
    compute_seen = 0;
    pending_read = 0;
    errors = 0;
    checks = 0;
    ticks_checked = 0;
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
    if (errors == 0 && checks > 0 && ticks_checked > 10) begin
      $display("checked %0d compute ticks, %0d strobes", ticks_checked, checks);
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
