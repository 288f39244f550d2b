// Link supervisor testbench with its own implant, back-frame encoder and CRC-16

module tb_link_super;
  import blw_pkg::*;

  localparam int ChipCycles = 160;
  localparam int BackChips = 96;
  localparam int QuietSlots = 36;
  localparam int RelockRepeat = 36;
  localparam int LinkTimeoutMax = 36;
  localparam int FramesToLock = 4;
  localparam int FailLimit = 15;
  localparam int ReplyDepth = 4;
  localparam int MaxIssues = 256;
  localparam longint WatchdogCycles = 64'd16_000_000;
  localparam int MissingSlots = 8;
  localparam int FramesMax = 255;

  logic clk = 1'b0;
  logic rst_n;
  logic blk_rst_n;
  always #5 clk = !clk;

  blw_tick_if tick ();
  blw_map_if map ();
  blw_cmd_if cmd ();
  blw_link_ctrl_if link_ctrl ();
  blw_event_if evt ();
  logic bt_rx;
  logic bt_line;

  blw_link_super dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .blk_rst_ni(blk_rst_n),
      .tick      (tick),
      .map       (map),
      .bt_rx_i   (bt_line),
      .cmd       (cmd),
      .link_ctrl (link_ctrl),
      .events    (evt)
  );

  // Reference CRC-16/CCITT-FALSE, bit by bit
  function automatic logic [15:0] crc16(input logic [23:0] bits);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 23; i >= 0; i--) begin
      logic feedback;
      feedback = crc[15] ^ bits[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  // Checks
  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%0t: %s", $time, what);
    end
  endtask

  // Timebase
  longint cycle = 0;
  int phase = 0;
  int slot_number = 0;
  // A follower's slot adjustments move the slot tick against the sample enable, so a
  // back frame's strobe can meet any slot phase
  int sample_skew = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    phase <= (phase == SlotCycles - 1) ? 0 : phase + 1;
    if (phase == SlotCycles - 1) slot_number <= slot_number + 1;
  end

  always_comb begin
    tick.pdm_clk = 1'b0;
    tick.pdm_fall_en = 1'b0;
    tick.pdm_rise_en = 1'b0;
    tick.slot_tick = (phase == 0);
    tick.slot_phase = SlotPhaseW'(phase);
    tick.chip_en = 1'b0;
    tick.bit_en = 1'b0;
    tick.bt_sample_en = ((phase + sample_skew) % 10 == 0);
    tick.compute_tick = 1'b0;
    tick.playout_tick = 1'b0;
    tick.slot_count = TimestampW'(slot_number);
    tick.frame_count = '0;
  end

  // Map view
  bit map_valid_now = 1'b0;
  int bt_timeout_now = 0;
  int cmd_timeout_now = 40;
  int cmd_retries_now = 2;

  always_comb begin
    map.valid = map_valid_now;
    map.bank = 1'b0;
    map.fields = '0;
    map.fields.bt_timeout = 8'(bt_timeout_now);
    map.fields.cmd_timeout = 8'(cmd_timeout_now);
    map.fields.cmd_retries = 4'(cmd_retries_now);
    map.fields.imp_low = 16'd10;
    map.fields.imp_high = 16'd200;
    map.derived = '0;
    map.elec_disable = '0;
  end

  function automatic int link_limit();
    if (!map_valid_now || bt_timeout_now == 0 || bt_timeout_now > LinkTimeoutMax)
      return LinkTimeoutMax;
    return bt_timeout_now;
  endfunction

  function automatic int cmd_limit();
    if (!map_valid_now) return 36;
    return (cmd_timeout_now == 0) ? 1 : cmd_timeout_now;
  endfunction

  function automatic int retry_limit();
    return map_valid_now ? cmd_retries_now : 0;
  endfunction

  // Framer stand-in with a pulse in stim_percent of the slots, except idle_slot
  int stim_percent = 0;
  int idle_slot = -1;
  bit slot_stim;

  always @(posedge clk) begin
    if (phase == SlotCycles - 1)
      slot_stim <= (slot_number + 1 != idle_slot) && ($urandom_range(99, 0) < stim_percent);
  end

  assign cmd.ready = tick.slot_tick && !slot_stim;

  // Environment controls
  bit coil_on = 1'b1;
  int fwd_loss_percent = 0;
  bit drop_host_frames = 1'b0;
  bit drop_acks = 1'b0;
  int corrupt_next = 0;
  bit corrupt_chip = 1'b0;
  int ack_delay_frames = 0;
  bit [15:0] impedance_payload[$];

  // Host side: issues in push order
  cmd_opcode_e issue_opcode[MaxIssues];
  logic [23:0] issue_arg[MaxIssues];
  int issue_exec[MaxIssues];
  int issue_tx[MaxIssues];
  int issue_seq[MaxIssues];
  int issue_last_slot[MaxIssues];
  int issue_end[MaxIssues];  // 0 open, 1 done, 2 failed, 3 dropped by reset
  int issues = 0;
  int head_issue = 0;
  bit push_valid = 1'b0;
  cmd_opcode_e push_opcode;
  logic [23:0] push_arg;

  assign link_ctrl.cmd_valid = push_valid;
  assign link_ctrl.cmd_opcode = push_opcode;
  assign link_ctrl.cmd_arg = push_arg;

  cmd_opcode_e push_queue_opcode[$];
  logic [23:0] push_queue_arg[$];

  task automatic push_command(input cmd_opcode_e opcode, input logic [23:0] arg);
    int target;
    target = issues + push_queue_opcode.size() + 1;
    push_queue_opcode.push_back(opcode);
    push_queue_arg.push_back(arg);
    while (issues < target) @(posedge clk);
  endtask

  // One push at a time, recorded at its handshake
  always @(posedge clk) begin
    if (push_valid && link_ctrl.cmd_ready) begin
      issue_opcode[issues] = push_opcode;
      issue_arg[issues] = push_arg;
      issue_exec[issues] = 0;
      issue_tx[issues] = 0;
      issue_seq[issues] = -1;
      issue_last_slot[issues] = 0;
      issue_end[issues] = 0;
      issues++;
      push_valid <= 1'b0;
    end else if (!push_valid && push_queue_opcode.size() > 0) begin
      push_opcode <= push_queue_opcode.pop_front();
      push_arg <= push_queue_arg.pop_front();
      push_valid <= 1'b1;
    end
  end

  // Sequence numbers expected from the rules: 0 after reset, +1 for each new frame
  int next_seq = 0;
  int last_relock_seq = -1;
  int last_relock_slot = -1000;
  int reset_slot = 0;
  int relocks_sent = 0;
  int relock_repeats = 0;
  int host_frames = 0;

  // Forward frame on the air, delivered at the end of its slot
  bit fwd_busy = 1'b0;
  cmd_body_t fwd_frame;
  int fwd_issue;

  // Implant
  bit imp_has_last = 1'b0;
  int imp_last = 0;
  logic [23:0] replies[$];
  int reply_wait[$];
  int duplicates = 0;

  task automatic implant_receive(input cmd_body_t frame, input int issue);
    logic [23:0] head;
    if (frame.opcode == CmdRelock) begin
      imp_has_last = 1'b0;
      for (int i = replies.size() - 1; i >= 0; i--) begin
        if (replies[i][23:20] == BtRelockAck) begin
          replies.delete(i);
          reply_wait.delete(i);
        end
      end
      head = {BtRelockAck, frame.seq, 12'd0, frame.opcode};
      replies.push_front(head);
      reply_wait.push_front(0);
      return;
    end
    if (imp_has_last && frame.seq == 4'(imp_last)) begin
      duplicates++;
      check(issue >= 0 && issue_exec[issue] > 0, $sformatf(
            "issue %0d taken for a repeat of number %0d without being executed", issue, frame.seq));
    end else begin
      imp_has_last = 1'b1;
      imp_last = frame.seq;
      if (issue >= 0) begin
        issue_exec[issue]++;
        check(issue_exec[issue] == 1, $sformatf("issue %0d executed twice", issue));
      end
    end
    if (!drop_acks && replies.size() < ReplyDepth) begin
      replies.push_back({BtAck, frame.seq, 12'd0, frame.opcode});
      reply_wait.push_back(ack_delay_frames);
    end
  endtask

  // Back frame encoder
  logic [BackChips-1:0] chips;
  int chip_index = 0;
  // The implant's clock is not locked to ours; the random case moves it by about 1%
  int chip_cycles = ChipCycles;
  int chip_timer = 0;
  bit line_active = 1'b0;
  logic [23:0] frame_head;
  bit frame_corrupt;
  // The next status frame says the implant is not locked
  bit unlocked_next = 1'b0;
  int frames_valid = 0;
  int frames_corrupt = 0;
  int reports_sent = 0;
  longint last_valid_end = 0;
  // Valid frames since the relock ack of the last RELOCK, -1 when none
  int frames_since_ack = -1;
  // Valid frames in a row as LINK_STATUS shows them
  int frames_in_row = 0;
  longint frame_start_cycle = 0;
  longint reset_end_cycle = 0;
  // Quiet line before the next back frame, to move the frames against the slots
  int gap_cycles = 0;
  int gap_left = 0;

  function automatic logic [BackChips-1:0] encode(input logic [23:0] head);
    logic [BackChips-1:0] line;
    logic [39:0] data;
    data = {head, crc16(head)};
    line = '0;
    line[BackChips-1-:16] = SyncChips;
    for (int b = 0; b < 40; b++) begin
      line[BackChips-17-2*b] = data[39-b];
      line[BackChips-18-2*b] = !data[39-b];
    end
    return line;
  endfunction

  task automatic next_back_frame();
    int pick;
    pick = -1;
    for (int i = 0; i < replies.size(); i++) begin
      if (reply_wait[i] == 0) begin
        pick = i;
        break;
      end
    end
    for (int i = 0; i < reply_wait.size(); i++) if (reply_wait[i] > 0) reply_wait[i]--;
    if (pick >= 0) begin
      frame_head = replies[pick];
      replies.delete(pick);
      reply_wait.delete(pick);
    end else if (impedance_payload.size() > 0) begin
      frame_head = {BtImpedance, 4'd0, impedance_payload.pop_front()};
      reports_sent++;
    end else if (unlocked_next) begin
      frame_head = {BtStatus, 4'd0, 16'd0};
      unlocked_next = 1'b0;
    end else begin
      frame_head = {BtStatus, 4'd0, 16'd1};
    end
    chips = encode(frame_head);
    frame_start_cycle = cycle;
    frame_corrupt = 1'b0;
    if (corrupt_next > 0) begin
      int bit_index;
      corrupt_next--;
      frame_corrupt = 1'b1;
      bit_index = $urandom_range(39, 0);
      if (corrupt_chip) begin
        chips[BackChips-17-2*bit_index] = !chips[BackChips-17-2*bit_index];
      end else begin
        chips[BackChips-17-2*bit_index] = !chips[BackChips-17-2*bit_index];
        chips[BackChips-18-2*bit_index] = !chips[BackChips-18-2*bit_index];
      end
    end
  endtask

  // Frame accounting at the end of each back frame
  task automatic back_frame_done();
    if (frame_corrupt) begin
      frames_corrupt++;
      frames_since_ack = -1;
      frames_in_row = 0;
      return;
    end
    // A frame that began before the end of a reset is not seen whole by the receiver
    if (frame_start_cycle >= reset_end_cycle && frames_in_row < FramesMax) frames_in_row++;
    frames_valid++;
    last_valid_end = cycle;
    if (frame_head[23:20] == BtRelockAck && last_relock_seq >= 0 &&
        frame_head[19:16] == 4'(last_relock_seq)) begin
      frames_since_ack = 0;
    end else if (frames_since_ack >= 0) begin
      frames_since_ack++;
    end
  endtask

  // A frame cut by coil-off after its sync is a frame error at the receiver
  int frames_cut = 0;
  int frames_cut_maybe = 0;

  // Every coil-off in this bench lasts longer than MissingSlots, so the count is 0 after it
  always @(posedge clk) begin
    if (!coil_on) begin
      frames_in_row = 0;
      if (line_active) begin
        if (chip_index > 16) frames_cut++;
        else if (chip_index >= 15) frames_cut_maybe++;
      end
      line_active <= 1'b0;
      bt_rx <= 1'b0;
    end else if (gap_left > 0) begin
      gap_left <= gap_left - 1;
    end else if (line_active && chip_index == BackChips - 1 && chip_timer >= chip_cycles - 1 &&
                 gap_cycles > 0) begin
      line_active <= 1'b0;
      bt_rx <= 1'b0;
      gap_left <= gap_cycles;
      gap_cycles = 0;
    end else if (!line_active || chip_timer >= chip_cycles - 1) begin
      chip_timer <= 0;
      if (!line_active || chip_index == BackChips - 1) begin
        next_back_frame();
        line_active <= 1'b1;
        chip_index <= 0;
        bt_rx <= chips[BackChips-1];
      end else begin
        // The receiver can take the frame in the middle of its last chip
        if (chip_index == BackChips - 2) back_frame_done();
        chip_index <= chip_index + 1;
        bt_rx <= chips[BackChips-2-chip_index];
      end
    end else begin
      chip_timer <= chip_timer + 1;
    end
  end

  // One-sample glitches, one at a random place in every chip of the next
  // glitch_frames frames. The receiver samples every 10 cycles, so a 10-cycle
  // pulse is seen by exactly one sample.
  localparam int GlitchCycles = 10;
  int glitch_frames = 0;
  bit glitch_frame = 1'b0;
  int glitch_at = 0;
  int glitch_left = 0;
  int glitches = 0;

  assign bt_line = bt_rx ^ (glitch_left > 0);

  always @(posedge clk) begin
    if (glitch_left > 0) glitch_left <= glitch_left - 1;
    if (rst_n && coil_on && line_active && chip_timer == 0) begin
      if (chip_index == 0) begin
        glitch_frame <= (glitch_frames > 0);
        if (glitch_frames > 0) glitch_frames <= glitch_frames - 1;
      end
      glitch_at <= $urandom_range(chip_cycles - GlitchCycles - 1, 1);
    end else if (rst_n && coil_on && line_active && glitch_frame && chip_timer == glitch_at) begin
      glitch_left <= GlitchCycles;
      glitches++;
    end
  end

  // Valid frame count, compared in the middle of every good frame. A Manchester
  // violation clears the count at the bad chip, so a corrupted frame is not compared.
  int count_checks = 0;

  always @(posedge clk) begin
    if (rst_n && coil_on && line_active && !frame_corrupt && chip_index == BackChips / 2 &&
        chip_timer == 0) begin
      count_checks++;
      check(int'(link_ctrl.valid_frames) == frames_in_row, $sformatf(
            "valid frames %0d, expected %0d", link_ctrl.valid_frames, frames_in_row));
    end
  end

  // Slot of the last entry into the lost state from another state
  int lost_entry_slot = 0;
  logic [1:0] state_seen = 2'd0;

  always @(posedge clk) begin
    state_seen <= link_ctrl.state;
    if (rst_n && link_ctrl.state == 2'd0 && state_seen != 2'd0) lost_entry_slot <= slot_number;
  end

  // Forward frames and their checks at the transmission slot
  always @(posedge clk) begin
    if (rst_n && tick.slot_tick && fwd_busy) begin
      fwd_busy <= 1'b0;
      if (coil_on && $urandom_range(
              99, 0
          ) >= fwd_loss_percent && !(drop_host_frames && fwd_frame.opcode != CmdRelock)) begin
        implant_receive(fwd_frame, fwd_issue);
      end
    end
    if (rst_n && cmd.valid && cmd.ready) begin
      fwd_busy  <= 1'b1;
      fwd_frame <= cmd.cmd;
      check(cmd.cmd.reserved == '0, "command frame with reserved bits set");
      if (cmd.cmd.opcode == CmdRelock) begin
        fwd_issue <= -1;
        check(link_ctrl.state == 2'd0, "RELOCK sent outside the lost state");
        check(int'(cmd.cmd.seq) == next_seq, $sformatf(
              "RELOCK number %0d, expected %0d", cmd.cmd.seq, next_seq));
        check(slot_number - reset_slot >= QuietSlots, "RELOCK within the quiet time after reset");
        check(slot_number - last_relock_slot >= RelockRepeat || last_relock_slot < lost_entry_slot,
              "RELOCK repeated too early");
        // With every slot idle, an unanswered RELOCK of the same lost spell is repeated
        // exactly 36 slots after it
        if (last_relock_slot >= lost_entry_slot && last_relock_slot >= reset_slot &&
            stim_percent == 0) begin
          check(slot_number - last_relock_slot == RelockRepeat, $sformatf(
                "RELOCK repeated after %0d slots", slot_number - last_relock_slot));
          relock_repeats++;
        end
        last_relock_seq <= cmd.cmd.seq;
        last_relock_slot <= slot_number;
        frames_since_ack <= -1;
        next_seq <= (next_seq + 1) % 16;
        relocks_sent++;
      end else begin
        fwd_issue <= head_issue;
        host_frames++;
        check(link_ctrl.locked, "host command sent while not locked");
        check(head_issue < issues, "command frame without a queued command");
        if (head_issue < issues) begin
          check(cmd.cmd.opcode == issue_opcode[head_issue] && cmd.cmd.arg == issue_arg[head_issue],
                "command frame differs from the queue head");
          if (issue_tx[head_issue] == 0) begin
            check(int'(cmd.cmd.seq) == next_seq, $sformatf(
                  "command number %0d, expected %0d", cmd.cmd.seq, next_seq));
            issue_seq[head_issue] = cmd.cmd.seq;
            next_seq <= (next_seq + 1) % 16;
          end else begin
            check(int'(cmd.cmd.seq) == issue_seq[head_issue], "retry with a new number");
            check(slot_number - issue_last_slot[head_issue] >= cmd_limit(), $sformatf(
                  "retry after %0d slots, timeout %0d",
                  slot_number - issue_last_slot[head_issue],
                  cmd_limit()
                  ));
          end
          issue_tx[head_issue]++;
          issue_last_slot[head_issue] = slot_number;
          check(issue_tx[head_issue] <= 1 + retry_limit(), "more transmissions than retries allow");
        end
      end
    end
  end

  // A host command is never handed over in the cycle that ends the locked state
  bit host_handed = 1'b0;
  int host_handovers = 0;

  always @(posedge clk) begin
    host_handed <= rst_n && cmd.valid && cmd.ready && cmd.cmd.opcode != CmdRelock;
    if (rst_n && host_handed) begin
      host_handovers++;
      check(link_ctrl.locked, "host command handed over in the cycle that ends the lock");
    end
  end

  // First RELOCK after a reset: the 37th slot tick, the first cycle out of reset counted
  int ticks_out_of_reset = 0;
  bit first_relock_due = 1'b1;
  int first_relocks_timed = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      ticks_out_of_reset <= 0;
      first_relock_due   <= 1'b1;
    end else begin
      if (tick.slot_tick) ticks_out_of_reset <= ticks_out_of_reset + 1;
      if (cmd.valid && cmd.ready && cmd.cmd.opcode == CmdRelock && first_relock_due) begin
        first_relock_due <= 1'b0;
        if (stim_percent == 0) begin
          check(ticks_out_of_reset == QuietSlots, $sformatf(
                "first RELOCK at slot tick %0d after reset, expected %0d",
                ticks_out_of_reset + 1,
                QuietSlots + 1
                ));
          first_relocks_timed++;
        end
      end
    end
  end

  // After a command ends, the next queued one goes out in the first idle slot whose tick
  // comes after the cycle of the end (cmd_end is high in the cycle after it)
  bit next_due = 1'b0;
  int next_commands_timed = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      next_due <= 1'b0;
    end else if ((link_ctrl.cmd_end || next_due) && cmd.ready) begin
      if (link_ctrl.locked && link_ctrl.queue_level != '0) begin
        check(cmd.valid && cmd.cmd.opcode != CmdRelock,
              "queued command not sent in the first idle slot after the end of the last");
        next_commands_timed++;
      end
      next_due <= 1'b0;
    end else if (link_ctrl.cmd_end) begin
      next_due <= 1'b1;
    end
  end

  // Events, with random backpressure
  int lost_events = 0;
  int locked_events = 0;
  int crc_events = 0;
  int done_events = 0;
  int failed_events = 0;
  int ready_percent = 100;
  int lost_total = 0;

  always @(posedge clk) begin
    evt.ready <= $urandom_range(99, 0) < ready_percent;
  end

  always @(posedge clk) begin
    if (blk_rst_n) lost_total += int'(evt.lost);
  end

  always @(posedge clk) begin
    if (blk_rst_n && evt.valid && evt.ready) begin
      unique case (evt.evt.code)
        EvLinkLost: lost_events++;
        EvLinkLocked: locked_events++;
        EvBtCrcError: crc_events++;
        EvCmdDone, EvCmdFailed: begin
          check(head_issue < issues, "command event without a command");
          if (head_issue < issues) begin
            check(evt.evt.arg[7:0] == {4'(issue_seq[head_issue]), issue_opcode[head_issue]},
                  "command event argument");
            if (evt.evt.code == EvCmdDone) begin
              done_events++;
              issue_end[head_issue] = 1;
              check(issue_exec[head_issue] == 1, "command done without being executed");
            end else begin
              failed_events++;
              issue_end[head_issue] = 2;
            end
            check(issue_tx[head_issue] >= 1, "command ended before it was sent");
            head_issue++;
          end
        end
        default: check(1'b0, $sformatf("unexpected event code %0h", evt.evt.code));
      endcase
    end
  end

  // Slot ticks since the last valid strobe, which restarts the count in its own cycle
  int ticks_since_valid = 0;

  always @(posedge clk) begin
    if (!rst_n || dut.rx_valid) ticks_since_valid <= 0;
    else if (tick.slot_tick) ticks_since_valid <= ticks_since_valid + 1;
  end

  // Lock rules, watched every cycle
  bit locked_q = 1'b0;
  longint lock_drop_cycle = 0;
  int lock_drop_ticks = 0;
  int lock_drop_phase = 0;
  int lock_rises = 0;
  int lock_drops = 0;

  // A drop that already shows in the first cycle of a soft reset was made before it,
  // and the supervisor logs it
  always @(posedge clk) begin
    if (!rst_n) begin
      if (locked_q && !link_ctrl.locked) lock_drops++;
      locked_q <= 1'b0;
    end else begin
      locked_q <= link_ctrl.locked;
      if (link_ctrl.locked && !locked_q) begin
        lock_rises++;
        check(frames_since_ack >= FramesToLock, $sformatf(
              "locked after %0d valid frames since the relock ack", frames_since_ack));
      end
      if (!link_ctrl.locked && locked_q) begin
        lock_drops++;
        lock_drop_cycle <= cycle;
        lock_drop_ticks <= ticks_since_valid;
        lock_drop_phase <= phase;
      end
      check(link_ctrl.locked == (link_ctrl.state == 2'd2), "locked differs from the state");
      check(link_ctrl.queue_level <= 4, "queue level above 4");
    end
  end

  // Impedance reports
  int reports_seen = 0;
  bit [15:0] report_expect[$];

  always @(posedge clk) begin
    if (rst_n && link_ctrl.report_valid) begin
      reports_seen++;
      check(report_expect.size() > 0, "report without an impedance frame");
      if (report_expect.size() > 0) begin
        bit [15:0] payload;
        payload = report_expect.pop_front();
        check(
            link_ctrl.report_electrode == payload[15:11] &&
                  link_ctrl.report_compliance == payload[10] &&
                  link_ctrl.report_impedance == payload[9:0],
            "report fields");
      end
    end
  end

  // Helpers
  task automatic wait_slots(input int count);
    repeat (count * SlotCycles) @(posedge clk);
  endtask

  task automatic wait_locked(input int max_slots, input string where);
    int waited;
    waited = 0;
    while (!link_ctrl.locked && waited < max_slots * SlotCycles) begin
      @(posedge clk);
      waited++;
    end
    check(link_ctrl.locked, {where, ": no lock"});
  endtask

  task automatic wait_issue_end(input int issue, input int max_slots, input string where);
    int waited;
    waited = 0;
    while (issue_end[issue] == 0 && waited < max_slots * SlotCycles) begin
      @(posedge clk);
      waited++;
    end
    check(issue_end[issue] != 0, {where, ": command did not end"});
  endtask

  // The reset's first cycle is the next one, or the current one with at_once
  task automatic soft_reset(input bit at_once = 1'b0);
    if (!at_once) begin
      @(posedge clk);
      #1;
    end
    rst_n = 1'b0;
    frames_in_row = 0;
    repeat (16) @(posedge clk);
    for (int i = head_issue; i < issues; i++) issue_end[i] = 3;
    head_issue = issues;
    next_seq = 0;
    last_relock_seq = -1;
    frames_since_ack = -1;
    fwd_busy = 1'b0;
    #1 rst_n = 1'b1;
    reset_slot = slot_number;
    reset_end_cycle = cycle;
  endtask

  // Cases
  task automatic case_boot();
    wait_slots(QuietSlots - 2);
    check(relocks_sent == 0, "boot: RELOCK during the quiet time");
    wait_locked(QuietSlots + 40, "boot");
    repeat (8) @(posedge clk);
    check(locked_events == 1, "boot: no LinkLocked event");
  endtask

  task automatic case_command();
    int issue;
    issue = issues;
    push_command(CmdStatusPoll, 24'h00_1234);
    wait_issue_end(issue, 20, "command");
    check(issue_end[issue] == 1, "command: not done");
    check(link_ctrl.cmd_done && !link_ctrl.cmd_failed, "command: LAST_DONE");
    check(link_ctrl.cmd_seq == 4'(issue_seq[issue]), "command: LAST_SEQ");
    check(issue_tx[issue] == 1, "command: sent more than once");
  endtask

  task automatic case_frame_errors();
    int crc_before;
    crc_before   = crc_events;
    corrupt_chip = 1'b0;
    corrupt_next = 2;
    wait_slots(24);
    corrupt_chip = 1'b1;
    corrupt_next = 1;
    wait_slots(12);
    check(crc_events - crc_before == 3, $sformatf(
          "frame_errors: %0d error events for 3 bad frames", crc_events - crc_before));
    check(link_ctrl.locked, "frame_errors: lock lost on isolated errors");
  endtask

  // Three bad frames while the port is stalled: the first error waits, the
  // next two are dropped and counted, and exactly one event is taken later
  task automatic case_event_burst();
    int crc_before;
    int lost_before;
    crc_before = crc_events;
    lost_before = lost_total;
    ready_percent = 0;
    corrupt_chip = 1'b0;
    // Two bad frames, one good one and a third bad one, so the timeout never runs out
    corrupt_next = 2;
    wait (corrupt_next == 0);
    wait_slots(7);
    corrupt_next = 1;
    wait (corrupt_next == 0);
    wait_slots(7);
    check(lost_total - lost_before == 2, $sformatf(
          "event_burst: %0d events counted as lost, 2 expected", lost_total - lost_before));
    check(crc_events == crc_before, "event_burst: event taken while the port stalls");
    ready_percent = 100;
    wait_slots(2);
    check(crc_events - crc_before == 1, $sformatf(
          "event_burst: %0d error events taken after the stall, 1 expected", crc_events - crc_before
          ));
    check(link_ctrl.locked, "event_burst: lock lost on three bad frames");
  endtask

  // A valid status frame with the locked bit clear drops the lock at once, and
  // the link locks again through a RELOCK
  task automatic case_implant_unlocked();
    int lost_before;
    int waited;
    lost_before = lost_events;
    unlocked_next = 1'b1;
    waited = 0;
    while (link_ctrl.locked && waited < 8 * SlotCycles) begin
      @(posedge clk);
      waited++;
    end
    check(!link_ctrl.locked, "implant_unlocked: still locked after the status frame");
    check(!unlocked_next, "implant_unlocked: status frame not sent");
    wait_slots(1);
    check(lost_events == lost_before + 1, "implant_unlocked: no LinkLost event");
    wait_locked(200, "implant_unlocked");
  endtask

  // A glitch in every chip of three frames costs no frame
  task automatic case_glitches();
    int crc_before;
    int valid_before;
    int glitches_before;
    crc_before = crc_events;
    valid_before = int'(link_ctrl.valid_frames);
    glitches_before = glitches;
    corrupt_next = 0;
    glitch_frames = 3;
    wait (glitch_frames == 0);
    wait (!glitch_frame);
    wait_slots(1);
    check(glitches - glitches_before == 3 * BackChips, $sformatf(
          "glitches: %0d glitches injected, %0d expected", glitches - glitches_before, 3 * BackChips
          ));
    check(crc_events == crc_before, $sformatf("glitches: %0d error events", crc_events - crc_before
          ));
    check(
        int'(link_ctrl.valid_frames) >= valid_before + 3 || link_ctrl.valid_frames == '1, $sformatf(
        "glitches: valid frames in a row went from %0d to %0d", valid_before, link_ctrl.valid_frames
        ));
    check(link_ctrl.locked, "glitches: lock lost");
  endtask

  // A missing frame clears the count 8 slots after the last valid one, and not before
  task automatic case_missing_frame();
    int held;
    while (!(line_active && chip_index == 2 && !frame_corrupt)) @(posedge clk);
    held = link_ctrl.valid_frames;
    check(held > 0 && held == frames_in_row, $sformatf(
          "missing_frame: %0d valid frames before the gap, expected %0d", held, frames_in_row));
    coil_on = 1'b0;
    // The receiver takes the last frame within its last chip, which began at last_valid_end
    while (cycle < last_valid_end + (MissingSlots - 1) * SlotCycles - 200) @(posedge clk);
    check(int'(link_ctrl.valid_frames) == held, "missing_frame: count cleared too early");
    while (cycle < last_valid_end + MissingSlots * SlotCycles + 400) @(posedge clk);
    check(link_ctrl.valid_frames == 0, "missing_frame: count kept over a missing frame");
    check(link_ctrl.locked, "missing_frame: lock lost within the timeout");
    coil_on = 1'b1;
    wait_slots(14);
    check(link_ctrl.valid_frames >= 1, "missing_frame: no count after the gap");
  endtask

  // 255 good frames in a row and more: the count saturates, and a bad frame clears it
  task automatic case_saturate();
    corrupt_next = 0;
    wait_slots((FramesMax + 4) * 6);
    check(link_ctrl.valid_frames == 8'(FramesMax), $sformatf(
          "saturate: %0d valid frames after %0d good ones", link_ctrl.valid_frames, frames_in_row));
    wait_slots(13);
    check(link_ctrl.valid_frames == 8'(FramesMax), "saturate: count left 255");
    corrupt_chip = 1'b0;
    corrupt_next = 1;
    while (corrupt_next > 0) @(posedge clk);
    // Middle of the bad frame, then the middle of the next one
    while (!(line_active && chip_index == BackChips / 2)) @(posedge clk);
    check(link_ctrl.valid_frames == 8'(FramesMax), "saturate: count changed inside a frame");
    // Two chips after the bad frame, before a missing frame could clear the count
    while (!(line_active && chip_index == 2)) @(posedge clk);
    check(link_ctrl.valid_frames == 0, "saturate: a bad frame did not clear the count");
    while (!(line_active && chip_index == BackChips / 2)) @(posedge clk);
    while (!(line_active && chip_index == 0)) @(posedge clk);
    while (!(line_active && chip_index == BackChips / 2)) @(posedge clk);
    check(link_ctrl.valid_frames == 1, "saturate: count did not restart at 1");
  endtask

  task automatic case_report();
    for (int e = 0; e < 3; e++) begin
      bit [15:0] payload;
      payload = {5'(e * 7 + 1), 1'(e % 2), 10'($urandom_range(1023, 0))};
      impedance_payload.push_back(payload);
      report_expect.push_back(payload);
    end
    wait_slots(30);
    check(report_expect.size() == 0, "report: reports missing");
  endtask

  task automatic case_retries_to_failure();
    int issue;
    cmd_timeout_now = 8;
    cmd_retries_now = 2;
    drop_acks = 1'b1;
    issue = issues;
    push_command(CmdMeasSetup, 24'hABCDEF);
    wait_issue_end(issue, 60, "retries");
    check(issue_end[issue] == 2, "retries: command did not fail");
    check(issue_tx[issue] == 3, $sformatf("retries: %0d transmissions", issue_tx[issue]));
    check(issue_exec[issue] == 1, "retries: implant did not run it exactly once");
    check(link_ctrl.cmd_failed && !link_ctrl.cmd_done, "retries: LAST_FAILED");
    drop_acks = 1'b0;
  endtask

  task automatic case_waiting();
    int issue;
    stim_percent = 100;
    wait_slots(1);
    issue = issues;
    push_command(CmdStatusPoll, 24'h000001);
    wait_slots(10);
    check(issue_tx[issue] == 0, "waiting: command sent in a pulse slot");
    check(link_ctrl.cmd_waiting, "waiting: WAITING not set");
    stim_percent = 0;
    wait_issue_end(issue, 20, "waiting");
    check(issue_end[issue] == 1, "waiting: not done");
    check(!link_ctrl.cmd_waiting, "waiting: WAITING still set");
  endtask

  task automatic case_coil_off();
    int issue;
    int queued;
    longint off_cycle;
    longint drop_delay;
    int lost_before;
    lost_before = lost_events;
    drop_acks = 1'b1;
    cmd_timeout_now = 200;
    issue = issues;
    push_command(CmdStatusPoll, 24'h000002);
    wait_slots(3);
    queued = issues;
    push_command(CmdMeasSetup, 24'h000003);
    off_cycle = cycle;
    coil_on   = 1'b0;
    wait_slots(link_limit() + 3);
    check(!link_ctrl.locked, "coil_off: still locked");
    drop_delay = lock_drop_cycle - last_valid_end;
    check(
        drop_delay >= longint'(link_limit() - 1) * SlotCycles &&
              drop_delay <= longint'(link_limit() + 1) * SlotCycles,
        $sformatf("coil_off: lock dropped %0d cycles after the last valid frame", drop_delay));
    // The state changes at the end of the tick cycle, seen one cycle later
    check(lock_drop_ticks == link_limit() && lock_drop_phase == 1, $sformatf(
          "coil_off: lock dropped at phase %0d after %0d slot ticks, timeout %0d (field %0d)",
          lock_drop_phase - 1,
          lock_drop_ticks,
          link_limit(),
          bt_timeout_now
          ));
    check(lock_drop_cycle - off_cycle <= 2 * 61440 * 2, "coil_off: not muted within 2 ms");
    check(issue_end[issue] == 2, "coil_off: waiting command did not fail");
    check(issue_end[queued] == 0, "coil_off: queued command left the queue");
    check(lost_events == lost_before + 1, "coil_off: no LinkLost event");
    drop_acks = 1'b0;
    wait_slots(50);
    check(!link_ctrl.locked, "coil_off: locked with the coil off");
    coil_on   = 1'b1;
    off_cycle = cycle;
    wait_locked(120, "coil_off restore");
    check(cycle - off_cycle <= 20 * 61440, "coil_off: no lock within 20 ms of restoration");
    wait_issue_end(queued, 20, "coil_off queued");
    check(issue_end[queued] == 1, "coil_off: queued command not done after re-lock");
    cmd_timeout_now = 40;
  endtask

  // Soft reset while a relock ack is on its way, then a new command
  task automatic case_reset_no_quiet();
    int issue;
    int relocks;
    issue = issues;
    push_command(CmdStatusPoll, 24'h000004);
    wait_issue_end(issue, 20, "reset_no_quiet first");
    soft_reset();
    check(link_ctrl.state == 2'd0, "reset_no_quiet: not lost after reset");
    relocks = relocks_sent;
    // Let the first RELOCK go out and reset again before its ack comes back
    while (relocks_sent == relocks) @(posedge clk);
    wait_slots(2);
    soft_reset();
    wait_slots(QuietSlots - 1);
    check(link_ctrl.state == 2'd0, "reset_no_quiet: left the lost state on an old ack");
    wait_locked(QuietSlots + 60, "reset_no_quiet");
    issue = issues;
    push_command(CmdStatusPoll, 24'h000005);
    wait_issue_end(issue, 20, "reset_no_quiet new command");
    check(issue_end[issue] == 1 && issue_exec[issue] == 1,
          "reset_no_quiet: new command after reset not run");
  endtask

  // Fifteen failures in a row force a re-lock, and the next command still runs
  task automatic case_fail_no_relock();
    int drops_before;
    int issue;
    drops_before = lock_drops;
    cmd_timeout_now = 2;
    cmd_retries_now = 0;
    drop_host_frames = 1'b1;
    for (int n = 0; n < FailLimit; n++) begin
      issue = issues;
      push_command(CmdStatusPoll, 24'(n));
      wait_issue_end(issue, 10, "fail_no_relock");
      check(issue_end[issue] == 2, "fail_no_relock: command did not fail");
    end
    wait_slots(1);
    check(lock_drops == drops_before + 1, "fail_no_relock: no re-lock after 15 failures");
    drop_host_frames = 1'b0;
    wait_locked(QuietSlots + 60, "fail_no_relock");
    cmd_timeout_now = 40;
    issue = issues;
    push_command(CmdStatusPoll, 24'h000100);
    wait_issue_end(issue, 45, "fail_no_relock last");
    check(issue_end[issue] == 1 && issue_exec[issue] == 1, "fail_no_relock: last command not run");
    cmd_timeout_now = 40;
    cmd_retries_now = 2;
  endtask

  // Acks that arrive after the timeout: retries are repeats and late acks are ignored
  task automatic case_untimed_retry();
    int first;
    cmd_timeout_now = 3;
    cmd_retries_now = 3;
    ack_delay_frames = 2;
    first = issues;
    for (int n = 0; n < 4; n++) push_command(CmdStatusPoll, 24'(16 + n));
    for (int n = 0; n < 4; n++) begin
      wait_issue_end(first + n, 60, "untimed_retry");
      check(issue_exec[first+n] <= 1, "untimed_retry: executed twice");
    end
    ack_delay_frames = 0;
    wait_slots(30);
    cmd_timeout_now = 40;
    cmd_retries_now = 2;
  endtask

  // A command waits behind pulses until the idle slot s whose tick loses the link by
  // silence. It must not go out in s, and goes out once after the re-lock with a new number.
  task automatic case_loss_tick_silence();
    int issue;
    int loss_slot;
    int lost_before;
    int drops_before;
    lost_before  = lost_events;
    drops_before = lock_drops;
    stim_percent = 100;
    wait_slots(2);
    @(posedge clk iff dut.rx_valid);
    loss_slot = slot_number + link_limit();
    idle_slot = loss_slot;
    // Off early in the next frame, so no frame is cut after its sync
    wait (line_active && chip_index == 2);
    coil_on = 1'b0;
    while (slot_number < loss_slot - 4) @(posedge clk);
    issue = issues;
    push_command(CmdMeasSetup, 24'h0000A5);
    while (slot_number < loss_slot) @(posedge clk);
    check(link_ctrl.locked, "loss_tick_silence: lock lost before the tick of the idle slot");
    while (phase != 2) @(posedge clk);
    check(!link_ctrl.locked && lock_drops == drops_before + 1 && lock_drop_phase == 1,
          "loss_tick_silence: lock not lost at the tick of the idle slot");
    check(issue_tx[issue] == 0, "loss_tick_silence: command sent in the slot that loses the link");
    check(issue_end[issue] == 0 && link_ctrl.queue_level == 1,
          "loss_tick_silence: command left the queue at the loss");
    stim_percent = 0;
    idle_slot = -1;
    coil_on = 1'b1;
    wait_locked(120, "loss_tick_silence");
    check(lost_events == lost_before + 1, "loss_tick_silence: no LinkLost event");
    wait_issue_end(issue, 50, "loss_tick_silence");
    check(issue_end[issue] == 1 && issue_tx[issue] == 1 && issue_exec[issue] == 1,
          "loss_tick_silence: command not done once after the re-lock");
  endtask

  // The same with a status frame whose locked bit is clear and whose valid strobe falls
  // on the tick of the idle slot. The frames are moved onto the tick first: the sample
  // enable sets the strobe's cycle within ten, and a quiet gap before a frame the rest.
  task automatic case_loss_tick_unlocked();
    int issue;
    int loss_slot;
    int lost_before;
    int strobe_phase;
    int drops_before;
    lost_before  = lost_events;
    drops_before = lock_drops;
    strobe_phase = -1;
    for (int tries = 0; tries < 8 && strobe_phase != 0; tries++) begin
      @(posedge clk iff dut.rx_valid);
      strobe_phase = phase;
      if (strobe_phase % 10 != 0) begin
        gap_cycles = 10;
        wait (gap_left > 0);
        sample_skew = (sample_skew + strobe_phase) % 10;
      end else if (strobe_phase != 0) begin
        // The line starts the frame after the gap one cycle later still
        gap_cycles = SlotCycles - strobe_phase - 1;
      end
    end
    check(strobe_phase == 0, "loss_tick_unlocked: back frames not moved onto the slot tick");
    // Frames now follow every 6 slots at phase 0, and the next one says unlocked
    unlocked_next = 1'b1;
    loss_slot = slot_number + 6;
    idle_slot = loss_slot;
    stim_percent = 100;
    while (slot_number < loss_slot - 4) @(posedge clk);
    issue = issues;
    push_command(CmdMeasSetup, 24'h0000A6);
    while (slot_number < loss_slot) @(posedge clk);
    check(link_ctrl.locked, "loss_tick_unlocked: lock lost before the tick of the idle slot");
    while (phase != 2) @(posedge clk);
    check(
        !link_ctrl.locked && lock_drops == drops_before + 1 && lock_drop_phase == 1 &&
              !unlocked_next,
        "loss_tick_unlocked: lock not lost at the tick of the idle slot");
    check(issue_tx[issue] == 0, "loss_tick_unlocked: command sent in the slot that loses the link");
    check(issue_end[issue] == 0 && link_ctrl.queue_level == 1,
          "loss_tick_unlocked: command left the queue at the loss");
    stim_percent = 0;
    idle_slot = -1;
    wait_locked(200, "loss_tick_unlocked");
    check(lost_events == lost_before + 1, "loss_tick_unlocked: no LinkLost event");
    wait_issue_end(issue, 50, "loss_tick_unlocked");
    check(issue_end[issue] == 1 && issue_tx[issue] == 1 && issue_exec[issue] == 1,
          "loss_tick_unlocked: command not done once after the re-lock");
  endtask

  // A CRC error found just before a soft reset shows in the reset's first cycle, and
  // is still logged once
  task automatic case_crc_at_reset();
    int crc_before;
    int waited;
    crc_before   = crc_events;
    corrupt_chip = 1'b0;
    corrupt_next = 1;
    wait (corrupt_next == 0);
    waited = 0;
    do begin
      @(negedge clk);
      if (++waited > 10 * SlotCycles) $fatal(1, "crc_at_reset: no frame error");
    end while (!dut.rx_error);
    soft_reset(1'b1);
    wait_slots(2);
    check(
        crc_events - crc_before == 1, $sformatf(
        "crc_at_reset: %0d error events for the bad frame before the reset", crc_events - crc_before
        ));
    wait_locked(QuietSlots + 60, "crc_at_reset");
  endtask

  // The lock ends by an unlocked status frame in the cycle before a soft reset, or in
  // the reset's first cycle. The first is our loss and logs LinkLost once. The second is
  // the reset's, and control logs it.
  task automatic case_unlocked_at_reset(input bit in_reset);
    int lost_before;
    int waited;
    lost_before   = lost_events;
    unlocked_next = 1'b1;
    wait (!unlocked_next);
    waited = 0;
    do begin
      @(negedge clk);
      if (++waited > 10 * SlotCycles) $fatal(1, "unlocked_at_reset: no status frame");
    end while (!dut.rx_valid);
    check(link_ctrl.locked, "unlocked_at_reset: not locked at the status frame");
    soft_reset(in_reset);
    wait_slots(1);
    check(lost_events - lost_before == (in_reset ? 0 : 1), $sformatf(
          "unlocked_at_reset: %0d LinkLost events, reset in the strobe's cycle %0d",
          lost_events - lost_before,
          in_reset
          ));
    wait_locked(QuietSlots + 60, "unlocked_at_reset");
  endtask

  // The lock ends by silence in the cycle before a soft reset, and LinkLost is logged once
  task automatic case_silence_at_reset();
    int lost_before;
    int waited;
    lost_before = lost_events;
    wait (line_active && chip_index == 2);
    coil_on = 1'b0;
    waited  = 0;
    do begin
      @(negedge clk);
      if (++waited > (LinkTimeoutMax + 8) * SlotCycles) $fatal(1, "silence_at_reset: no timeout");
    end while (!(tick.slot_tick && !dut.rx_valid && ticks_since_valid + 1 >= link_limit()));
    check(link_ctrl.locked, "silence_at_reset: not locked at the timeout");
    soft_reset();
    coil_on = 1'b1;
    wait_slots(1);
    check(lost_events - lost_before == 1, $sformatf(
          "silence_at_reset: %0d LinkLost events", lost_events - lost_before));
    wait_locked(QuietSlots + 60, "silence_at_reset");
  endtask

  // A late ack ends a command whose retry waits for an idle slot. The next command takes
  // its place on the port, and no retry frame goes out.
  task automatic case_late_ack_waiting_retry();
    int first;
    int second;
    cmd_timeout_now = 32;
    cmd_retries_now = 1;
    ack_delay_frames = 7;
    first = issues;
    push_command(CmdStatusPoll, 24'h000007);
    while (issue_exec[first] == 0) @(posedge clk);
    ack_delay_frames = 0;
    stim_percent = 100;
    while (slot_number < issue_last_slot[first] + cmd_limit() + 2) @(posedge clk);
    check(link_ctrl.cmd_waiting, "late_ack: retry not waiting");
    second = issues;
    push_command(CmdMeasSetup, 24'h000008);
    wait_issue_end(first, 30, "late_ack");
    check(issue_end[first] == 1 && issue_tx[first] == 1 && issue_exec[first] == 1,
          "late_ack: first command not done by its late ack");
    wait_slots(2);
    check(issue_tx[second] == 0, "late_ack: next command sent in a pulse slot");
    stim_percent = 0;
    wait_issue_end(second, 40, "late_ack next");
    check(issue_end[second] == 1 && issue_tx[second] == 1 && issue_exec[second] == 1,
          "late_ack: next command not done");
    check(issue_tx[first] == 1, "late_ack: retry frame sent after the ack");
    cmd_timeout_now = 40;
    cmd_retries_now = 2;
  endtask

  // Random losses on both sides with pulses and pushes
  task automatic case_random(input int slots);
    fwd_loss_percent = 10;
    stim_percent = 40;
    ready_percent = 60;
    cmd_timeout_now = 36;
    cmd_retries_now = 2;
    for (int s = 0; s < slots; s++) begin
      if (s % 50 == 0) chip_cycles = ChipCycles - 2 + 2 * $urandom_range(2, 0);
      if ($urandom_range(99, 0) < 4) corrupt_next = 1;
      corrupt_chip = $urandom_range(1, 0);
      if ($urandom_range(99, 0) < 8 && link_ctrl.cmd_ready)
        push_command(($urandom_range(1, 0) != 0) ? CmdStatusPoll : CmdMeasSetup, 24'($urandom_range(
                     65535, 0)));
      wait_slots(1);
    end
    fwd_loss_percent = 0;
    stim_percent = 0;
    ready_percent = 100;
    chip_cycles = ChipCycles;
    wait_slots(200);
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: testbench did not finish");
  end

  initial begin
    rst_n = 1'b0;
    blk_rst_n = 1'b0;
    bt_rx = 1'b0;
    evt.ready = 1'b1;
    repeat (20) @(posedge clk);
    #1 rst_n = 1'b1;
    blk_rst_n  = 1'b1;
    reset_slot = slot_number;

    $display("%0t: boot", $time);
    case_boot();
    map_valid_now  = 1'b1;
    bt_timeout_now = 24;
    $display("%0t: command", $time);
    case_command();
    $display("%0t: frame_errors", $time);
    case_frame_errors();
    $display("%0t: implant_unlocked", $time);
    case_implant_unlocked();
    $display("%0t: glitches", $time);
    case_glitches();
    $display("%0t: missing_frame", $time);
    case_missing_frame();
    $display("%0t: report", $time);
    case_report();
    $display("%0t: retries_to_failure", $time);
    case_retries_to_failure();
    $display("%0t: waiting", $time);
    case_waiting();
    $display("%0t: coil_off", $time);
    case_coil_off();
    // The shortest advised timeout, and one above 36 that counts as 36
    bt_timeout_now = 12;
    case_coil_off();
    bt_timeout_now = 200;
    case_coil_off();
    bt_timeout_now = 24;
    $display("%0t: reset_no_quiet", $time);
    case_reset_no_quiet();
    $display("%0t: fail_no_relock", $time);
    case_fail_no_relock();
    $display("%0t: untimed_retry", $time);
    case_untimed_retry();
    $display("%0t: loss_tick_silence", $time);
    case_loss_tick_silence();
    $display("%0t: loss_tick_unlocked", $time);
    case_loss_tick_unlocked();
    $display("%0t: crc_at_reset", $time);
    case_crc_at_reset();
    $display("%0t: unlocked_at_reset", $time);
    case_unlocked_at_reset(1'b0);
    case_unlocked_at_reset(1'b1);
    $display("%0t: silence_at_reset", $time);
    case_silence_at_reset();
    $display("%0t: late_ack_waiting_retry", $time);
    case_late_ack_waiting_retry();
    $display("%0t: random", $time);
    case_random(400);
    $display("%0t: saturate", $time);
    case_saturate();
    $display("%0t: event_burst", $time);
    wait_locked(200, "event_burst");
    case_event_burst();

    // Totals
    check(lost_events == lock_drops, $sformatf(
          "%0d LinkLost events for %0d lock drops", lost_events, lock_drops));
    check(locked_events == lock_rises, $sformatf(
          "%0d LinkLocked events for %0d lock rises", locked_events, lock_rises));
    check(lost_total == 2, $sformatf("%0d events lost, only the 2 of the burst expected", lost_total
          ));
    check(
        crc_events + lost_total >= frames_corrupt + frames_cut &&
              crc_events + lost_total <= frames_corrupt + frames_cut + frames_cut_maybe,
        $sformatf(
        "%0d error events for %0d bad and %0d cut frames", crc_events, frames_corrupt, frames_cut));
    check(reports_seen == reports_sent, "reports lost");
    check(count_checks > 400, $sformatf("only %0d valid frame count checks", count_checks));
    check(relock_repeats > 0, "no unanswered RELOCK was repeated");
    check(first_relocks_timed > 1, "no first RELOCK after a reset was timed");
    check(next_commands_timed > 0, "no command after the end of another was timed");
    check(host_handovers == host_frames, "host handovers and host frames differ");
    check(
        done_events + failed_events == head_issue - (issues - head_issue > 0 ? 0 : 0) -
              count_dropped(),
        "command events do not match the commands");
    $display(
        "frames %0d valid %0d bad, relocks %0d (%0d repeats timed), host frames %0d, duplicates %0d",
        frames_valid, frames_corrupt, relocks_sent, relock_repeats, host_frames, duplicates);
    $display("first RELOCKs timed %0d, commands timed after an end %0d", first_relocks_timed,
             next_commands_timed);
    $display("commands %0d: %0d done, %0d failed; checks %0d, errors %0d", issues, done_events,
             failed_events, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

  function automatic int count_dropped();
    int n;
    n = 0;
    for (int i = 0; i < issues; i++) if (issue_end[i] == 3) n++;
    return n;
  endfunction

endmodule
