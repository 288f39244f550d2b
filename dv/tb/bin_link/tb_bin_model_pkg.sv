// Reference model and scoreboard of the binaural link testbench

package tb_bin_model_pkg;
  import blw_pkg::*;
  import blw_bin_pkg::*;

  localparam int NumSides = 2;
  localparam logic [15:0] SyncChips = 16'hE355;
  localparam int FrameChips = 128;
  localparam int DataBits = BinHeadBits + BinCrcBits;
  localparam int MailNumbers = BinMailNumLast;

  // Shared slot of the own sample that the linked value of a slot starts from
  localparam int AgcSampleLag = 0;

  // Arrival of a frame is taken as the end of its last chip plus the modem delay. The
  // receiver decides somewhere near that point, so the link state is checked against
  // two copies of the model, one that sees every frame this much earlier and one that
  // sees it this much later.
  localparam real ArrivalMarginCycles = 80.0;
  localparam real DeliveryLateCycles = 400.0;
  localparam real DeliveryEarlyCycles = 200.0;
  localparam int ErrorsPrinted = 200;

  // Frame coding

  function automatic logic [15:0] crc16(input logic [BinHeadBits-1:0] bits);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = BinHeadBits - 1; i >= 0; i--) begin
      logic feedback;
      feedback = crc[15] ^ bits[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  function automatic logic [FrameChips-1:0] frame_chips(input bin_head_t head);
    logic [FrameChips-1:0] chips;
    logic [  DataBits-1:0] data;
    data = {head, crc16(head)};
    chips[FrameChips-1-:16] = SyncChips;
    for (int i = 0; i < DataBits; i++) begin
      chips[FrameChips-17-2*i] = data[DataBits-1-i];
      chips[FrameChips-18-2*i] = !data[DataBits-1-i];
    end
    return chips;
  endfunction

  // Decodes 128 chips; a frame is good with its sync, every pair a Manchester pair and the CRC
  function automatic bit frame_decode(input logic [FrameChips-1:0] chips, output bin_head_t head);
    logic [DataBits-1:0] data;
    bit good;
    good = chips[FrameChips-1-:16] == SyncChips;
    for (int i = 0; i < DataBits; i++) begin
      logic first;
      logic second;
      first  = chips[FrameChips-17-2*i];
      second = chips[FrameChips-18-2*i];
      if (first === second || $isunknown(first)) good = 0;
      data[DataBits-1-i] = first;
    end
    head = bin_head_t'(data[DataBits-1-:BinHeadBits]);
    if (crc16(data[DataBits-1-:BinHeadBits]) != data[BinCrcBits-1:0]) good = 0;
    return good;
  endfunction

  function automatic logic [BinPieceW-1:0] count_piece(input logic [BinCountW-1:0] count);
    int unsigned lsb;
    lsb = BinCountLowW + BinPieceW * int'(count[BinPieceSelW-1:0]);
    return BinPieceW'(count >> lsb);
  endfunction

  function automatic int next_mail_number(input int number);
    return number >= MailNumbers ? 1 : number + 1;
  endfunction

  function automatic int mail_gap(input int last, input int number);
    int gap;
    gap = 0;
    while (next_mail_number(
        last
    ) != number && gap < MailNumbers) begin
      last = next_mail_number(last);
      gap++;
    end
    return gap;
  endfunction

  function automatic logic [AgcAttenW-1:0] link_value(input logic [AgcAttenW-1:0] atten);
    return bin_atten_decode(bin_atten_encode(atten));
  endfunction

  function automatic int wrap_cycles(input real cycles);
    real wrapped;
    wrapped = cycles - SlotCycles * $floor(cycles / SlotCycles);
    if (wrapped > SlotCycles / 2) wrapped -= SlotCycles;
    return $rtoi(wrapped >= 0.0 ? wrapped + 0.5 : wrapped - 0.5);
  endfunction

  // Receiver acceptance: up after four good frames in a row with rising count_low, down
  // at the (n + 2)-th slot tick after the last good frame
  class link_model;
    int  consecutive;
    bit  up;
    int  ticks_without;
    int  last_low;
    int  last_good_epoch;
    real last_good_start;
    int  whole_run;

    function new();
      clear();
    endfunction

    function void clear();
      consecutive = 0;
      up = 0;
      ticks_without = 0;
      last_low = -10;
      last_good_epoch = -1;
      last_good_start = -1.0e30;
      whole_run = 0;
    endfunction

    function void frame(bit good, int count_low, int epoch, real start_time);
      if (good) begin
        // A whole far count also needs two slot ticks or less between two strobes
        if (whole_run > 0 && count_low == (last_low + 1) % 16 && ticks_without <= 2) whole_run++;
        else whole_run = 1;
        if (count_low != (last_low + 1) % 16) consecutive = 0;
        consecutive++;
        last_low = count_low;
        ticks_without = 0;
        last_good_epoch = epoch;
        last_good_start = start_time;
        if (consecutive >= BinUpFrames) up = 1;
      end else begin
        consecutive = 0;
        whole_run   = 0;
      end
    endfunction

    function void tick(int down_slots);
      ticks_without++;
      if (ticks_without >= down_slots + 2) begin
        up = 0;
        consecutive = 0;
      end
    endfunction
  endclass

  // Count check of a locked follower with a learned offset. Every good frame from the
  // leader is compared in count_low with our shared count of the lined-up slot, and a
  // frame that completes a whole far count is compared in all its bits.
  function automatic bit count_breaks_lock(input longint frame_count, input longint shared,
                                           input int whole_run);
    longint difference;
    difference = (frame_count - shared) % (longint'(1) << BinCountW);
    if (difference < 0) difference += longint'(1) << BinCountW;
    if (difference % (1 << BinCountLowW) != 0) return 1;
    return whole_run >= BinPieces && difference != 0;
  endfunction

  // The same receive rules taken cycle by cycle, for runs in which the testbench knows
  // the exact cycle of every strobe. A strobe in the cycle of a slot tick counts as after
  // that tick, so the tick is taken first.
  class strobe_model;
    int down_slots;
    bit up;
    int run;
    int last_low;
    int ticks_since_good;

    function new();
      clear();
    endfunction

    function void clear();
      up = 0;
      run = 0;
      last_low = -1;
      ticks_since_good = 0;
    endfunction

    // Returns 1 when the link goes down at this tick and 2 when it goes up at this strobe
    function int cycle(bit tick, bit good, bit bad, int count_low);
      int change;
      change = 0;
      if (tick) begin
        ticks_since_good++;
        if (up && !good && ticks_since_good >= down_slots + 2) begin
          up = 0;
          run = 0;
          change = 1;
        end
      end
      if (good) begin
        if (last_low >= 0 && count_low == (last_low + 1) % 16) run++;
        else run = 1;
        last_low = count_low;
        ticks_since_good = 0;
        if (!up && run >= BinUpFrames) begin
          up = 1;
          change = 2;
        end
      end
      if (bad) begin
        run = 0;
        last_low = -1;
      end
      return change;
    endfunction
  endclass

  // Grid error estimate of a follower from the slot phase of its sync decision
  // Cycles wrapped into -1,280 to 1,279, as PHASE_ERROR reads them
  function automatic int wrap_slot(input int cycles);
    int wrapped;
    wrapped = cycles % int'(SlotCycles);
    if (wrapped < 0) wrapped += int'(SlotCycles);
    if (wrapped >= int'(SlotCycles) / 2) wrapped -= int'(SlotCycles);
    return wrapped;
  endfunction

  typedef struct {
    real       arrive_time;
    real       start_time;
    int        epoch;
    bit        good;
    longint    serial;
    longint    count;
    bin_head_t head;
  } arrival_t;

  typedef struct {
    real                     due_time;
    logic [BinMailWordW-1:0] word;
    int                      number;
    int                      lost;
  } delivery_t;

  typedef struct {
    real                     arrive_time;
    logic [BinMailWordW-1:0] word;
  } mail_write_t;

  // Scoreboard of both sides
  class bin_board;
    int errors;
    int checks;

    // Configuration as the testbench drives it
    real period[NumSides];
    real delay_time[NumSides];  // modem delay from this side to the other
    bin_role_e role[NumSides];
    bit enabled[NumSides];
    bit in_reset[NumSides];
    real listening_time[NumSides];
    real reset_time[NumSides];
    int reset_epoch[NumSides];
    longint slot_ticks[NumSides];
    int down_slots[NumSides];
    int offset[NumSides];
    bit agc_link;

    // Receiver models
    link_model early[NumSides];
    link_model late[NumSides];
    arrival_t early_queue[NumSides][$];
    arrival_t late_queue[NumSides][$];
    arrival_t mail_queue[NumSides][$];

    // Slot grid
    real last_tick_time[NumSides];
    real leader_tick_time[$];
    longint leader_tick_count[$];
    int alignment;
    bit alignment_known;
    real model_up_time[NumSides];
    bit model_up_seen[NumSides];
    bit locked_ever[NumSides];
    bit complementary_lock_ever[NumSides];

    // Shared count
    bit count_expected[NumSides];
    longint shared_expected[NumSides];
    longint holdover_difference[NumSides];
    bit holdover_known[NumSides];

    // AGC
    logic [AgcAttenW-1:0] own_by_serial[NumSides][longint];
    logic [AgcAttenW-1:0] own_by_count[NumSides][longint];
    logic [AgcAttenW-1:0] linked_by_count[NumSides][longint];
    bit good_by_count[NumSides][longint];
    int agc_pairs;
    int agc_linked_slots;
    int agc_good_samples;

    // Mailbox
    mail_write_t writes[NumSides][$];
    logic [BinMailWordW-1:0] tx_word[NumSides];
    int tx_number[NumSides];
    int tx_position[NumSides];
    longint tx_serial[NumSides];
    int sent[NumSides];
    int rx_number[NumSides];
    int rx_position[NumSides];
    logic [BinMailWordW-1:0] rx_word[NumSides];
    int rx_low[NumSides];
    longint rx_previous_tick[NumSides];
    int rx_next[NumSides];
    bit rx_next_known[NumSides];
    int rx_last_seen[NumSides];
    int rx_lost[NumSides];
    int lost_events[NumSides];
    delivery_t expected[NumSides][$];
    int delivered[NumSides];
    int lost_reported[NumSides];

    // Events
    int events_of[NumSides][int];
    int lost_raised[NumSides][$];
    int lost_taken[NumSides][$];
    int state_raised[NumSides][$];
    int state_taken[NumSides][$];
    int events_dropped[NumSides];

    // Figures
    real worst_locked_alignment;
    int alignment_samples;

    function new();
      errors = 0;
      checks = 0;
      agc_pairs = 0;
      agc_linked_slots = 0;
      agc_good_samples = 0;
      worst_locked_alignment = 0.0;
      alignment_samples = 0;
      alignment_known = 0;
      for (int side = 0; side < NumSides; side++) begin
        early[side] = new();
        late[side] = new();
        period[side] = 16.276;
        delay_time[side] = 0.0;
        enabled[side] = 0;
        in_reset[side] = 1;
        reset_time[side] = -1.0e30;
        reset_epoch[side] = 0;
        slot_ticks[side] = 0;
        down_slots[side] = 3;
        offset[side] = 0;
        last_tick_time[side] = -1.0;
        sent[side] = 0;
        delivered[side] = 0;
        lost_reported[side] = 0;
        clear_sender(side);
        clear_receiver(side);
      end
    endfunction

    // Failures are printed and counted, and the run fails at its end
    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= ErrorsPrinted) begin
          $display("ERROR at leader cycle %0.0f (%0.3f ms): %s", $realtime / period[0],
                   $realtime / period[0] / 61440.0, what);
        end
      end
    endfunction

    function int other(int side);
      return 1 - side;
    endfunction

    function bit complementary();
      return role[0] != role[1];
    endfunction

    function bit is_follower(int side);
      return complementary() && role[side] == BinFollower;
    endfunction

    // Sender and receiver resets

    function void clear_sender(int side);
      tx_number[side]   = 0;
      tx_position[side] = -1;
      writes[side].delete();
    endfunction

    function void clear_receiver(int side);
      early[side].clear();
      late[side].clear();
      early_queue[side].delete();
      late_queue[side].delete();
      mail_queue[side].delete();
      rx_number[side] = 0;
      rx_position[side] = -1;
      rx_previous_tick[side] = -100;
      rx_next_known[side] = 0;
      rx_lost[side] = 0;
      lost_events[side] = 0;
      lost_raised[side].delete();
      expected[side].delete();
      model_up_seen[side] = 0;
      count_expected[side] = 0;
      holdover_known[side] = 0;
      locked_ever[side] = 0;
      complementary_lock_ever[side] = 0;
      lost_reported[side] = 0;
    endfunction

    function void side_reset(int side);
      in_reset[side]   = 1;
      reset_time[side] = $realtime;
      reset_epoch[side]++;
      // Shared counts repeat after a reset, so the AGC records start again on both sides
      for (int each = 0; each < NumSides; each++) begin
        own_by_count[each].delete();
        linked_by_count[each].delete();
        good_by_count[each].delete();
      end
      if (role[side] == BinLeader) begin
        leader_tick_time.delete();
        leader_tick_count.delete();
      end
      clear_sender(side);
      clear_receiver(side);
    endfunction

    // Clearing ENABLE makes the receiver forget e, and LOST and the last delivered word
    // are kept. The sending side is settled after the frame in flight, see the testbench.
    function void side_disable(int side);
      enabled[side] = 0;
      early[side].clear();
      late[side].clear();
      early_queue[side].delete();
      late_queue[side].delete();
      mail_queue[side].delete();
      rx_position[side]   = -1;
      rx_next_known[side] = 0;
      expected[side].delete();
      model_up_seen[side] = 0;
      count_expected[side] = 0;
      holdover_known[side] = 0;
      locked_ever[side] = 0;
      complementary_lock_ever[side] = 0;
    endfunction

    // Frames leaving a sender, as the modem passes them on

    function void frame_sent(int side, longint slot, longint count, bit good, bin_head_t head,
                             real end_time);
      arrival_t arrival;
      int receiver;
      receiver = other(side);
      // A frame sent while the receiver is off can still reach it after it is enabled,
      // so whether it was listening is decided when the frame arrives
      arrival.arrive_time = end_time + delay_time[side];
      arrival.start_time = end_time - FrameChips * LinkChipCycles * period[side];
      arrival.epoch = reset_epoch[side];
      arrival.good = good;
      arrival.serial = slot;
      arrival.count = count;
      arrival.head = head;
      if (count >= 0 && enabled[receiver] && !in_reset[receiver])
        good_by_count[receiver][count] = good;
      early_queue[receiver].push_back(arrival);
      late_queue[receiver].push_back(arrival);
      mail_queue[receiver].push_back(arrival);
    endfunction

    // A receiver that was not listening when the sync came cannot take the frame
    function bit heard(int side, arrival_t arrival);
      return enabled[side] && !in_reset[side] &&
             arrival.arrive_time - (FrameChips * LinkChipCycles - 40) * period[other(side)] >=
          listening_time[side];
    endfunction

    // Arrivals up to now, in order
    function void take_arrivals(int side, real now_time);
      bit  was_up;
      real margin_time;
      margin_time = ArrivalMarginCycles * period[side];
      while (early_queue[side].size() > 0 && early_queue[side][0].arrive_time - margin_time <= now_time) begin
        arrival_t arrival;
        arrival = early_queue[side].pop_front();
        if (!heard(side, arrival)) continue;
        was_up = early[side].up;
        early[side].frame(arrival.good, int'(arrival.head.count_low), arrival.epoch,
                          arrival.start_time);
        if (!was_up && early[side].up) model_up_time[side] = arrival.arrive_time;
      end
      while (late_queue[side].size() > 0 && late_queue[side][0].arrive_time + margin_time <= now_time) begin
        arrival_t arrival;
        arrival = late_queue[side].pop_front();
        if (!heard(side, arrival)) continue;
        late[side].frame(arrival.good, int'(arrival.head.count_low), arrival.epoch,
                         arrival.start_time);
      end
    endfunction

    function void mail_take(int side, real now_time);
      while (mail_queue[side].size() > 0 && mail_queue[side][0].arrive_time <= now_time) begin
        arrival_t arrival;
        arrival = mail_queue[side].pop_front();
        if (heard(side, arrival)) mail_frame(side, arrival);
      end
    endfunction

    // Mailbox accept rule: four good frames of consecutive slots with one number, positions
    // in order. The loss count keeps the next number neither delivered nor counted.
    function int count_range(int first, int last);
      int steps;
      int number;
      steps  = 0;
      number = first;
      while (number != next_mail_number(
          last
      ) && steps < MailNumbers) begin
        number = next_mail_number(number);
        steps++;
      end
      return steps;
    endfunction

    function void mail_frame(int side, arrival_t arrival);
      bin_head_t head;
      int number;
      int lost_now;
      bit recent;
      head = arrival.head;
      if (!arrival.good) begin
        rx_position[side] = -1;
        return;
      end
      // A byte continues a message only two slot ticks or less after the frame before it
      recent = slot_ticks[side] - rx_previous_tick[side] <= 2;
      rx_previous_tick[side] = slot_ticks[side];
      number = int'(head.mail_num);
      lost_now = 0;
      if (!rx_next_known[side]) begin
        rx_next[side] = head.mail_valid ? number : next_mail_number(number);
        rx_next_known[side] = 1;
        rx_last_seen[side] = number;
      end else if (number == 0) begin
        if (rx_last_seen[side] != 0) lost_now = count_range(rx_next[side], rx_last_seen[side]);
        rx_next[side] = 1;
        rx_last_seen[side] = 0;
      end else if (head.mail_valid) begin
        lost_now = count_range(rx_next[side], number == 1 ? MailNumbers : number - 1);
        rx_next[side] = number;
        rx_last_seen[side] = number;
      end else begin
        lost_now = count_range(rx_next[side], number);
        rx_next[side] = next_mail_number(number);
        rx_last_seen[side] = number;
      end
      rx_lost[side] += lost_now;
      if (lost_now > 0) begin
        lost_events[side]++;
        lost_raised[side].push_back(lost_now);
      end

      if (!head.mail_valid) begin
        rx_position[side] = -1;
        return;
      end
      if (head.mail_pos == 0) begin
        rx_number[side] = number;
        rx_position[side] = 0;
        rx_low[side] = int'(head.count_low);
        rx_word[side] = '0;
        rx_word[side][7:0] = head.mail_byte;
        return;
      end
      if (recent && rx_position[side] >= 0 && int'(head.mail_pos) == rx_position[side] + 1 &&
          number == rx_number[side] && int'(head.count_low) == (rx_low[side] + 1) % 16) begin
        rx_position[side]++;
        rx_low[side] = int'(head.count_low);
        rx_word[side][8*rx_position[side]+:8] = head.mail_byte;
        if (rx_position[side] == BinMailBytes - 1) begin
          delivery_t delivery;
          delivery.due_time = arrival.arrive_time;
          delivery.word = rx_word[side];
          delivery.number = rx_number[side];
          delivery.lost = rx_lost[side];
          expected[side].push_back(delivery);
          rx_next[side] = next_mail_number(number);
          rx_position[side] = -1;
        end
      end else begin
        rx_position[side] = -1;
      end
    endfunction

    function void mail_delivered(int side, logic [BinMailWordW-1:0] word, int number, int lost);
      delivery_t delivery;
      real now_time;
      now_time = $realtime;
      mail_take(side, now_time + DeliveryEarlyCycles * period[side]);
      delivered[side]++;
      if (expected[side].size() == 0) begin
        check(0, $sformatf(
              "side %0d delivered word %08h number %0d that the model does not deliver",
              side,
              word,
              number
              ));
        return;
      end
      delivery = expected[side].pop_front();
      check(now_time >= delivery.due_time - DeliveryEarlyCycles * period[side], $sformatf(
            "side %0d delivered number %0d %0.1f ns before its last byte arrived",
            side,
            number,
            delivery.due_time - now_time
            ));
      check(word == delivery.word && number == delivery.number, $sformatf(
            "side %0d delivered word %08h number %0d, model %08h number %0d",
            side,
            word,
            number,
            delivery.word,
            delivery.number
            ));
      check(lost == delivery.lost, $sformatf(
            "side %0d lost count %0d at delivery of number %0d, model %0d",
            side,
            lost,
            number,
            delivery.lost
            ));
      lost_reported[side] = lost;
    endfunction

    // Events taken from a side against those it should have raised. The log drops an
    // event that finds its kind pending, and the drop count does not say which kind, so
    // every drop of the side may stand for one missing event of either list.
    function void match_events(int side, string name, int raised[$], int taken[$]);
      int next;
      int missing;
      next = 0;
      missing = 0;
      foreach (taken[index]) begin
        while (next < raised.size() && raised[next] != taken[index]) begin
          next++;
          missing++;
        end
        if (next == raised.size()) begin
          check(0, $sformatf(
                "side %0d took %s event %0d of %0d with argument %0h, which the model does not raise there",
                side,
                name,
                index + 1,
                taken.size(),
                taken[index]
                ));
          return;
        end
        next++;
      end
      missing += raised.size() - next;
      check(missing <= events_dropped[side], $sformatf(
            "side %0d took %0d %s events, model %0d, with %0d events dropped",
            side,
            taken.size(),
            name,
            raised.size(),
            events_dropped[side]
            ));
    endfunction

    function void check_events(int side);
      match_events(side, "BinMailLost", lost_raised[side], lost_taken[side]);
      match_events(side, "BinState", state_raised[side], state_taken[side]);
    endfunction

    // Deliveries that are overdue
    function void mail_deadlines(int side);
      real now_time;
      now_time = $realtime;
      mail_take(side, now_time);
      if (expected[side].size() > 0 &&
          now_time > expected[side][0].due_time + DeliveryLateCycles * period[side]) begin
        delivery_t delivery;
        delivery = expected[side].pop_front();
        check(0, $sformatf(
              "side %0d never delivered number %0d word %08h", side, delivery.number, delivery.word
              ));
      end
    endfunction

    // Sender side of the mailbox, checked on every frame that leaves the block

    function void mail_written(int side, logic [BinMailWordW-1:0] word);
      mail_write_t write;
      write.arrive_time = $realtime;
      write.word = word;
      writes[side].push_back(write);
    endfunction

    // Frames without a byte name the last message started, 0 before any since the reset
    function void mail_sent_field(int side, bin_head_t head);
      if (!head.mail_valid) begin
        check(tx_position[side] < 0 || tx_position[side] == BinMailBytes - 1, $sformatf(
              "side %0d stopped a message after byte %0d", side, tx_position[side]));
        tx_position[side] = -1;
        check(head.mail_byte == 0 && head.mail_pos == 0 && int'(head.mail_num) == tx_number[side],
              $sformatf(
              "side %0d sent number %0d position %0d byte %02h without mail_valid, last message started %0d",
              side,
              head.mail_num,
              head.mail_pos,
              head.mail_byte,
              tx_number[side]
              ));
        return;
      end
      if (tx_position[side] < 0 || tx_position[side] == BinMailBytes - 1) begin
        mail_write_t write;
        check(head.mail_pos == 0, $sformatf(
              "side %0d started a message at position %0d", side, head.mail_pos));
        if (writes[side].size() == 0) begin
          check(0, $sformatf(
                "side %0d sent message %0d that the host never wrote", side, head.mail_num));
          tx_position[side] = -1;
          return;
        end
        write = writes[side].pop_front();
        check(int'(head.mail_num) == next_mail_number(tx_number[side]), $sformatf(
              "side %0d numbered a message %0d after %0d", side, head.mail_num, tx_number[side]));
        tx_number[side] = int'(head.mail_num);
        tx_word[side] = write.word;
        tx_position[side] = 0;
        sent[side]++;
      end else begin
        check(
            int'(head.mail_pos) == tx_position[side] + 1 && int'(head.mail_num) == tx_number[side],
            $sformatf(
            "side %0d sent number %0d position %0d after number %0d position %0d",
            side,
            head.mail_num,
            head.mail_pos,
            tx_number[side],
            tx_position[side]
            ));
        tx_position[side] = int'(head.mail_pos);
      end
      check(head.mail_byte == tx_word[side][8*head.mail_pos+:8], $sformatf(
            "side %0d sent byte %02h at position %0d of word %08h",
            side,
            head.mail_byte,
            head.mail_pos,
            tx_word[side]
            ));
    endfunction

    // Both sides pair the same two samples, delayed by K, and agree bit for bit
    function void check_agc(int side, longint count);
      longint sample;
      sample = count - BinAgcPairDelay - AgcSampleLag;
      agc_linked_slots++;
      // Only samples whose frames arrived good on both sides are bit-equal
      if (!(good_by_count[0].exists(
              sample + 1
          ) && good_by_count[0][sample+1] && good_by_count[1].exists(
              sample + 1
          ) && good_by_count[1][sample+1])) begin
        return;
      end
      agc_good_samples++;
      // Both sides decide from the same two frames, so they pair the same samples
      if (own_by_count[other(side)].exists(count)) begin
        check(linked_by_count[other(side)].exists(count), $sformatf(
              "shared slot %0d paired on side %0d only", count, side));
      end
      if (linked_by_count[other(side)].exists(count)) begin
        agc_pairs++;
        check(linked_by_count[other(side)][count] == linked_by_count[side][count], $sformatf(
              "linked attenuation of shared slot %0d: side %0d %0d, side %0d %0d",
              count,
              side,
              linked_by_count[side][count],
              other(
                  side
              ),
              linked_by_count[other(
                  side
              )][count]
              ));
      end
      if (own_by_count[0].exists(sample) && own_by_count[1].exists(sample)) begin
        logic [AgcAttenW-1:0] want;
        logic [AgcAttenW-1:0] first;
        logic [AgcAttenW-1:0] second;
        first  = link_value(own_by_count[0][sample]);
        second = link_value(own_by_count[1][sample]);
        want   = first > second ? first : second;
        check(linked_by_count[side][count] == want, $sformatf(
              "side %0d linked attenuation %0d in shared slot %0d, model %0d (%0d, %0d)",
              side,
              linked_by_count[side][count],
              count,
              want,
              own_by_count[0][sample],
              own_by_count[1][sample]
              ));
        check(linked_by_count[side][count] >= own_by_count[side][sample], $sformatf(
              "side %0d linked attenuation below its own", side));
      end
    endfunction

    // A sample that one side did not pair, with good frames on both sides, is paired on
    // neither
    function void check_agc_unpaired(int side, longint count);
      longint sample;
      sample = count - BinAgcPairDelay - AgcSampleLag;
      if (!(good_by_count[0].exists(
              sample + 1
          ) && good_by_count[0][sample+1] && good_by_count[1].exists(
              sample + 1
          ) && good_by_count[1][sample+1])) begin
        return;
      end
      check(!linked_by_count[other(side)].exists(count), $sformatf(
            "shared slot %0d paired on side %0d only", count, other(side)));
    endfunction

    // Follower grid against the leader grid plus the offset, in cycles
    function void leader_tick(real now_time, longint count);
      leader_tick_time.push_back(now_time);
      leader_tick_count.push_back(count);
      if (leader_tick_time.size() > 8) begin
        void'(leader_tick_time.pop_front());
        void'(leader_tick_count.pop_front());
      end
    endfunction

    // Leader count of the slot whose tick is nearest to the follower tick less the offset
    function bit leader_slot(int side, real tick_time, output longint count, output int error);
      real target_time;
      real best;
      int  best_index;
      best_index  = -1;
      target_time = tick_time - offset[side] * period[side];
      for (int i = 0; i < leader_tick_time.size(); i++) begin
        real distance;
        distance = target_time - leader_tick_time[i];
        if (best_index < 0 || (distance < 0 ? -distance : distance) < (best < 0 ? -best : best)) begin
          best = distance;
          best_index = i;
        end
      end
      if (best_index < 0) return 0;
      error = wrap_cycles(best / period[other(side)]);
      count = leader_tick_count[best_index];
      return (best < 0 ? -best : best) < (SlotCycles / 2) * period[other(side)];
    endfunction
  endclass

  bin_board board;

endpackage
