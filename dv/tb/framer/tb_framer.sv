// Framer testbench with its own Manchester decoder and CRC-16

module tb_framer;
  import blw_pkg::*;

  localparam int NumSlots = 400;
  localparam int ResetSlot = 180;
  localparam int ResetPhase = 1234;
  localparam int WatchdogCycles = (NumSlots + 4) * SlotCycles;
  localparam int LastChip = LinkChipsPerSlot - 1;

  logic clk = 1'b0;
  logic rst_n;
  logic blk_rst_n;
  bit   hold_events;
  always #5 clk = !clk;

  blw_tick_if tick ();
  blw_slot_if slot ();
  blw_cmd_if cmd ();
  blw_map_if playout_map ();
  blw_event_if events ();
  logic mute;
  logic link_tx;

  blw_link_framer dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .blk_rst_ni (blk_rst_n),
      .tick       (tick),
      .slot       (slot),
      .cmd        (cmd),
      .playout_map(playout_map),
      .mute_i     (mute),
      .link_tx_o  (link_tx),
      .events     (events)
  );

  // Reference CRC-16, bit by bit
  function automatic logic [15:0] crc16_bits(input logic [39:0] bits, input int count);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = count - 1; i >= 0; i--) begin
      logic feedback;
      feedback = crc[15] ^ bits[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  function automatic logic [15:0] crc16_ascii_check();
    logic [15:0] crc;
    string text;
    text = "123456789";
    crc  = 16'hFFFF;
    for (int c = 0; c < text.len(); c++) begin
      for (int b = 7; b >= 0; b--) begin
        logic feedback;
        feedback = crc[15] ^ text[c][b];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  // Stimulus state
  int phase;
  int slot_number;
  bit ticking;
  map_fields_t map_now;
  bit map_valid_now;
  bit [23:0] disable_mask;
  int limit_level_of[NumElectrodes];
  bit mute_level;
  int mute_toggle_phase;
  int late_disable_phase = -1;
  bit cmd_pending;
  cmd_body_t cmd_now;
  int cmd_wait;

  // Expected frames, one per slot
  bit expect_valid;
  logic [39:0] expect_head;
  bit slot_stim;
  bit slot_first;
  bit [4:0] slot_electrode;
  bit [7:0] slot_level;
  bit slot_cmd;
  cmd_body_t slot_cmd_body;
  bit cap_stim;
  bit cap_first;
  bit [4:0] cap_electrode;
  bit [7:0] cap_level;
  bit cap_check_ok;
  bit cap_disabled;
  event_t expected_events[$];

  // Decoder
  bit line_armed;
  bit frame_open;
  logic [LinkChipsPerSlot-1:0] chips;
  logic line_prev;
  bit pending_valid;
  logic [39:0] pending_head;

  int checks;
  int errors;
  int n_stim;
  int n_cmd;
  int n_idle;
  int n_check_fail;
  int n_muted_stim;
  int n_equal_limit;
  int n_disabled;
  int n_late_disabled;

  function automatic void fail(string message);
    errors++;
    $error("slot %0d phase %0d: %s", slot_number, phase, message);
  endfunction

  // Random map with charge limits near the products we send
  function automatic void new_map();
    int width;
    map_now = '0;
    map_valid_now = $urandom_range(29, 0) != 0;
    width = $urandom_range(60, 1);
    map_now.phase_width = 8'(width);
    map_now.phase_gap = 8'($urandom_range(20, 0));
    for (int e = 0; e < NumElectrodes; e++) begin
      int limit_level;
      int product;
      limit_level = $urandom_range(255, 40);
      limit_level_of[e] = limit_level;
      product = int'(blw_current_pkg::blw_current(8'(limit_level))) * width;
      map_now.elec[e].enable = $urandom_range(19, 0) != 0;
      map_now.elec[e].c_level = 8'($urandom_range(255, 60));
      map_now.elec[e].t_level = 8'($urandom_range(50, 0));
      case ($urandom_range(
          2, 0
      ))
        0: map_now.elec[e].charge_limit = ChargeW'(product);
        1: map_now.elec[e].charge_limit = ChargeW'(product - 1);
        default: map_now.elec[e].charge_limit = ChargeW'(product + $urandom_range(5000, 0));
      endcase
    end
  endfunction

  // Slot content for the coming slot
  function automatic void new_slot();
    int e;
    slot_stim = $urandom_range(9, 0) < 6;
    slot_first = $urandom_range(5, 0) == 0;
    e = $urandom_range(40, 0) == 0 ? $urandom_range(31, 24) : $urandom_range(23, 0);
    slot_electrode = 5'(e);
    if (e >= NumElectrodes) begin
      slot_level = 8'($urandom_range(255, 0));
    end else begin
      int top;
      top = map_now.elec[e].c_level < limit_level_of[e] ? map_now.elec[e].c_level : limit_level_of[e];
      case ($urandom_range(
          11, 0
      ))
        0: slot_level = map_now.elec[e].c_level;
        1: slot_level = map_now.elec[e].c_level + 8'd1;
        2, 3: slot_level = 8'(limit_level_of[e]);
        4, 5: slot_level = 8'(top);
        6: slot_level = 8'(limit_level_of[e] + 1);
        default: slot_level = 8'($urandom_range(top, 0));
      endcase
    end
  endfunction

  function automatic void drive_inputs();
    bit chip;
    chip = (phase >= FrameStartPhase) && ((phase - FrameStartPhase) % LinkChipCycles == 0) &&
        (phase <= FrameStartPhase + LastChip * LinkChipCycles);
    tick.slot_tick = ticking && phase == 0;
    tick.slot_phase = SlotPhaseW'(phase);
    tick.chip_en = ticking && chip;
    tick.bit_en = ticking && chip && ((phase - FrameStartPhase) % LinkBitCycles == 0);
    tick.compute_tick = 1'b0;
    tick.playout_tick = ticking && phase == 0 && slot_first;
    tick.slot_count = slot_number;
    tick.frame_count = '0;
    tick.bt_sample_en = 1'b0;
    tick.pdm_clk = 1'b0;
    tick.pdm_fall_en = 1'b0;
    tick.pdm_rise_en = 1'b0;

    slot.valid = ticking && phase == 0;
    slot.stim = slot_stim;
    slot.first_slot = slot_first;
    slot.electrode = slot_electrode;
    slot.level = slot_level;

    cmd.valid = cmd_pending;
    cmd.cmd = cmd_now;

    playout_map.valid = map_valid_now;
    playout_map.bank = 1'b0;
    playout_map.fields = map_now;
    playout_map.derived = '0;
    playout_map.elec_disable = disable_mask;

    mute = mute_level;
    events.ready = !hold_events && ($urandom_range(3, 0) != 0);
  endfunction

  // Final check of the captured pulse against the map seen from phase 1
  function automatic void expect_check();
    longint charge;
    int e;
    e = cap_electrode;
    cap_check_ok = map_valid_now && e < NumElectrodes;
    cap_disabled = 1'b0;
    if (cap_check_ok) begin
      charge = longint'(blw_current_pkg::blw_current(cap_level)) * map_now.phase_width;
      cap_check_ok = map_now.elec[e].enable &&
          cap_level <= map_now.elec[e].c_level && charge <= map_now.elec[e].charge_limit;
      if (cap_stim && cap_check_ok && charge == map_now.elec[e].charge_limit) n_equal_limit++;
      cap_disabled = disable_mask[e];
      if (cap_stim && cap_check_ok && cap_disabled) n_disabled++;
    end
    if (cap_stim && !cap_check_ok) begin
      event_t ev;
      ev.code = EvFaultFramer;
      ev.arg = '0;
      ev.arg[12:0] = {cap_electrode, cap_level};
      expected_events.push_back(ev);
      n_check_fail++;
    end
  endfunction

  // Expected frame of the slot, decided at the frame start phase
  function automatic void expect_frame();
    logic [35:0] body;
    bit   [ 1:0] kind;
    kind = FrmIdle;
    body = '0;
    if (cap_stim) begin
      if (!cap_check_ok || cap_disabled) begin
        kind = FrmIdle;
      end else if (mute_level) begin
        n_muted_stim++;
      end else begin
        kind = FrmStim;
        body = {cap_electrode, cap_level, map_now.phase_width, map_now.phase_gap, 1'b0, 6'd0};
        n_stim++;
      end
    end else if (slot_cmd) begin
      kind = FrmCmd;
      body = {slot_cmd_body.seq, slot_cmd_body.opcode, slot_cmd_body.arg, 4'd0};
      n_cmd++;
    end
    if (kind == FrmIdle) n_idle++;
    expect_head  = {cap_first, 1'b0, kind, body};
    expect_valid = 1'b1;
  endfunction

  // Decoded frame against the expectation
  function automatic void check_frame(logic [LinkChipsPerSlot-1:0] frame_chips, logic [39:0] head);
    logic [55:0] data;
    bit violation;
    violation = 1'b0;
    checks++;
    if (frame_chips[LinkChipsPerSlot-1-:16] !== 16'hE355) begin
      fail($sformatf("sync chips %04x", frame_chips[LinkChipsPerSlot-1-:16]));
    end
    for (int b = 0; b < 56; b++) begin
      logic first;
      logic second;
      first  = frame_chips[LinkChipsPerSlot-17-2*b];
      second = frame_chips[LinkChipsPerSlot-18-2*b];
      if (first === second || $isunknown({first, second})) violation = 1'b1;
      data[55-b] = first;
    end
    if (violation) fail("Manchester violation in the data chips");
    if (data[55:16] !== head) begin
      fail($sformatf("frame head %010x, model %010x", data[55:16], head));
    end
    if (data[15:0] !== crc16_bits(data[55:16], 40)) begin
      fail($sformatf("frame CRC %04x, model %04x", data[15:0], crc16_bits(data[55:16], 40)));
    end
  endfunction

  function automatic void reset_all();
    line_armed = 1'b0;
    frame_open = 1'b0;
    pending_valid = 1'b0;
    expect_valid = 1'b0;
  endfunction

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish");
  end

  initial begin
    checks = 0;
    errors = 0;
    phase = 0;
    slot_number = 0;
    ticking = 1'b0;
    disable_mask = '0;
    mute_level = 1'b0;
    mute_toggle_phase = -1;
    cmd_pending = 1'b0;
    cmd_now = '0;
    cmd_wait = 0;
    line_prev = 1'b0;
    reset_all();
    expected_events.delete();
    hold_events = 1'b0;
    new_map();
    new_slot();

    checks++;
    if (crc16_ascii_check() !== 16'h29B1) fail("reference CRC-16 gives the wrong check value");

    rst_n = 1'b0;
    blk_rst_n = 1'b0;
    drive_inputs();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    blk_rst_n = 1'b1;

    // Idle line before the first slot tick
    repeat (300) begin
      drive_inputs();
      #1;
      if (link_tx !== 1'b0) fail("line not low before the first slot");
      @(negedge clk);
    end
    ticking = 1'b1;

    while (slot_number < NumSlots) begin
      bit in_reset;
      in_reset = slot_number == ResetSlot && phase >= ResetPhase && phase < ResetPhase + 5;
      rst_n = !in_reset;

      // The pulse of the slot before the datapath reset fails its check, and its fault
      // event is not taken until after the reset
      hold_events = (slot_number == ResetSlot - 1) ||
          (slot_number == ResetSlot && phase < ResetPhase + 20);

      // Map and disables change right after the slot tick, as the playout view does
      if (phase == 1) begin
        if ($urandom_range(4, 0) == 0) new_map();
        if ($urandom_range(3, 0) == 0) disable_mask[$urandom_range(23, 0)] ^= 1'b1;
        if ($urandom_range(15, 0) == 0) disable_mask = '0;
      end
      if (phase == 1 && slot_number == ResetSlot - 1) map_now.elec[cap_electrode].enable = 1'b0;
      if (phase == 2) begin
        new_slot();
        if (slot_number == ResetSlot - 2) begin
          slot_stim = 1'b1;
          slot_electrode = slot_electrode % 5'(NumElectrodes);
        end
      end
      // A disable written after the framer's check leaves that slot's pulse on the link
      if (phase == late_disable_phase && line_armed && cap_stim && cap_check_ok && !cap_disabled) begin
        disable_mask[cap_electrode] = 1'b1;
        n_late_disabled++;
      end
      if (phase == mute_toggle_phase) mute_level = !mute_level;
      if (phase == 0) begin
        late_disable_phase = ($urandom_range(7, 0) == 0) ? $urandom_range(FrameStartPhase - 1, 2) :
            -1;
        case ($urandom_range(
            5, 0
        ))
          0: mute_toggle_phase = FrameStartPhase + $urandom_range(1, 0) - 1 + $urandom_range(1, 0);
          1: mute_toggle_phase = $urandom_range(SlotCycles - 1, 1);
          default: mute_toggle_phase = -1;
        endcase
      end

      drive_inputs();
      #1;

      if (in_reset) begin
        reset_all();
        checks++;
        if (expected_events.size() == 0) fail("no fault event waits at the datapath reset");
        if (!events.valid || events.evt !== expected_events[0] || events.lost != '0) begin
          fail($sformatf(
               "held fault event in reset: valid %b event %02x arg %06x lost %0d",
               events.valid,
               events.evt.code,
               events.evt.arg,
               events.lost
               ));
        end
        if (link_tx !== 1'b0 && phase > ResetPhase) fail("line not low in reset");
      end else begin
        // Command handshake
        if (slot.valid) begin
          checks++;
          slot_cmd = cmd_pending && !slot_stim;
          slot_cmd_body = cmd_now;
          cap_stim = slot_stim;
          cap_first = slot_first;
          cap_electrode = slot_electrode;
          cap_level = slot_level;
          if (cmd.ready !== !slot_stim)
            fail($sformatf("cmd ready %b with stim %b", cmd.ready, slot_stim));
        end else if (cmd.ready !== 1'b0) begin
          fail("cmd ready outside a slot tick");
        end

        if (phase == 1 && line_armed) expect_check();
        if (phase == FrameStartPhase && line_armed) expect_frame();

        // Line decoder: the line changes only in the cycle after a chip enable
        if (!line_armed) begin
          if (link_tx !== 1'b0) fail("line not low before the first slot after reset");
        end else if (link_tx !== line_prev) begin
          if (!(phase >= FrameStartPhase + 1 && (phase - FrameStartPhase - 1) % LinkChipCycles == 0 &&
                phase <= FrameStartPhase + 1 + LastChip * LinkChipCycles)) begin
            fail("line changed off a chip boundary");
          end
        end
        if (frame_open && phase >= FrameStartPhase + 11 &&
            (phase - FrameStartPhase - 11) % LinkChipCycles == 0) begin
          int chip_index;
          chip_index = (phase - FrameStartPhase - 11) / LinkChipCycles;
          chips[LastChip-chip_index] = link_tx;
          if (chip_index == LastChip) begin
            check_frame(chips, pending_head);
            frame_open = 1'b0;
          end
        end
        if (phase == FrameStartPhase + 1 && line_armed && expect_valid) begin
          frame_open   = 1'b1;
          pending_head = expect_head;
          expect_valid = 1'b0;
        end
        if (slot.valid) line_armed = 1'b1;

        // Events
        if (events.valid && events.ready) begin
          checks++;
          if (expected_events.size() == 0) begin
            fail($sformatf("unexpected event %02x arg %06x", events.evt.code, events.evt.arg));
          end else begin
            event_t ev;
            ev = expected_events.pop_front();
            if (events.evt !== ev)
              fail($sformatf(
                   "event %02x arg %06x, model %02x arg %06x",
                   events.evt.code,
                   events.evt.arg,
                   ev.code,
                   ev.arg
                   ));
          end
        end

        // Supervisor: a command waits until taken, the next comes a few slots later
        if (slot.valid && cmd_pending && cmd.ready) begin
          cmd_pending = 1'b0;
          cmd_wait = $urandom_range(3 * SlotCycles, 0);
        end else if (!cmd_pending) begin
          if (cmd_wait > 0) begin
            cmd_wait--;
          end else begin
            cmd_pending = 1'b1;
            cmd_now = cmd_body_t'({$urandom, 4'($urandom)});
          end
        end
      end
      line_prev = link_tx;

      @(negedge clk);
      phase++;
      if (phase == SlotCycles) begin
        phase = 0;
        slot_number++;
      end
    end

    $display(
        "frames: stim %0d, cmd %0d, idle %0d, failed checks %0d, muted pulses %0d, at limit %0d, disabled %0d, disabled after the check %0d",
        n_stim, n_cmd, n_idle, n_check_fail, n_muted_stim, n_equal_limit, n_disabled,
        n_late_disabled);
    if (n_stim < 20 || n_cmd < 10 || n_idle < 20 || n_check_fail < 5 || n_muted_stim == 0 ||
        n_equal_limit == 0 || n_disabled == 0 || n_late_disabled == 0) begin
      fail("a scenario of the test was never reached");
    end
    if (expected_events.size() != 0) fail("expected events were never sent");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
