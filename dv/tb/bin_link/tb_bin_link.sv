// Binaural link testbench: two link units on their own clocks, crossed through a modem

module tb_bin_link;
  import blw_pkg::*;
  import blw_bin_pkg::*;
  import tb_bin_model_pkg::*;

  localparam longint LeaderHalfPeriod = 50_000;
  localparam real CyclesPerMs = 61_440.0;
  localparam real PullInStimulatingMs = 60.0;
  localparam real PullInQuietMs = 1.0;
  localparam longint WatchdogCycles = 9_000_000;
  localparam int LockedSlotsToSettle = 20;
  localparam int MailPhase = 1000;
  localparam int SweepChip = 40;
  localparam int SweepDownCount = 8;
  localparam int WindowDownCount = 15;
  localparam int WindowResetHold = 50;
  localparam int EnableOffSlots = 6;
  localparam int RestartGridShift = 3;
  localparam int RestartCutSlots = 6;
  localparam int StrobeToStateCycles = 5;

  // Run parameters written by gen.py
  int stimulating_pull_in;
  int ppm;
  int delay_cycles;
  int offset_cycles;
  int down_count;
  int start_error;
  int flip_permille;
  int reset_leader;
  int reset_follower;
  int mismatch;
  int sweep_side;
  int traffic_slots;
  int tick_sweep;
  int sweep_step;

  function automatic void read_parameters();
    int fd;
    string key;
    int value;
    fd = $fopen("run.txt", "r");
    if (fd == 0) $fatal(1, "run.txt is missing, run gen.py first");
    while ($fscanf(
        fd, "%s %d\n", key, value
    ) == 2) begin
      case (key)
        "stimulating_pull_in": stimulating_pull_in = value;
        "ppm": ppm = value;
        "delay_cycles": delay_cycles = value;
        "offset_cycles": offset_cycles = value;
        "down_count": down_count = value;
        "start_error": start_error = value;
        "flip_permille": flip_permille = value;
        "reset_leader": reset_leader = value;
        "reset_follower": reset_follower = value;
        "mismatch": mismatch = value;
        "sweep_side": sweep_side = value;
        "traffic_slots": traffic_slots = value;
        "tick_sweep": tick_sweep = value;
        "sweep_step": sweep_step = value;
        default: $fatal(1, "run.txt: unknown key %s", key);
      endcase
    end
    $fclose(fd);
  endfunction

  // Clocks, the follower's off by ppm
  longint half_period[NumSides];
  logic   clk_a;
  logic   clk_b;

  initial begin
    clk_a = 0;
    #1;
    forever #(half_period[0]) clk_a = !clk_a;
  end

  // In the tick sweep both clocks run at one rate, so the follower's edges are placed a
  // quarter period after the leader's to keep the modem's output clear of them
  initial begin
    clk_b = 0;
    #1;
    if (tick_sweep != 0) #(half_period[1] / 2);
    forever #(half_period[1]) clk_b = !clk_b;
  end

  // Configuration of both sides
  logic rst_a_n;
  logic rst_b_n;
  logic enable_a;
  logic enable_b;
  bin_role_e role_a;
  bin_role_e role_b;
  logic [BinDownSlotsW-1:0] down_slots;
  logic [BinModemDelayW-1:0] modem_delay;
  logic signed [BinOffsetW-1:0] offset;
  logic stimulating_a;
  logic stimulating_b;
  logic agc_link;
  logic line_a;
  logic line_b;
  logic rx_a;
  logic rx_b;

  tb_bin_side #(
      .Side(0)
  ) side_a (
      .clk        (clk_a),
      .rst_n      (rst_a_n),
      .enable     (enable_a),
      .role       (role_a),
      .down_slots (down_slots),
      .modem_delay(modem_delay),
      .offset     (offset),
      .stimulating(stimulating_a),
      .agc_link   (agc_link),
      .rx_i       (rx_a),
      .line_o     (line_a)
  );

  tb_bin_side #(
      .Side(1)
  ) side_b (
      .clk        (clk_b),
      .rst_n      (rst_b_n),
      .enable     (enable_b),
      .role       (role_b),
      .down_slots (down_slots),
      .modem_delay(modem_delay),
      .offset     (offset),
      .stimulating(stimulating_b),
      .agc_link   (agc_link),
      .rx_i       (rx_b),
      .line_o     (line_b)
  );

  // Modem delay lines, one per direction
  longint delay_time;
  longint ab_due[$];
  logic ab_value[$];
  longint ba_due[$];
  logic ba_value[$];
  event ab_kick;
  event ba_kick;

  always @(line_a) begin
    ab_due.push_back($time + delay_time);
    ab_value.push_back(line_a);
    ->ab_kick;
  end

  always @(line_b) begin
    ba_due.push_back($time + delay_time);
    ba_value.push_back(line_b);
    ->ba_kick;
  end

  initial begin
    rx_b = 0;
    forever begin
      if (ab_due.size() == 0) @(ab_kick);
      if (ab_due.size() > 0) begin
        if (ab_due[0] > $time) #(ab_due[0] - $time);
        rx_b = ab_value.pop_front();
        void'(ab_due.pop_front());
      end
    end
  end

  initial begin
    rx_a = 0;
    forever begin
      if (ba_due.size() == 0) @(ba_kick);
      if (ba_due.size() > 0) begin
        if (ba_due[0] > $time) #(ba_due[0] - $time);
        rx_a = ba_value.pop_front();
        void'(ba_due.pop_front());
      end
    end
  end

  // Cycle watchdog on the leader clock
  longint cycles_a;
  always @(posedge clk_a) begin
    cycles_a++;
    if (cycles_a > WatchdogCycles) begin
      $error("cycle watchdog: %0d leader cycles", cycles_a);
      report();
      $fatal(1, "TEST FAILED");
    end
  end

  // Helpers
  task automatic slots_a(input int count);
    repeat (count) @(posedge clk_a iff side_a.tick.slot_tick);
  endtask

  task automatic slots_b(input int count);
    repeat (count) @(posedge clk_b iff side_b.tick.slot_tick);
  endtask

  function automatic real cycles_to_ms(input real time_span);
    return time_span / board.period[0] / CyclesPerMs;
  endfunction

  // The register block takes a new role only while the link is disabled, so each side
  // whose role changes is disabled for a few slots around the change
  task automatic change_roles(input bin_role_e first, input bin_role_e second);
    bit change_a;
    bit change_b;
    change_a = role_a != first;
    change_b = role_b != second;
    if (change_a) enable_a <= 0;
    if (change_b) enable_b <= 0;
    slots_a(2);
    set_roles(first, second);
    slots_a(1);
    if (change_a) enable_a <= 1;
    if (change_b) enable_b <= 1;
  endtask

  // Register inputs change with nonblocking assignments, so that no flop of a side
  // sees the old value while another sees the new one at the same edge
  task automatic set_roles(input bin_role_e first, input bin_role_e second);
    role_a <= first;
    role_b <= second;
    board.role[0] = first;
    board.role[1] = second;
    // Either side hears of the change only with the far frames, so both settle again
    side_a.slots_since_config = 0;
    side_b.slots_since_config = 0;
  endtask

  // Waits until the follower has been locked for a number of slots
  task automatic wait_lock(input real limit_ms, output bit reached);
    int  locked_run;
    real start_time;
    start_time = $realtime;
    locked_run = 0;
    reached = 0;
    while (cycles_to_ms(
        $realtime - start_time
    ) < limit_ms + 5.0) begin
      slots_b(1);
      if (side_b.bin.state == BinLocked && side_a.bin.state == BinLocked) locked_run++;
      else locked_run = 0;
      if (locked_run >= LockedSlotsToSettle) begin
        reached = 1;
        break;
      end
    end
  endtask

  // Pull-in from link up, with the figures printed
  real pull_in_ms[$];
  string pull_in_names[$];

  task automatic pull_in(input string name, input real limit_ms);
    bit  reached;
    real taken_ms;
    real start_time;
    real up_time;
    start_time = $realtime;
    side_b.aligned_since_time = -1.0;
    side_b.error_at_up_known = 0;
    board.model_up_time[1] = -1.0;
    wait_lock(limit_ms, reached);
    board.check(reached, $sformatf("%s: no lock within %0.1f ms", name, limit_ms + 5.0));
    if (!reached) return;
    // With the link already up, as after a role change, we count from the start
    up_time  = board.model_up_time[1] >= 0.0 ? board.model_up_time[1] : start_time;
    taken_ms = cycles_to_ms(side_b.aligned_since_time - up_time);
    if (taken_ms < 0.0) taken_ms = 0.0;
    pull_in_ms.push_back(taken_ms);
    pull_in_names.push_back(name);
    $display("%s: error at link up %0d cycles, aligned within one link bit %0.3f ms after link up",
             name, side_b.error_at_up, taken_ms);
    board.check(taken_ms <= limit_ms, $sformatf(
                "%s: pull-in took %0.3f ms, limit %0.1f ms", name, taken_ms, limit_ms));
  endtask

  // Mail traffic in both directions
  task automatic traffic(input int slots);
    bit done;
    done = 0;
    fork
      begin
        slots_a(slots);
        done = 1;
      end
      begin
        while (!done) begin
          side_a.send_mail($urandom);
          slots_a($urandom_range(3, 0));
        end
      end
      begin
        while (!done) begin
          side_b.send_mail($urandom);
          slots_b($urandom_range(6, 0));
        end
      end
    join
  endtask

  // Writes one word at a fixed phase and returns the slot of its first byte as predicted
  int mail_latency;

  task automatic sweep_write(input int side, output longint first_slot);
    if (side == 0) begin
      @(posedge clk_a iff side_a.bin.mail_tx_busy === 1'b0 && side_a.phase == MailPhase);
      first_slot = side_a.serial + mail_latency;
      side_a.write_mail($urandom);
    end else begin
      @(posedge clk_b iff side_b.bin.mail_tx_busy === 1'b0 && side_b.phase == MailPhase);
      first_slot = side_b.serial + mail_latency;
      side_b.write_mail($urandom);
    end
  endtask

  task automatic sender_slots(input int side, input int count);
    if (side == 0) slots_a(count);
    else slots_b(count);
  endtask

  task automatic sender_cut(input int side, input longint from_slot, input int from_chip,
                            input longint to_slot, input int to_chip);
    if (side == 0) side_a.cut(from_slot, from_chip, to_slot, to_chip);
    else side_b.cut(from_slot, from_chip, to_slot, to_chip);
  endtask

  task automatic sender_drop(input int side, input longint slot);
    if (side == 0) side_a.drop(slot);
    else side_b.drop(slot);
  endtask

  function automatic bit sent_position(input int side, input longint slot, input int position);
    if (side == 0)
      return side_a.sent_mail_position.exists(slot) && side_a.sent_mail_position[slot] == position;
    return side_b.sent_mail_position.exists(slot) && side_b.sent_mail_position[slot] == position;
  endfunction

  // Drops and cuts of the mailbox at every byte position
  int sweep_cases;

  task automatic mail_sweep(input int side);
    longint first;
    longint second;
    int delivered_before;

    // Latency from the write to the first byte
    mail_latency = 0;
    sweep_write(side, first);
    sender_slots(side, 8);
    mail_latency = side == 0 ? int'(side_a.last_mail_start - first) : int'(side_b.last_mail_start - first);
    board.check(mail_latency >= 1 && mail_latency <= 3, $sformatf(
                "mailbox latency of %0d slots from write to first byte", mail_latency));
    if (mail_latency < 1 || mail_latency > 3) return;

    for (int position = 0; position < BinMailBytes; position++) begin
      // Lost frame
      sweep_write(side, first);
      sender_drop(side, first + position);
      sender_slots(side, 6);
      board.check(sent_position(side, first + position, position), $sformatf(
                  "sweep drop missed byte %0d", position));
      sweep_cases++;
      // Frame cut short
      sweep_write(side, first);
      sender_cut(side, first + position, SweepChip, first + position + 1, 0);
      sender_slots(side, 6);
      board.check(sent_position(side, first + position, position), $sformatf(
                  "sweep cut missed byte %0d", position));
      sweep_cases++;
      // Single chip error
      sweep_write(side, first);
      if (side == 0) side_a.flip(first + position, 16 + 2 * $urandom_range(47, 0));
      else side_b.flip(first + position, 16 + 2 * $urandom_range(47, 0));
      sender_slots(side, 6);
      sweep_cases++;
    end

    // Cut over exactly one message
    sweep_write(side, first);
    sender_cut(side, first, 0, first + BinMailBytes, 0);
    sender_slots(side, 8);
    sweep_cases++;

    // Cut over the last two bytes of one message and the first two of the next
    sweep_write(side, first);
    sender_cut(side, first + 2, 0, first + 1000, 0);
    sweep_write(side, second);
    sender_cut(side, first + 2, 0, second + 2, 0);
    sender_slots(side, 8);
    board.check(sent_position(side, second + 1, 1) && sent_position(side, first + 3, 3),
                "sweep splice cut missed its bytes");
    sweep_cases++;

    // A clean message after it counts the gap
    delivered_before = board.delivered[1-side];
    sweep_write(side, first);
    sender_slots(side, 8);
    board.check(board.delivered[1-side] == delivered_before + 1 || !board.early[1-side].up,
                "clean message after the sweep not delivered");
  endtask

  // Fade of both directions longer than the down count
  task automatic fade(input int slots);
    int jumps_before;
    jumps_before = side_b.count_jumps;
    side_a.cut(side_a.serial + 1, 0, side_a.serial + 1 + slots, 0);
    side_b.cut(side_b.serial + 1, 0, side_b.serial + 1 + slots, 0);
    slots_b(slots + 2);
    board.check(side_b.bin.state == BinDown, "follower not down after the fade");
    board.check(side_b.bin.count_valid === 1'b1, "follower lost its shared count in the fade");
  endtask

  // Reset of one side in mid-traffic, with a mailbox write in the first cycle after it
  task automatic reset_side(input int side);
    int hold;
    int reset_phase;
    hold = $urandom_range(8, 1);
    reset_phase = $urandom_range(SlotCycles - 1, 1);
    if (side == 0) begin
      fork
        side_a.send_mail($urandom);
      join_none
      @(posedge clk_a iff side_a.phase == reset_phase);
      disable fork;
      rst_a_n <= 0;
      board.side_reset(0);
      repeat (hold) @(posedge clk_a);
      rst_a_n <= 1;
      side_a.mail_tx_valid <= 0;
      side_a.write_mail($urandom);
      board.check(side_a.last_write_wait == 1, $sformatf(
                  "leader took %0d cycles for the write after reset", side_a.last_write_wait));
    end else begin
      fork
        side_b.send_mail($urandom);
      join_none
      @(posedge clk_b iff side_b.phase == reset_phase);
      disable fork;
      rst_b_n <= 0;
      board.side_reset(1);
      repeat (hold) @(posedge clk_b);
      rst_b_n <= 1;
      side_b.mail_tx_valid <= 0;
      side_b.write_mail($urandom);
      board.check(side_b.last_write_wait == 1, $sformatf(
                  "follower took %0d cycles for the write after reset", side_b.last_write_wait));
    end
  endtask

  // Leader reset whose new grid lands inside the lock window, with its frames cut until
  // it is up again, so that only count_low can tell the follower that the count restarted.
  // The reset falls in a slot whose count is 8 modulo 16, so the restarted count differs
  // from the old one in count_low.
  task automatic reset_in_window();
    int shift;
    int jumps_before;
    int follower_up_slots;
    int follower_down_slots;
    int waited;
    bit reached;
    shift = $urandom_range(20, 0) - 10;
    jumps_before = side_b.count_jumps;
    down_slots <= BinDownSlotsW'(WindowDownCount);
    board.down_slots[0] = WindowDownCount;
    board.down_slots[1] = WindowDownCount;
    @(posedge clk_a iff side_a.tick.slot_tick && side_a.count % 16 == 7);
    side_a.line_off = 1;
    @(posedge clk_a iff side_a.phase == int'(SlotCycles) - WindowResetHold + shift);
    rst_a_n <= 0;
    board.side_reset(0);
    repeat (WindowResetHold) @(posedge clk_a);
    rst_a_n <= 1;
    waited = 0;
    while (side_a.bin.state !== BinUp && side_a.bin.state !== BinLocked && waited < 16) begin
      slots_a(1);
      waited++;
    end
    slots_a(1);
    side_a.line_off = 0;
    board.check(waited < 16, "leader not up again behind the cut");
    board.check(side_b.bin.state == BinLocked, $sformatf(
                "follower state %0d at the end of the cut, the lock should hold", side_b.bin.state
                ));

    // The first leader frames show the new count, and the follower falls to up, not down
    follower_up_slots   = 0;
    follower_down_slots = 0;
    repeat (4) begin
      slots_b(1);
      if (side_b.bin.state == BinUp) follower_up_slots++;
      if (side_b.bin.state == BinDown) follower_down_slots++;
    end
    board.check(follower_up_slots > 0 && follower_down_slots == 0, $sformatf(
                "follower kept its lock on a restarted leader count (up in %0d, down in %0d of 4 slots)",
                follower_up_slots,
                follower_down_slots
                ));
    down_slots <= BinDownSlotsW'(down_count);
    board.down_slots[0] = down_count;
    board.down_slots[1] = down_count;
    wait_lock(PullInStimulatingMs, reached);
    board.check(reached, "no lock after the leader reset inside the window");
    board.check(side_b.count_jumps == jumps_before + 1, $sformatf(
                "follower gave %0d count jumps after the leader reset inside the window, expected 1",
                side_b.count_jumps - jumps_before
                ));
  endtask

  // Leader reset late in a slot whose count is a multiple of 16, with its new grid a few
  // cycles after the old one and its frames of the next six slots lost. The restarted
  // count then agrees with the follower's shared count in count_low, so only the whole
  // count shows the restart. The new grid is measured, not assumed, and must lie inside
  // the lock window for the case to mean anything.
  task automatic reset_on_whole_count();
    link_model view;
    longint old_count;
    real old_tick_time;
    int shift;
    int jumps_before;
    int jumps_wanted;
    int fall_frame;
    bit reached;
    wait_lock(PullInStimulatingMs, reached);
    slots_b(LockedSlotsToSettle);
    board.check(
        side_b.bin.state == BinLocked && side_b.bin.count_valid === 1'b1 && board.holdover_known[1],
        "follower not locked with a learned shared count before the leader reset");
    jumps_before = side_b.count_jumps;
    down_slots <= BinDownSlotsW'(WindowDownCount);
    board.down_slots[0] = WindowDownCount;
    board.down_slots[1] = WindowDownCount;

    // The tick that starts the slot of count 16m, still showing 16m - 1
    @(posedge clk_a iff side_a.tick.slot_tick && side_a.count % 16 == 15);
    old_tick_time = $realtime;
    old_count = side_a.count + 1;
    side_a.line_off = 1;
    @(posedge clk_a iff side_a.phase == int'(SlotCycles) - WindowResetHold + RestartGridShift - 2);
    rst_a_n <= 0;
    board.side_reset(0);
    repeat (WindowResetHold) @(posedge clk_a);
    rst_a_n <= 1;

    @(posedge clk_a iff side_a.tick.slot_tick);
    shift = wrap_slot(int'(($realtime - old_tick_time) / board.period[0] + 0.5));
    $display(
        "whole count restart: leader count %0d restarted, new grid %0d cycles after the old one",
        old_count, shift);
    board.check(shift == RestartGridShift, $sformatf(
                "new leader grid %0d cycles after the old one, not %0d", shift, RestartGridShift));
    @(posedge clk_a iff side_a.tick.slot_tick && side_a.count == RestartCutSlots);
    side_a.line_off = 0;
    board.check(side_a.bin.state == BinUp || side_a.bin.state == BinLocked, $sformatf(
                "leader state %0d at the end of the cut", side_a.bin.state));
    board.check(side_b.bin.state == BinLocked, $sformatf(
                "follower state %0d at the end of the cut, the lock should hold", side_b.bin.state
                ));

    // The model's receiver and count check over the frames after the cut. The new count
    // c lines up with the old count 16m + c, which the follower's offset still gives.
    // The slot that starts at the release has count 1.
    view = new();
    fall_frame = 0;
    for (int frame = 1; frame <= 2 * BinPieces && fall_frame == 0; frame++) begin
      longint count;
      count = RestartCutSlots + frame;
      view.tick(WindowDownCount);
      view.frame(1, int'(count % 16), board.reset_epoch[0], 0.0);
      if (count_breaks_lock(count, old_count + count, view.whole_run)) fall_frame = frame;
    end
    board.check(fall_frame > 0, "model keeps the lock on a restarted leader count");
    jumps_wanted = (old_count > 1) ? 1 : 0;

    // Locked up to the strobe of that frame plus the state delay, up from the cycle after
    for (int frame = 1; frame <= fall_frame; frame++) begin
      @(posedge clk_b iff side_b.u_dut.rx_frame_valid);
      repeat (StrobeToStateCycles - 1) @(posedge clk_b);
      board.check(
          side_b.bin.state == BinLocked, $sformatf(
          "follower state %0d before the count check of leader frame %0d", side_b.bin.state, frame
          ));
      @(posedge clk_b);
      if (frame < fall_frame) begin
        board.check(
            side_b.bin.state == BinLocked, $sformatf(
            "follower state %0d after leader frame %0d, model locked", side_b.bin.state, frame));
      end else begin
        board.check(side_b.bin.state == BinUp, $sformatf(
                    "follower state %0d after leader frame %0d, model up", side_b.bin.state, frame
                    ));
      end
    end

    wait_lock(PullInStimulatingMs, reached);
    board.check(reached, "no lock after the leader restarted its count by a multiple of 16");
    slots_b(LockedSlotsToSettle);
    board.check(side_b.count_jumps == jumps_before + jumps_wanted, $sformatf(
                "follower gave %0d count jumps after the whole count restart, model %0d",
                side_b.count_jumps - jumps_before,
                jumps_wanted
                ));
    down_slots <= BinDownSlotsW'(down_count);
    board.down_slots[0] = down_count;
    board.down_slots[1] = down_count;
  endtask

  // Two messages numbered 1 on either side of a leader reset, lined up so that the
  // second one's bytes 2 and 3 follow the first one's bytes 0 and 1 in count_low. The
  // line is cut from the first one's byte 2 to the second one's byte 1, so the follower
  // hears none of the leader's frames with number 0. The leader must have started no
  // message since its last reset.
  task automatic mail_splice();
    longint first_count;
    int delivered_before;
    bit reached;
    delivered_before = board.delivered[1];
    down_slots <= BinDownSlotsW'(WindowDownCount);
    board.down_slots[0] = WindowDownCount;
    board.down_slots[1] = WindowDownCount;
    @(posedge clk_a iff side_a.count % 16 == 7 && side_a.phase == MailPhase &&
                        side_a.bin.mail_tx_busy === 1'b0);
    first_count = side_a.count + 1;
    side_a.write_mail($urandom);
    @(posedge clk_a iff side_a.tick.slot_tick && side_a.count == first_count + 1);
    side_a.line_off = 1;
    board.check(side_a.last_mail_start_count == first_count, $sformatf(
                "splice: first message started at count %0d, wanted %0d",
                side_a.last_mail_start_count,
                first_count
                ));
    @(posedge clk_a iff side_a.phase == int'(SlotCycles) - WindowResetHold);
    rst_a_n <= 0;
    board.side_reset(0);
    repeat (WindowResetHold) @(posedge clk_a);
    rst_a_n <= 1;
    @(posedge clk_a iff side_a.count == 7 && side_a.phase == MailPhase);
    side_a.write_mail($urandom);
    @(posedge clk_a iff side_a.tick.slot_tick && side_a.count == 9);
    side_a.line_off = 0;
    slots_a(6);
    board.check(
        side_a.last_mail_start_count == 8, $sformatf(
        "splice: second message started at count %0d, wanted 8", side_a.last_mail_start_count));
    board.check(board.delivered[1] == delivered_before,
                "splice: the follower delivered a word joined from two messages numbered 1");
    down_slots <= BinDownSlotsW'(down_count);
    board.down_slots[0] = down_count;
    board.down_slots[1] = down_count;
    wait_lock(PullInStimulatingMs, reached);
    board.check(reached, "no lock after the mailbox splice");
  endtask

  // ENABLE cleared on the follower with a message under way, then set again so that it
  // reads 1 first either in the phase 8 cycle of a slot or in the cycle after it
  task automatic enable_toggle();
    int set_phase;
    bit reached;
    @(posedge clk_b iff side_b.phase == MailPhase && side_b.bin.mail_tx_busy === 1'b0);
    side_b.write_mail($urandom);
    slots_b($urandom_range(4, 0));
    @(posedge clk_b iff side_b.phase == $urandom_range(SlotCycles - 1, 1));
    enable_b <= 0;
    slots_b(EnableOffSlots);
    set_phase = int'(FrameStartPhase) - 1 + $urandom_range(1, 0);
    @(posedge clk_b iff side_b.phase == set_phase);
    enable_b <= 1;
    phase_mark($sformatf("follower enabled again, ENABLE reads 1 from phase %0d", set_phase + 1));
    wait_lock(PullInStimulatingMs, reached);
    board.check(reached, "no lock after ENABLE was set again");
  endtask

  // Two leaders, then two followers
  task automatic role_mismatch();
    int events_a;
    int events_b;
    for (int round = 0; round < 2; round++) begin
      bin_role_e both;
      both = round == 0 ? BinLeader : BinFollower;
      events_a = board.events_of[0].exists(int'(EvBinMismatch)) ?
          board.events_of[0][int'(EvBinMismatch)] : 0;
      events_b = board.events_of[1].exists(int'(EvBinMismatch)) ?
          board.events_of[1][int'(EvBinMismatch)] : 0;
      side_a.mismatch_slots = 0;
      side_b.mismatch_slots = 0;
      change_roles(both, both);
      slots_a(40);
      board.check(
          side_a.mismatch_slots > 0 && side_b.mismatch_slots > 0, $sformatf(
          "%s: link never up with the mismatch flag", round == 0 ? "two leaders" : "two followers"
          ));
      board.check(
          board.events_of[0].exists(int'(EvBinMismatch)
          ) && board.events_of[0][int'(EvBinMismatch)] == events_a + 1 && board.events_of[1].exists(
          int'(EvBinMismatch)) && board.events_of[1][int'(EvBinMismatch)] == events_b + 1,
          "role mismatch not logged once on each side");
    end
    change_roles(BinLeader, BinFollower);
  endtask

  // Start of both sides, the follower placed for the wanted error at link up
  task automatic start(input int error_cycles);
    real drift;
    real lead;
    longint follower_release;
    drift = SlotCycles * (real'(half_period[1]) / real'(half_period[0]) - 1.0);
    lead  = real'(offset_cycles) + real'(error_cycles) - 6.0 * drift;
    while (lead < 0.0) lead += SlotCycles;
    @(posedge clk_a);
    rst_a_n  <= 1;
    enable_a <= 1;
    board.enabled[0] = 1;
    follower_release = $time + longint'(lead * 2.0 * half_period[0]);
    while ($time < follower_release) @(posedge clk_b);
    rst_b_n  <= 1;
    enable_b <= 1;
    board.enabled[1] = 1;
  endtask

  function automatic void phase_mark(input string name);
    $display("leader cycle %0.0f (%0.3f ms): %s", $realtime / board.period[0], cycles_to_ms(
             $realtime), name);
  endfunction


  // Strobes on the slot tick. With one clock rate the testbench knows the exact cycle of
  // every sync decision and frame strobe at the follower, and it sweeps the modem delay
  // so that they fall on every phase around the follower's slot tick. The link state,
  // PHASE_ERROR and the learned shared count are checked cycle by cycle against the
  // model. Latencies count from the first clock edge that samples the frame's first chip
  // high on bin_rx_i.
  localparam int SyncLatency = 15 * LinkChipCycles + 16;
  localparam int StrobeLatency = SyncLatency + (FrameChips - 16) * LinkChipCycles + 1;
  localparam int FirstChipPhase = FrameStartPhase + 1;
  localparam int QuietCycles = 2 * SlotCycles;
  localparam int SweepFineWidth = 8;
  localparam int SweepSettleSlots = 3;
  localparam int SweepLockSlots = 40;
  localparam int StateLagCycles = 8;
  localparam int ErrorCheckLag = 8;
  localparam int MoveFirstPhase = int'(BinExtendPhase0) - 5;
  localparam int MoveLastPhase = int'(BinExtendPhase2) + 5;
  localparam int TickSides = 3;
  localparam int CheckPhaseSweep = 1500;

  strobe_model follower_model;
  bit sweep_on;
  longint sweep_cycle;
  int quiet_run;
  bit grid_known;
  longint first_chip;
  logic [FrameChips-1:0] sweep_chips;
  int sweep_expected;
  int moves_b;
  int sync_phase_now;
  int sync_moves_now;
  bit strobe_pending;
  longint strobe_cycle;
  bit strobe_good;
  int strobe_low;
  int strobe_sync_phase;
  int strobe_sync_moves;
  int last_good_phase;
  int last_good_sync_phase;
  bit error_check_pending;
  longint error_check_cycle;
  int error_check_value;
  int error_check_sync_moves;
  longint up_change_cycle;
  bit model_up_before;
  bit count_valid_before;
  bit learn_check_pending;
  int learn_sync_phase;
  int sweep_points;
  int sweep_state_checks;
  int sweep_error_checks;
  int sweep_learn_checks;
  int sweep_down_checks;
  // Coverage by phase -1, 0 and 1 around the tick
  int sync_on_tick[TickSides];
  int strobe_on_tick[TickSides];
  int learn_on_tick[TickSides];
  int down_on_tick[TickSides];
  int error_on_tick[TickSides];

  function automatic int tick_side(input int phase);
    int signed_phase;
    signed_phase = phase >= int'(SlotCycles) / 2 ? phase - int'(SlotCycles) : phase;
    if (signed_phase < -1 || signed_phase > 1) return -1;
    return signed_phase + 1;
  endfunction

  function automatic bit near_moves(input int phase);
    return phase >= MoveFirstPhase && phase <= MoveLastPhase;
  endfunction

  function automatic void sweep_clear();
    follower_model.clear();
    follower_model.down_slots = down_count;
    // The line has been quiet for the slots the sides were off
    quiet_run = QuietCycles;
    grid_known = 0;
    strobe_pending = 0;
    error_check_pending = 0;
    learn_check_pending = 0;
    up_change_cycle = -100;
    model_up_before = 0;
    count_valid_before = 0;
    last_good_phase = -1;
  endfunction

  always @(posedge clk_b) begin
    if (sweep_on && rst_b_n && enable_b) sweep_step_cycle();
  end

  function automatic void sweep_step_cycle();
    bit tick;
    bit good_now;
    bit bad_now;
    int change;
    int side_index;
    bit dut_up;
    sweep_cycle++;
    tick = side_b.tick.slot_tick;

    // Grid moves of the follower's timebase, held cycles up and skipped phases down
    if (side_b.phase == side_b.phase_prev) moves_b++;
    else if (side_b.phase == side_b.phase_prev + 2) moves_b--;

    // Leader frames at the follower's port, one every slot from the first
    if (!grid_known) begin
      if (rx_b === 1'b1 && quiet_run >= QuietCycles) begin
        grid_known = 1;
        first_chip = sweep_cycle;
      end
      quiet_run = rx_b === 1'b1 ? 0 : quiet_run + 1;
    end
    if (grid_known) begin
      longint into;
      into = (sweep_cycle - first_chip) % SlotCycles;
      if (into % LinkChipCycles == LinkChipCycles / 2) begin
        sweep_chips[FrameChips-1-into/LinkChipCycles] = rx_b;
      end
      if (into == SyncLatency) begin
        sync_phase_now = side_b.phase;
        sync_moves_now = moves_b;
      end
      if (into == (FrameChips - 1) * LinkChipCycles + LinkChipCycles / 2 &&
          sweep_chips[FrameChips-1-:16] == tb_bin_model_pkg::SyncChips) begin
        bin_head_t head;
        strobe_good = frame_decode(sweep_chips, head);
        strobe_low = int'(head.count_low);
        strobe_cycle = sweep_cycle - into + StrobeLatency;
        strobe_sync_phase = sync_phase_now;
        strobe_sync_moves = sync_moves_now;
        strobe_pending = 1;
        side_index = tick_side(sync_phase_now);
        if (side_index >= 0 && strobe_good) sync_on_tick[side_index]++;
      end
    end

    // Receive rules, the tick of this cycle first
    good_now = strobe_pending && sweep_cycle == strobe_cycle && strobe_good;
    bad_now  = strobe_pending && sweep_cycle == strobe_cycle && !strobe_good;
    if (strobe_pending && sweep_cycle == strobe_cycle) strobe_pending = 0;
    change = follower_model.cycle(tick, good_now, bad_now, strobe_low);
    if (good_now) begin
      last_good_phase = side_b.phase;
      last_good_sync_phase = strobe_sync_phase;
      side_index = tick_side(side_b.phase);
      if (side_index >= 0) strobe_on_tick[side_index]++;
      if (!near_moves(
              strobe_sync_phase
          ) && !near_moves(
              side_b.phase
          ) && !near_moves(
              side_b.phase + ErrorCheckLag
          )) begin
        error_check_pending = 1;
        error_check_cycle = sweep_cycle + ErrorCheckLag;
        error_check_value = estimate(strobe_sync_phase);
        error_check_sync_moves = strobe_sync_moves;
      end
    end
    if (change == 2) up_change_cycle = sweep_cycle;

    // STATE in this cycle shows the rules up to the cycle before. Going up may take
    // until the eighth cycle after the strobe, going down is exact.
    dut_up = side_b.bin.state != BinDown;
    if (!(model_up_before && sweep_cycle <= up_change_cycle + StateLagCycles)) begin
      sweep_state_checks++;
      board.check(dut_up == model_up_before, $sformatf(
                  "tick sweep: follower STATE %0d, model %s, last good strobe at phase %0d",
                  side_b.bin.state,
                  model_up_before ? "up" : "down",
                  last_good_phase
                  ));
    end
    if (change == 1) begin
      sweep_down_checks++;
      side_index = tick_side(last_good_phase);
      if (side_index >= 0) down_on_tick[side_index]++;
    end
    model_up_before = follower_model.up;

    // PHASE_ERROR of the last good frame, with the moves made since its sync
    if (error_check_pending && sweep_cycle == error_check_cycle) begin
      int want;
      error_check_pending = 0;
      want = wrap_slot(error_check_value + moves_b - error_check_sync_moves);
      sweep_error_checks++;
      side_index = tick_side(strobe_sync_phase);
      if (side_index >= 0) error_on_tick[side_index]++;
      board.check(int'(side_b.bin.phase_error) == want, $sformatf(
                  "tick sweep: PHASE_ERROR %0d, model %0d (sync at phase %0d)",
                  side_b.bin.phase_error,
                  want,
                  strobe_sync_phase
                  ));
    end

    // The learned shared count, checked in the middle of the slot
    if (side_b.bin.count_valid === 1'b1 && !count_valid_before) begin
      learn_check_pending = 1;
      learn_sync_phase = last_good_sync_phase;
    end
    count_valid_before = side_b.bin.count_valid === 1'b1;
    if (learn_check_pending && side_b.phase == CheckPhaseSweep && side_b.phase_new) begin
      longint leader_count;
      int error;
      learn_check_pending = 0;
      if (board.leader_slot(1, board.last_tick_time[1], leader_count, error)) begin
        sweep_learn_checks++;
        side_index = tick_side(learn_sync_phase);
        if (side_index >= 0) learn_on_tick[side_index]++;
        board.check(longint'(side_b.bin.shared_count) == (leader_count & 64'hFFFF_FFFF), $sformatf(
                    "tick sweep: shared count %0d learned from a sync at phase %0d, model %0d (grid error %0d)",
                    side_b.bin.shared_count,
                    learn_sync_phase,
                    leader_count,
                    error
                    ));
      end else begin
        board.check(0,
                    "tick sweep: no leader slot lines up with the follower's slot after the learn");
      end
    end
  endfunction

  function automatic int estimate(input int sync_phase);
    return wrap_slot(sweep_expected - sync_phase);
  endfunction

  // One delay: both sides off until the line is quiet, then on again with the new delay,
  // a lock, and a cut of the leader's line until the follower is down
  task automatic sweep_point(input int delay);
    bit locked;
    int waited;
    enable_a <= 0;
    enable_b <= 0;
    slots_a(SweepSettleSlots);
    sweep_on = 1;
    modem_delay <= BinModemDelayW'(delay);
    delay_time = longint'(delay) * 2 * half_period[1];
    board.delay_time[0] = delay_time;
    board.delay_time[1] = delay_time;
    sweep_expected = ((FirstChipPhase + SyncLatency + delay - offset_cycles) % int'(SlotCycles) +
                      int'(SlotCycles)) % int'(SlotCycles);
    sweep_clear();
    @(posedge clk_a);
    enable_a <= 1;
    enable_b <= 1;
    sweep_points++;
    locked = 0;
    waited = 0;
    while (!locked && waited < SweepLockSlots) begin
      slots_b(1);
      waited++;
      locked = side_b.bin.state == BinLocked && side_b.bin.count_valid === 1'b1;
    end
    board.check(locked, $sformatf("tick sweep: no lock with a modem delay of %0d", delay));
    slots_b(3);
    @(posedge clk_a iff side_a.phase == int'(FrameStartPhase) + 4);
    side_a.line_off = 1;
    slots_b(down_count + 4);
    board.check(!follower_model.up && side_b.bin.state == BinDown, $sformatf(
                "tick sweep: follower not down after the cut with a modem delay of %0d", delay));
    side_a.line_off = 0;
  endtask

  task automatic run_tick_sweep();
    int fine_sync;
    int fine_strobe;
    // Delays that put the sync and the strobe on the tick of an aligned follower
    fine_sync = ((int'(SlotCycles) - FirstChipPhase - SyncLatency + offset_cycles) % int'(SlotCycles) +
                 int'(SlotCycles)) % int'(SlotCycles);
    fine_strobe = ((int'(SlotCycles) - FirstChipPhase - StrobeLatency + offset_cycles) % int'(SlotCycles) +
                   int'(SlotCycles)) % int'(SlotCycles);
    follower_model = new();
    for (int delay = fine_sync - SweepFineWidth; delay <= fine_sync + SweepFineWidth; delay++) begin
      if (delay >= 0 && delay <= int'(BinModemDelayMax)) sweep_point(delay);
    end
    for (
        int delay = fine_strobe - SweepFineWidth; delay <= fine_strobe + SweepFineWidth; delay++
    ) begin
      if (delay >= 0 && delay <= int'(BinModemDelayMax)) sweep_point(delay);
    end
    for (int delay = 0; delay <= int'(BinModemDelayMax); delay += sweep_step) sweep_point(delay);
    sweep_on = 0;
    for (int side = 0; side < TickSides; side++) begin
      board.check(
          sync_on_tick[side] > 0 && learn_on_tick[side] > 0 && error_on_tick[side] > 0, $sformatf(
          "tick sweep: no sync decision at phase %0d with a learn and a PHASE_ERROR check", side - 1
          ));
      board.check(strobe_on_tick[side] > 0 && down_on_tick[side] > 0, $sformatf(
                  "tick sweep: no last good strobe at phase %0d before a fall to down", side - 1));
    end
    $display(
        "tick sweep: %0d delays, %0d state checks, %0d PHASE_ERROR checks, %0d learned counts, %0d falls to down",
        sweep_points, sweep_state_checks, sweep_error_checks, sweep_learn_checks,
        sweep_down_checks);
    $display(
        "tick sweep at phases -1, 0, 1: syncs %0d %0d %0d, strobes %0d %0d %0d, learns %0d %0d %0d, PHASE_ERROR checks %0d %0d %0d, falls %0d %0d %0d",
        sync_on_tick[0], sync_on_tick[1], sync_on_tick[2], strobe_on_tick[0], strobe_on_tick[1],
        strobe_on_tick[2], learn_on_tick[0], learn_on_tick[1], learn_on_tick[2], error_on_tick[0],
        error_on_tick[1], error_on_tick[2], down_on_tick[0], down_on_tick[1], down_on_tick[2]);
  endtask

  // Report
  function automatic void report();
    real worst;
    $display("checks %0d, errors %0d", board.checks, board.errors);
    foreach (pull_in_ms[i]) $display("pull-in %s: %0.3f ms", pull_in_names[i], pull_in_ms[i]);
    $display("worst alignment while locked: %0.0f cycles over %0d follower slots",
             board.worst_locked_alignment, board.alignment_samples);
    $display("frames sent %0d and %0d, corrupted by the modem %0d and %0d", side_a.frames_sent,
             side_b.frames_sent, side_a.frames_corrupted, side_b.frames_corrupted);
    $display("messages sent %0d and %0d, delivered %0d and %0d, lost %0d and %0d", board.sent[0],
             board.sent[1], board.delivered[1], board.delivered[0], board.rx_lost[1],
             board.rx_lost[0]);
    $display(
        "since the last resets: BinMailLost taken %0d and %0d, model %0d and %0d; BinState taken %0d and %0d, changes %0d and %0d; events dropped %0d and %0d",
        board.lost_taken[0].size(), board.lost_taken[1].size(), board.lost_raised[0].size(),
        board.lost_raised[1].size(), board.state_taken[0].size(), board.state_taken[1].size(),
        board.state_raised[0].size(), board.state_raised[1].size(), board.events_dropped[0],
        board.events_dropped[1]);
    $display(
        "linked AGC slots %0d, samples good on both sides %0d, pairs compared across sides %0d, sweep cases %0d",
        board.agc_linked_slots, board.agc_good_samples, board.agc_pairs, sweep_cases);
    $display(
        "follower requests: extend %0d, shorten %0d, step %0d, checked against the rule %0d; count jumps %0d",
        side_b.adjust_extend, side_b.adjust_shorten, side_b.adjust_step, side_b.requests_checked,
        side_b.count_jumps);
  endfunction

  initial begin
    bit reached;
    read_parameters();
    board = new();
    half_period[0] = LeaderHalfPeriod;
    // The cast rounds to the nearest unit by itself
    half_period[1] = longint'(real'(LeaderHalfPeriod) * (1.0 - real'(ppm) * 1.0e-6));
    board.period[0] = 2.0 * half_period[0];
    board.period[1] = 2.0 * half_period[1];
    delay_time = longint'(delay_cycles) * 2 * half_period[1];
    board.delay_time[0] = delay_time;
    board.delay_time[1] = delay_time;
    board.down_slots[0] = down_count;
    board.down_slots[1] = down_count;
    board.offset[0] = offset_cycles;
    board.offset[1] = offset_cycles;
    $display(
        "run: follower %0d ppm, modem delay %0d cycles, offset %0d, down count %0d, start error %0d, %s pull-in",
        ppm, delay_cycles, offset_cycles, down_count, start_error,
        stimulating_pull_in ? "stimulating" : "quiet");

    rst_a_n  = 0;
    rst_b_n  = 0;
    enable_a = 0;
    enable_b = 0;
    set_roles(BinLeader, BinFollower);
    down_slots = BinDownSlotsW'(down_count);
    modem_delay = BinModemDelayW'(delay_cycles);
    offset = BinOffsetW'(offset_cycles);
    stimulating_a = 1;
    stimulating_b = stimulating_pull_in != 0;
    agc_link = 1;
    side_a.flip_permille = flip_permille;
    side_b.flip_permille = flip_permille;
    repeat (5) @(posedge clk_a);

    // Pull-in and the locked figures
    phase_mark("pull-in");
    start(start_error);
    pull_in(stimulating_pull_in ? "stimulating pull-in" : "quiet pull-in",
            stimulating_pull_in ? PullInStimulatingMs : PullInQuietMs);
    if (tick_sweep != 0) begin
      phase_mark("tick sweep");
      run_tick_sweep();
      report();
      if (board.errors == 0 && board.checks > 0) $display("TEST PASSED");
      else $error("TEST FAILED with %0d errors", board.errors);
      $finish;
    end
    phase_mark("traffic");
    traffic(traffic_slots);

    // Mailbox at every byte position, without random errors
    side_a.flip_permille = 0;
    side_b.flip_permille = 0;
    // A cut of four slots must not take the link down here
    phase_mark("mailbox sweep");
    down_slots <= BinDownSlotsW'(SweepDownCount);
    board.down_slots[0] = SweepDownCount;
    board.down_slots[1] = SweepDownCount;
    mail_sweep(sweep_side);
    down_slots <= BinDownSlotsW'(down_count);
    board.down_slots[0] = down_count;
    board.down_slots[1] = down_count;
    slots_b(down_count + 8);
    wait_lock(PullInStimulatingMs, reached);
    board.check(reached, "no lock after the mailbox sweep");

    // Fade and holdover
    phase_mark("fade");
    fade(down_count + 12);
    wait_lock(PullInStimulatingMs, reached);
    board.check(reached, "no lock after the fade");
    board.check(side_b.count_jumps == 0, "count jump after a fade that kept the offset");
    traffic(40);

    phase_mark("enable cleared and set");
    enable_toggle();
    traffic(40);

    phase_mark("leader count restart by a multiple of 16");
    reset_on_whole_count();

    // A quiet follower steps, then tracks once stimulating
    stimulating_b <= 0;
    if (mismatch) begin
      phase_mark("role mismatch");
      role_mismatch();
      pull_in("quiet pull-in after the role mismatch", PullInQuietMs);
    end
    if (reset_leader) begin
      phase_mark("leader reset");
      reset_side(0);
      pull_in("quiet pull-in after a leader reset", PullInQuietMs);
      board.check(side_b.count_jumps >= 1, "no count jump after the leader restarted its count");
    end
    phase_mark("leader reset inside the lock window");
    reset_in_window();
    phase_mark("mailbox splice across a leader reset");
    mail_splice();
    if (reset_follower) begin
      phase_mark("follower reset");
      reset_side(1);
      pull_in("quiet pull-in after a follower reset", PullInQuietMs);
    end
    stimulating_b <= 1;
    side_a.flip_permille = flip_permille;
    side_b.flip_permille = flip_permille;
    phase_mark("closing traffic");
    traffic(80);
    slots_b(4);

    // Closing checks
    board.check(
        side_b.count_jumps == side_b.jumps_expected, $sformatf(
        "follower gave %0d count jumps, model %0d", side_b.count_jumps, side_b.jumps_expected));
    board.check(side_a.count_jumps == 0, "leader gave a count jump");
    board.check(!board.events_of[1].exists(int'(EvBinCountJump)
                ) && side_b.count_jumps == 0 || board.events_of[1].exists(int'(EvBinCountJump)
                ) && board.events_of[1][int'(EvBinCountJump)] == side_b.count_jumps,
                "count jumps and their events differ");
    for (int side = 0; side < NumSides; side++) begin
      board.check(board.expected[side].size() == 0, $sformatf(
                  "side %0d still owes %0d deliveries", side, board.expected[side].size()));
    end
    board.check(board.agc_pairs > 0, "no linked AGC value compared across the sides");
    for (int side = 0; side < NumSides; side++) begin
      board.check(
          int'(side == 0 ? side_a.bin.mail_lost : side_b.bin.mail_lost) == board.rx_lost[side],
          $sformatf(
          "side %0d lost count %0d at the end, model %0d",
          side,
          side == 0 ? side_a.bin.mail_lost : side_b.bin.mail_lost,
          board.rx_lost[side]
          ));
    end
    board.check(board.alignment_samples > 0, "no locked follower slot measured");
    for (int side = 0; side < NumSides; side++) board.check_events(side);
    report();
    if (board.errors == 0 && board.checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", board.errors);
    $finish;
  end

  // States reached
  cover property (@(posedge clk_b) side_b.bin.state == BinLocked && stimulating_b);
  cover property (@(posedge clk_b) side_b.tick.slot_tick && side_b.bin.adjust == AdjStep);
  cover property (@(posedge clk_b) side_b.tick.slot_tick && side_b.bin.adjust == AdjExtend &&
                  side_b.bin.adjust_cycles == BinStepW'(BinExtendMax));
  cover property (@(posedge clk_b) side_b.tick.slot_tick && side_b.bin.adjust == AdjShorten);
  cover property (@(posedge clk_a) side_a.bin.role_mismatch);
  cover property (@(posedge clk_b) side_b.bin.count_valid && side_b.bin.state != BinLocked);
  cover property (@(posedge clk_b) side_b.bin.count_jump);
  cover property (@(posedge clk_b) side_b.bin.mail_rx_new);
  cover property (@(posedge clk_a) side_a.bin.mail_rx_new);
  cover property (@(posedge clk_b) side_b.bin.mail_lost != 0);
  cover property (@(posedge clk_a) side_a.bin.link_active);
  cover property (@(posedge clk_b) side_b.bin.link_active);
  cover property (@(posedge clk_a) !rst_a_n ##1 rst_a_n);
  cover property (@(posedge clk_b) !rst_b_n ##1 rst_b_n);

endmodule
