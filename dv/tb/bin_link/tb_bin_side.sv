// One ear of the binaural testbench: the link unit with its timebase, AGC, host and
// the sending half of the modem

module tb_bin_side
  import blw_pkg::*;
  import blw_bin_pkg::*;
  import tb_bin_model_pkg::*;
#(
    parameter int Side = 0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             enable,
    input  bin_role_e                        role,
    input  logic        [ BinDownSlotsW-1:0] down_slots,
    input  logic        [BinModemDelayW-1:0] modem_delay,
    input  logic signed [    BinOffsetW-1:0] offset,
    input  logic                             stimulating,
    input  logic                             agc_link,
    input  logic                             rx_i,
    output logic                             line_o
);

  localparam int AgcPhase = 503;
  localparam int CheckPhase = 1500;
  localparam real SampleToCheckCycles = 1492.0;
  localparam int SettleSlots = 4;
  localparam int PhaseErrorSlack = 7;
  localparam int LockWindow = int'(BinLockWindow);
  localparam int StateSettleCycles = 16;
  localparam int PositionSlot = 4096;

  blw_tick_if tick ();
  blw_bin_if bin ();
  blw_event_if events ();
  logic bin_tx;

  blw_bin_link u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tick    (tick),
      .bin     (bin),
      .bin_tx_o(bin_tx),
      .bin_rx_i(rx_i),
      .events  (events)
  );

  // Timebase model

  int phase;
  int phase_prev;
  longint count;
  longint serial;
  int extend_cycles;
  int step_left;
  bit shorten;
  int held;
  int slot_length;
  bit slot_stimulating;
  bit slot_step;
  bit phase_new;
  int frame_count;
  int compute_left;
  int slot_moves;
  real step_time;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= 0;
      phase_prev <= -1;
      count <= 0;
      extend_cycles <= 0;
      step_left <= 0;
      shorten <= 0;
      held <= 0;
      slot_length <= 0;
      frame_count <= 0;
      compute_left <= 0;
    end else begin
      int next_phase;
      bit hold;
      hold = 0;
      next_phase = phase + 1;
      if (phase == 0 && held == 0) begin
        int cycles;
        cycles = int'(bin.adjust_cycles);
        extend_cycles <= 0;
        step_left <= 0;
        shorten <= 0;
        case (bin.adjust)
          AdjExtend: extend_cycles <= cycles > BinExtendMax ? BinExtendMax : cycles;
          AdjShorten: shorten <= 1;
          AdjStep: if (!stimulating) step_left <= cycles;
          default: ;
        endcase
        count <= count + 1;
      end
      if (held == 0 && ((phase == int'(BinExtendPhase0) && extend_cycles >= 1) ||
                        (phase == int'(BinExtendPhase1) && extend_cycles >= 2) ||
                        (phase == int'(BinExtendPhase2) && extend_cycles >= 3))) begin
        hold = 1;
      end
      if (phase == int'(BinStepPhase) && held < step_left && !stimulating) hold = 1;
      if (hold) begin
        next_phase = phase;
        held <= held + 1;
      end else begin
        held <= 0;
      end
      if (phase == int'(BinShortenPhase) - 1 && shorten) next_phase = phase + 2;
      if (next_phase >= int'(SlotCycles)) next_phase = 0;
      phase_prev <= phase;
      phase <= next_phase;
      if (phase == int'(ComputePhase) && held == 0) begin
        if (compute_left == 0) begin
          frame_count <= frame_count + 1;
          compute_left <= NoMapFrameSlots - 1;
        end else begin
          compute_left <= compute_left - 1;
        end
      end
    end
  end

  assign slot_moves = extend_cycles - (shorten ? 1 : 0);

  // Strobes are given once per phase, never again in a held cycle
  assign phase_new = phase != phase_prev;

  always_comb begin
    tick.pdm_clk = (phase % PdmDiv) < PdmDiv / 2;
    tick.pdm_fall_en = phase_new && (phase % PdmDiv) == PdmDiv / 2 - 1;
    tick.pdm_rise_en = phase_new && (phase % PdmDiv) == PdmDiv - 1;
    tick.slot_tick = rst_n && phase == 0 && phase_new;
    tick.slot_phase = SlotPhaseW'(phase);
    tick.chip_en = phase_new && (phase % LinkChipCycles) == FrameStartPhase;
    tick.bit_en = phase_new && (phase % LinkBitCycles) == FrameStartPhase;
    tick.bt_sample_en = 1'b0;
    tick.compute_tick = phase_new && phase == int'(ComputePhase) && compute_left == 0;
    tick.playout_tick = 1'b0;
    tick.slot_count = TimestampW'(count);
    tick.frame_count = TimestampW'(frame_count);
    bin.slot_tick = tick.slot_tick;
    bin.slot_phase = tick.slot_phase;
    bin.slot_count = tick.slot_count;
    bin.stimulating = stimulating;
    bin.agc_link = agc_link;
  end

  // Back-telemetry sampling runs on its own counter
  int bt_divider;
  always_ff @(posedge clk) begin
    if (!rst_n) bt_divider <= 0;
    else bt_divider <= bt_divider == 9 ? 0 : bt_divider + 1;
  end

  // Configuration
  always_comb begin
    bin.enable = enable;
    bin.role = role;
    bin.down_slots = down_slots;
    bin.modem_delay = modem_delay;
    bin.offset = offset;
  end

  // AGC model, one attenuation per sample as a random walk
  logic [AgcAttenW-1:0] own_atten;
  logic own_valid;
  always @(posedge clk) begin
    if (!rst_n) begin
      own_valid <= 0;
      own_atten <= AgcAttenW'($urandom_range(AgcAttenMax, 0));
    end else begin
      own_valid <= 0;
      if (phase == AgcPhase && phase_new) begin
        int next;
        next = int'(own_atten) + $signed($urandom_range(4000, 0)) - 2000;
        if ($urandom_range(40, 0) == 0) next = $urandom_range(AgcAttenMax, 0);
        if (next < 0) next = 0;
        if (next > int'(AgcAttenMax)) next = AgcAttenMax;
        own_atten <= AgcAttenW'(next);
        own_valid <= 1;
        board.own_by_serial[Side][serial] = AgcAttenW'(next);
      end
    end
  end
  assign bin.own_valid = own_valid;
  assign bin.own_atten = own_atten;

  // Cycles since ENABLE was cleared, and a message to settle after the frame in flight
  int disabled_cycles;
  // Cycles since STATE last changed while enabled. A BinState raised then may still be
  // waiting for the control unit when ENABLE clears, and is taken after it.
  int enabled_change_age;
  bin_state_e state_seen;
  always @(posedge clk) begin
    if (!rst_n) begin
      enabled_change_age <= 1000;
      state_seen <= BinDown;
    end else begin
      state_seen <= bin.state;
      if (enable && bin.state != state_seen) enabled_change_age <= 0;
      else if (enabled_change_age < 1000) enabled_change_age <= enabled_change_age + 1;
    end
  end
  bit abandon_pending;
  bit count_valid_before;

  // Event sink with random backpressure. It keeps its own count of disabled cycles,
  // because the block that counts them for the other checks runs at the same edge.
  int events_taken;
  int sink_disabled_cycles;
  always @(posedge clk) begin
    if (!rst_n) begin
      events.ready <= 0;
      sink_disabled_cycles = 0;
    end else begin
      sink_disabled_cycles = enable ? 0 : sink_disabled_cycles + 1;
      events.ready <= $urandom_range(3, 0) != 0;
      if (events.valid && events.ready) begin
        event_code_e code;
        code = events.evt.code;
        events_taken++;
        board.check(code inside {EvBinState, EvBinMismatch, EvBinCountJump, EvBinStep, EvBinMailLost},
                    $sformatf("side %0d logged event code %02h", Side, code));
        if (!enable) begin
          board.check(sink_disabled_cycles < 64 &&
                      (code != EvBinState || enabled_change_age <= sink_disabled_cycles + 64),
                      $sformatf("side %0d logged event %02h argument %0h %0d cycles after ENABLE cleared (DUT enable %b, state %0d, last change %0d cycles ago)",
                                Side, code, events.evt.arg, sink_disabled_cycles, bin.enable, bin.state,
                                enabled_change_age));
        end
        if (board.events_of[Side].exists(int'(code))) board.events_of[Side][int'(code)]++;
        else board.events_of[Side][int'(code)] = 1;
        if (code == EvBinMailLost) begin
          board.check(events.evt.arg != 0, $sformatf("side %0d logged BinMailLost with no message lost", Side));
          board.lost_taken[Side].push_back(int'(events.evt.arg));
        end
        if (code == EvBinState) board.state_taken[Side].push_back(int'(events.evt.arg));
      end
    end
  end

  // State changes that must log BinState, and the drop count. A reset clears the
  // unit's pending events, so the taken lists start again with it.
  bin_state_e state_before;
  always @(posedge clk) begin
    if (!rst_n) begin
      state_before <= BinDown;
      board.lost_taken[Side].delete();
      board.state_taken[Side].delete();
      board.state_raised[Side].delete();
      board.events_dropped[Side] = 0;
    end else begin
      state_before <= bin.state;
      if (bin.enable && bin.state != state_before) begin
        board.state_raised[Side].push_back(int'({state_before, bin.state}));
      end
      board.events_dropped[Side] += int'(events.lost);
    end
  end

  // Host side of the mailbox
  logic mail_tx_valid;
  logic [BinMailWordW-1:0] mail_tx_word;
  logic mail_rx_read;
  int last_write_wait;
  bit rx_take;
  int deliveries;
  assign bin.mail_tx_valid = mail_tx_valid;
  assign bin.mail_tx_word = mail_tx_word;
  assign bin.mail_rx_read = mail_rx_read;

  initial begin
    mail_tx_valid = 0;
    mail_tx_word = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mail_rx_read <= 0;
      rx_take <= 0;
    end else begin
      mail_rx_read <= 0;
      rx_take <= bin.mail_rx_new;
      if (rx_take) begin
        deliveries++;
        board.mail_delivered(Side, bin.mail_rx_word, int'(bin.mail_rx_num), int'(bin.mail_lost));
        mail_rx_read <= 1;
      end
      board.mail_deadlines(Side);
    end
  end

  // Waits for the sender to be free, then writes one word
  task automatic send_mail(input logic [BinMailWordW-1:0] word);
    int waited;
    waited = 0;
    while (bin.mail_tx_busy === 1'b1 || !rst_n) begin
      @(posedge clk);
      waited++;
      if (waited > 20 * SlotCycles) begin
        board.check(0, $sformatf("side %0d mailbox busy for 20 slots", Side));
        return;
      end
    end
    write_mail(word);
  endtask

  // Holds the request until it is taken. The handshake is seen by a clocked monitor,
  // and the task looks at it just after the edge to stay clear of the unit's updates.
  int writes_taken;

  task automatic write_mail(input logic [BinMailWordW-1:0] word);
    int waited;
    int taken_before;
    taken_before = writes_taken;
    mail_tx_valid <= 1;
    mail_tx_word <= word;
    waited = 0;
    do begin
      @(posedge clk);
      #1;
      waited++;
    end while (writes_taken == taken_before && waited < 4 * SlotCycles);
    last_write_wait = waited;
    board.check(writes_taken != taken_before,
                $sformatf("side %0d mailbox write never taken (busy %b, state %0d)", Side,
                          bin.mail_tx_busy, bin.state));
    mail_tx_valid = 0;
  endtask

  always @(posedge clk) begin
    if (rst_n && mail_tx_valid && bin.mail_tx_ready === 1'b1) begin
      writes_taken++;
      board.mail_written(Side, mail_tx_word);
    end
  end

  // No transfer is taken while the unit is in reset
  always @(posedge clk) begin
    if (!rst_n && mail_tx_valid) begin
      board.check(bin.mail_tx_ready !== 1'b1,
                  $sformatf("side %0d took a mailbox write in reset", Side));
    end
  end

  // Sending half of the modem: chip flips, lost frames and cuts, on chip boundaries
  int flip_chip[longint];
  bit drop_frame[longint];
  longint cut_from;
  longint cut_to;
  bit line_off;
  int flip_permille;
  int flips_done;
  int drops_done;

  initial begin
    cut_from = -1;
    cut_to = -1;
    line_off = 0;
    flip_permille = 0;
    flips_done = 0;
    drops_done = 0;
  end

  function automatic longint position_now();
    return serial * PositionSlot + phase;
  endfunction

  function automatic longint chip_position(longint slot, int chip);
    return slot * PositionSlot + FrameStartPhase + 1 + chip * LinkChipCycles;
  endfunction

  task automatic cut(input longint from_slot, input int from_chip, input longint to_slot,
                     input int to_chip);
    cut_from = chip_position(from_slot, from_chip);
    cut_to = chip_position(to_slot, to_chip);
  endtask

  task automatic drop(input longint slot);
    drop_frame[slot] = 1;
  endtask

  task automatic flip(input longint slot, input int chip);
    flip_chip[slot] = chip;
  endtask

  logic line_cut;
  logic line_flip;
  always_comb begin
    longint now;
    now = position_now();
    line_cut = (now >= cut_from && now < cut_to) || line_off;
    if (phase > int'(FrameStartPhase) && drop_frame.exists(serial)) line_cut = 1;
    if (phase <= int'(FrameStartPhase) && drop_frame.exists(serial - 1)) line_cut = 1;
    line_flip = 0;
    if (flip_chip.exists(serial) && phase > int'(FrameStartPhase)) begin
      line_flip = (phase - int'(FrameStartPhase) - 1) / LinkChipCycles == flip_chip[serial];
    end
    line_o = line_cut ? 1'b0 : (bin_tx ^ line_flip);
  end

  // Frame monitor on both the clean and the modem line
  logic [FrameChips-1:0] clean_chips;
  logic [FrameChips-1:0] line_chips;
  bit frame_open;
  bit disabled_at_start;
  bin_state_e state_at_start[$];
  bit count_valid_at_start;
  logic [BinMailNumW-1:0] tx_num_after_start;
  logic [BinMailNumW-1:0] tx_num_before;
  bin_role_e role_at_start;
  longint count_at_start;
  int frames_sent;
  int frames_corrupted;
  int sent_mail_position[longint];
  longint last_mail_start;
  longint last_mail_start_count;

  // Per-slot results for the checks at CheckPhase
  bin_state_e slot_state;
  bin_role_e slot_far_role;
  bit slot_mismatch;
  bit slot_locked;
  bit slot_count_valid;
  longint slot_shared;
  longint slot_local;
  bit slot_link_active;
  logic [AgcAttenW-1:0] slot_linked;
  real slot_tick_time;
  bit expected_count_known[longint];
  bit sent_linked[longint];
  longint expected_count[longint];

  always @(posedge clk) begin
    if (!rst_n) begin
      if (frame_open && line_chips[FrameChips-1-:16] == tb_bin_model_pkg::SyncChips) begin
        bin_head_t none;
        none = '0;
        board.frame_sent(Side, serial, -1, 0, none, $realtime);
      end
      frame_open <= 0;
    end else if (phase_new) begin
      if (phase <= int'(FrameStartPhase) + 1) state_at_start.push_back(bin.state);
      if (phase == 0) state_at_start.delete();
      if (phase == int'(FrameStartPhase)) begin
        if (abandon_pending && !frame_open) begin
          board.tx_position[Side] = -1;
          board.writes[Side].delete();
          abandon_pending = 0;
        end
        state_at_start.push_back(bin.state);
        frame_open <= enable;
        disabled_at_start = !enable;
        count_valid_at_start = bin.count_valid;
        role_at_start = role;
        count_at_start = count;
        if (enable && flip_permille > 0 && $urandom_range(999, 0) < flip_permille) begin
          flip_chip[serial] = $urandom_range(FrameChips - 1, 0);
        end
      end
      if (phase == int'(FrameStartPhase) + 1) tx_num_after_start = bin.mail_tx_num;
      // No frame in a slot whose phase 8 cycle saw ENABLE at 0
      if (disabled_at_start && phase > int'(FrameStartPhase) + 2) begin
        board.check(bin_tx === 1'b0, $sformatf("side %0d sent in a slot that started disabled", Side));
      end
      if (frame_open && phase > int'(FrameStartPhase) &&
          (phase - int'(FrameStartPhase) - 1) % LinkChipCycles == LinkChipCycles / 2) begin
        int chip;
        chip = (phase - int'(FrameStartPhase) - 1) / LinkChipCycles;
        clean_chips[FrameChips-1-chip] = bin_tx;
        line_chips[FrameChips-1-chip] = line_o;
        if (chip == FrameChips - 1) begin
          bin_head_t clean_head;
          bin_head_t line_head;
          bit clean_good;
          bit line_good;
          longint frame_count;
          clean_good = frame_decode(clean_chips, clean_head);
          line_good = frame_decode(line_chips, line_head);
          frames_sent++;
          if (!line_good) frames_corrupted++;
          board.check(clean_good, $sformatf("side %0d sent a frame that does not decode: %032h",
                                            Side, clean_chips));
          frame_count = clean_good ? check_head(clean_head) : -1;
          sent_linked[serial] = clean_good && (clean_head.state == FrameLinked);
          if (sent_linked.exists(serial - 64)) sent_linked.delete(serial - 64);
          // Without its sync the far receiver sees no frame at all, not a bad one
          if (line_chips[FrameChips-1-:16] == tb_bin_model_pkg::SyncChips) begin
            board.frame_sent(Side, serial, frame_count, clean_good && line_good, line_head,
                             $realtime + (FrameStartPhase + 1) * board.period[Side]);
          end
          frame_open <= 0;
          if (abandon_pending) begin
            board.tx_position[Side] = -1;
            board.writes[Side].delete();
            abandon_pending = 0;
          end
        end
      end
    end
  end

  // Frame fields against the model; gives the count the frame should carry
  function automatic longint check_head(bin_head_t head);
    longint want;
    bit state_seen;
    board.check(head.role == role_at_start, $sformatf("side %0d sent role %0d", Side, head.role));
    state_seen = 0;
    // A locked side with the leader's count and linking on sends 3 in place of 2
    foreach (state_at_start[i]) begin
      if (head.state == FrameLinked) begin
        if (state_at_start[i] == BinLocked && agc_link && count_valid_at_start) state_seen = 1;
      end else if (2'(state_at_start[i]) == 2'(head.state)) begin
        state_seen = 1;
      end
    end
    board.check(state_seen, $sformatf("side %0d sent state %0d, state at frame start %0d", Side,
                                      head.state, bin.state));
    want = count_at_start;
    if (count_valid_at_start) begin
      if (expected_count_known.exists(serial)) want = expected_count[serial];
      else want = -1;
    end
    if (want >= 0) begin
      logic [BinCountW-1:0] count_want;
      count_want = BinCountW'(want);
      board.check(head.count_low == count_want[BinCountLowW-1:0] &&
                  head.count_piece == count_piece(count_want),
                  $sformatf("side %0d sent count low %0d piece %0d for count %0d", Side,
                            head.count_low, head.count_piece, want));
    end
    if (board.own_by_serial[Side].exists(serial - 1)) begin
      board.check(head.atten == bin_atten_encode(board.own_by_serial[Side][serial-1]),
                  $sformatf("side %0d sent attenuation code %0d for %0d", Side, head.atten,
                            board.own_by_serial[Side][serial-1]));
    end
    sent_mail_position[serial] = head.mail_valid ? int'(head.mail_pos) : -1;
    if (head.mail_valid && head.mail_pos == 0) begin
      last_mail_start = serial;
      last_mail_start_count = count_at_start;
    end
    board.mail_sent_field(Side, head);
    board.check(int'(tx_num_after_start) == board.tx_number[Side],
                $sformatf("side %0d TX_NUM %0d after a frame start, last message started %0d", Side,
                          tx_num_after_start, board.tx_number[Side]));
    return want;
  endfunction

  // Slot length and the follower's requests, at every slot tick
  int alignment_error;
  bit alignment_valid;
  int locked_slots;
  int mismatch_slots;
  int holdover_slots;
  int linked_slots;
  bit was_locked;
  bit relock_pending;
  bit link_active_before;
  int jumps_expected;
  longint difference_before;
  int error_at_up;
  bit error_at_up_known;
  real aligned_since_time;
  real last_misaligned_time;
  int slot_cycles;
  int slots_since_config;
  bin_role_e role_before;
  logic enable_before;
  int adjust_extend;
  int adjust_shorten;
  int adjust_step;
  int step_events_due;
  int count_jumps;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_cycles <= 0;
      serial <= serial + (phase != 0 ? 1 : 0);
      board.in_reset[Side] = 1;
      tx_num_before = 'x;
      count_valid_before = 0;
      was_locked = 0;
      relock_pending = 0;
    end else begin
      slot_cycles <= slot_cycles + 1;
      if (board.in_reset[Side] || !enable) board.listening_time[Side] = $realtime;
      board.in_reset[Side] = 0;
      if (role != role_before || enable != enable_before) slots_since_config = 0;
      role_before <= role;
      enable_before <= enable;
      if (enable_before && !enable) enable_cleared();
      if (!enable_before && enable) board.enabled[Side] = 1;
      if (!enable) check_disabled();
      check_tx_num();
      // Only the block reset and clearing ENABLE end the shared count
      if (enable && enable_before) begin
        board.check(!(count_valid_before && bin.count_valid === 1'b0),
                    $sformatf("side %0d COUNT_VALID fell while the link stayed enabled (state %0d, role %0d)",
                              Side, bin.state, role));
      end
      count_valid_before = bin.count_valid === 1'b1;
      if (bin.count_jump === 1'b1) count_jumps++;
      if (tick.slot_tick) begin
        board.slot_ticks[Side]++;
        check_slot_start();
        slot_cycles <= 1;
        slot_stimulating <= stimulating;
        serial <= serial + 1;
      end
      if (phase_new && phase == int'(FrameStartPhase)) sample_slot();
      if (phase_new && phase == CheckPhase) check_slot();
    end
  end

  // Clearing ENABLE: down without BinState or BIN_CHANGE, COUNT_VALID and TX_BUSY clear
  // without MAIL_TX_DONE, and no event once the pending ones are out. The frame being
  // sent completes, so a message whose last byte is in it may still finish.

  function automatic void enable_cleared();
    board.side_disable(Side);
    relock_pending = 0;
    was_locked = 0;
    disabled_cycles = 0;
    abandon_pending = 1;
  endfunction

  function automatic void check_disabled();
    disabled_cycles++;
    board.check(bin.state_change !== 1'b1,
                $sformatf("side %0d signalled a state change while disabled", Side));
    if (abandon_pending && board.tx_position[Side] < BinMailBytes - 2) begin
      board.check(bin.mail_tx_done !== 1'b1,
                  $sformatf("side %0d finished an abandoned message", Side));
    end
    if (disabled_cycles == StateSettleCycles) begin
      board.check(bin.state == BinDown && bin.count_valid === 1'b0 && bin.mail_tx_busy === 1'b0,
                  $sformatf("side %0d disabled for %0d cycles: state %0d, COUNT_VALID %b, TX_BUSY %b",
                            Side, disabled_cycles, bin.state, bin.count_valid, bin.mail_tx_busy));
    end
  endfunction

  // TX_NUM moves only when a frame starts
  function automatic void check_tx_num();
    if (bin.mail_tx_num !== tx_num_before && tx_num_before !== 'x) begin
      board.check(phase == int'(FrameStartPhase) || phase == int'(FrameStartPhase) + 1,
                  $sformatf("side %0d TX_NUM went from %0d to %0d at phase %0d", Side,
                            tx_num_before, bin.mail_tx_num, phase));
    end
    tx_num_before = bin.mail_tx_num;
  endfunction

  function automatic void check_slot_start();
    bit follower;
    bit up_any;
    follower = board.is_follower(Side);
    slots_since_config++;
    board.take_arrivals(Side, $realtime);
    if (enable) begin
      board.early[Side].tick(int'(down_slots));
      board.late[Side].tick(int'(down_slots));
    end else begin
      board.early[Side].clear();
      board.late[Side].clear();
    end
    up_any = board.early[Side].up || board.late[Side].up;

    // Slot length
    if (slot_cycles > 0 && count > 1) begin
      if (slot_stimulating) begin
        board.check(slot_cycles >= int'(SlotCyclesMin) && slot_cycles <= int'(SlotCyclesMax),
                    $sformatf("side %0d stimulating slot lasted %0d cycles", Side, slot_cycles));
      end else begin
        board.check(slot_cycles >= int'(SlotCyclesMin) &&
                    slot_cycles <= int'(SlotCycles + BinStepMax),
                    $sformatf("side %0d slot lasted %0d cycles", Side, slot_cycles));
      end
      if (!follower && slots_since_config > SettleSlots) begin
        board.check(slot_cycles == int'(SlotCycles),
                    $sformatf("side %0d is not a follower and its slot lasted %0d cycles", Side,
                              slot_cycles));
      end
    end

    // Requests
    case (bin.adjust)
      AdjExtend: begin
        adjust_extend++;
        board.check(int'(bin.adjust_cycles) <= BinExtendMax,
                    $sformatf("side %0d asked to lengthen by %0d", Side, bin.adjust_cycles));
        if (bin.state == BinLocked) begin
          board.check(int'(bin.adjust_cycles) <= 1,
                      $sformatf("side %0d lengthened by %0d while locked", Side, bin.adjust_cycles));
        end
      end
      AdjShorten: begin
        adjust_shorten++;
        board.check(bin.state == BinLocked, $sformatf("side %0d shortened without lock", Side));
      end
      AdjStep: begin
        adjust_step++;
        step_events_due++;
        board.check(!stimulating, $sformatf("side %0d stepped while stimulating", Side));
        board.check(int'(bin.adjust_cycles) >= 1 && int'(bin.adjust_cycles) <= BinStepMax,
                    $sformatf("side %0d stepped by %0d", Side, bin.adjust_cycles));
      end
      default: ;
    endcase
    // What a follower must ask for, from PHASE_ERROR in this cycle
    if (board.role[Side] == BinFollower && enable && slots_since_config > SettleSlots) begin
      check_request();
    end
    if (bin.adjust == AdjStep) step_time = $realtime;

    if (bin.adjust != AdjNone && slots_since_config > SettleSlots) begin
      board.check(follower && enable,
                  $sformatf("side %0d asked for a slot change without a leader", Side));
      board.check(board.early[Side].up || board.late[Side].up || board.early[Side].consecutive > 0,
                  $sformatf("side %0d asked for a slot change with the link down", Side));
    end
  endfunction

  // Request rule of a follower, chosen from E = PHASE_ERROR in the slot tick cycle. A
  // second step needs a good leader frame that started after the step before; when the
  // two views of the model disagree on that, the step is left open.

  int requests_checked;

  function automatic void check_request();
    int error;
    int gap;
    bit outside;
    bit adjusting;
    bit frame_after_early;
    bit frame_after_late;
    bin_adjust_e want;
    int want_cycles;
    error = int'(bin.phase_error);
    gap = ((-error) % int'(SlotCycles) + int'(SlotCycles)) % int'(SlotCycles);
    outside = error < -LockWindow || error > LockWindow;
    adjusting = bin.state != BinDown && bin.far_role == BinLeader;
    frame_after_early = board.early[Side].last_good_start > step_time;
    frame_after_late = board.late[Side].last_good_start > step_time;
    want = AdjNone;
    want_cycles = 0;
    if (adjusting && !stimulating && outside) begin
      if (frame_after_early != frame_after_late) return;
      if (frame_after_late) begin
        want = AdjStep;
        want_cycles = gap;
      end
    end else if (adjusting && stimulating && outside) begin
      want = AdjExtend;
      want_cycles = gap < BinExtendMax ? gap : BinExtendMax;
    end else if (adjusting && bin.state == BinLocked && error != 0) begin
      want = error < 0 ? AdjExtend : AdjShorten;
      want_cycles = 1;
    end
    requests_checked++;
    if (want == AdjShorten) begin
      board.check(bin.adjust == AdjShorten,
                  $sformatf("side %0d locked with phase error %0d, asked for %s", Side, error,
                            bin.adjust.name()));
    end else begin
      board.check(bin.adjust == want && (want == AdjNone || int'(bin.adjust_cycles) == want_cycles),
                  $sformatf("side %0d phase error %0d (state %0d, %sstimulating), asked for %s %0d, rule %s %0d",
                            Side, error, bin.state, stimulating ? "" : "not ", bin.adjust.name(),
                            bin.adjust_cycles, want.name(), want_cycles));
    end
  endfunction

  // Values that the unit holds for the slot
  function automatic void sample_slot();
    slot_tick_time = board.last_tick_time[Side];
    slot_state = bin.state;
    slot_locked = bin.state == BinLocked;
    slot_far_role = bin.far_role;
    slot_mismatch = bin.role_mismatch;
    slot_count_valid = bin.count_valid;
    slot_shared = longint'(bin.shared_count);
    slot_local = count;
    slot_link_active = bin.link_active;
    slot_linked = bin.linked_atten;
    board.check(bin.agc_linked === bin.link_active,
                $sformatf("side %0d AGC_LINKED %b with pairing %b", Side, bin.agc_linked,
                          bin.link_active));
    if (board.complementary() && role == BinLeader) board.leader_tick(slot_tick_time, count);
  endfunction

  always @(posedge clk) begin
    if (rst_n && tick.slot_tick) board.last_tick_time[Side] = $realtime;
  end

  // Link state, lock, roles, shared count and AGC, once per slot

  function automatic void check_slot();
    bit follower;
    bit leader;
    bit up_dut;
    bit settled;
    real sample_time;
    longint leader_count;
    int error;
    int leader_epoch;
    bit grid_seen;
    bit grid_unsure;
    bit learned;
    bit learn_unsure;
    follower = board.is_follower(Side);
    leader = board.complementary() && role == BinLeader;
    settled = slots_since_config > SettleSlots &&
              $realtime - board.reset_time[board.other(Side)] > SettleSlots * SlotCycles * board.period[Side];
    sample_time = $realtime - board.period[Side] * SampleToCheckCycles;
    board.take_arrivals(Side, sample_time);
    up_dut = slot_state == BinUp || slot_state == BinLocked;

    // Link state against both views of the model
    if (enable && settled) begin
      board.check(up_dut == board.early[Side].up || up_dut == board.late[Side].up,
                  $sformatf("side %0d link state %0d, model %0d or %0d", Side, slot_state,
                            board.early[Side].up, board.late[Side].up));
    end
    if (!enable && settled) begin
      board.check(slot_state == BinDown, $sformatf("side %0d not down while disabled", Side));
    end

    // Roles
    if (slot_locked) begin
      locked_slots++;
      if (settled) begin
        board.check(board.complementary(), $sformatf("side %0d locked with equal roles", Side));
      end
      board.locked_ever[Side] = 1;
      if (board.complementary()) board.complementary_lock_ever[Side] = 1;
    end
    if (settled && board.early[Side].up && board.late[Side].up) begin
      board.check(slot_far_role == board.role[board.other(Side)],
                  $sformatf("side %0d far role %0d", Side, slot_far_role));
      board.check(slot_mismatch == !board.complementary(),
                  $sformatf("side %0d role mismatch flag %0d", Side, slot_mismatch));
      if (!board.complementary()) mismatch_slots++;
    end

    // Frames from the leader's present grid, as far as the unit has surely seen them
    leader_epoch = board.reset_epoch[board.other(Side)];
    grid_seen = board.late[Side].last_good_epoch == leader_epoch;
    grid_unsure = board.early[Side].last_good_epoch == leader_epoch && !grid_seen;
    // A new lock learns the offset only from a whole far count, four good frames with
    // count_low rising, and until then the old offset holds
    learned = grid_seen && board.late[Side].whole_run >= BinPieces;
    learn_unsure = grid_unsure ||
                   (grid_seen && board.early[Side].whole_run >= BinPieces && !learned);

    // Grid of a follower. PHASE_ERROR at this phase already holds the moves made since
    // the slot started.
    alignment_valid = 0;
    if (follower && board.leader_slot(Side, slot_tick_time, leader_count, error)) begin
      alignment_valid = 1;
      alignment_error = error;
      if (settled && up_dut && board.late[Side].up && board.late[Side].ticks_without <= 1 &&
          grid_seen) begin
        int difference;
        difference = wrap_cycles(real'(bin.phase_error) - real'(error + slot_moves));
        board.check(difference <= PhaseErrorSlack && difference >= -PhaseErrorSlack,
                    $sformatf("side %0d phase error %0d for a grid error of %0d and %0d cycles moved",
                              Side, bin.phase_error, error, slot_moves));
      end
      if (slot_locked && settled) begin
        real magnitude;
        magnitude = error < 0 ? -error : error;
        board.check(magnitude <= BinAlignCycles,
                    $sformatf("side %0d locked with its grid %0d cycles off", Side, error));
        if (magnitude > board.worst_locked_alignment) board.worst_locked_alignment = magnitude;
        board.alignment_samples++;
      end
      if (!error_at_up_known && board.early[Side].up) begin
        error_at_up = error;
        error_at_up_known = 1;
      end
      if ((error < 0 ? -error : error) > BinAlignCycles) begin
        last_misaligned_time = slot_tick_time;
        aligned_since_time = -1.0;
      end else if (aligned_since_time < 0.0) begin
        aligned_since_time = slot_tick_time;
      end
    end

    // Shared count
    if (slot_count_valid) begin
      board.check(board.complementary_lock_ever[Side],
                  $sformatf("side %0d count valid before a lock with complementary roles", Side));
    end
    if (leader && slot_count_valid) begin
      board.check(slot_shared == slot_local,
                  $sformatf("side %0d leader shared count %0d, own count %0d", Side, slot_shared,
                            slot_local));
      expected_count_known[serial] = 1;
      expected_count[serial] = slot_local;
    end
    if (follower && slot_count_valid) begin
      longint want;
      bit known;
      known = 0;
      if (!settled || (slot_locked && learn_unsure)) begin
        known = 0;
      end else if (slot_locked && !learned && board.holdover_known[Side]) begin
        want = slot_local + board.holdover_difference[Side];
        known = 1;
      end else if (slot_locked && !learned) begin
        known = 0;
      end else if (slot_locked && alignment_valid && (alignment_error < 0 ? -alignment_error : alignment_error) <= BinAlignCycles) begin
        want = leader_count;
        known = 1;
        if (relock_pending) begin
          longint moved;
          moved = (want - slot_local) - difference_before;
          if (moved > 1 || moved < -1) jumps_expected++;
          relock_pending = 0;
        end
        board.holdover_difference[Side] = want - slot_local;
        board.holdover_known[Side] = 1;
      end else if (!slot_locked && board.holdover_known[Side]) begin
        want = slot_local + board.holdover_difference[Side];
        known = 1;
        holdover_slots++;
      end
      if (known) begin
        board.check(slot_shared == want,
                    $sformatf("side %0d follower shared count %0d, model %0d (%s)", Side,
                              slot_shared, want, slot_locked ? "locked" : "holdover"));
        expected_count_known[serial] = 1;
        expected_count[serial] = want;
      end
    end
    if (was_locked && !slot_locked && board.holdover_known[Side]) begin
      relock_pending = 1;
      difference_before = board.holdover_difference[Side];
    end
    was_locked = slot_locked;
    if (expected_count_known.exists(serial - 64)) begin
      expected_count_known.delete(serial - 64);
      expected_count.delete(serial - 64);
    end

    // AGC pairing
    if (slot_link_active) begin
      linked_slots++;
      // A pairing starts from frames sent K - 1 slots before, so the lock, and even the
      // complementary roles, may already be gone, but this side must have sent linked in
      // one of the last few slots
      if (!link_active_before) begin
        bit linked_sent;
        linked_sent = 0;
        for (longint back = serial - BinAgcPairDelay - 1; back <= serial; back++) begin
          if (sent_linked.exists(back) && sent_linked[back]) linked_sent = 1;
        end
        board.check(linked_sent,
                    $sformatf("side %0d starts linking its AGC without having sent linked", Side));
      end
    end
    link_active_before = slot_link_active;
    // Counts repeat after a leader reset, so a follower files its samples by count only
    // once it has learned the leader's present count
    if (expected_count_known.exists(serial) && board.own_by_serial[Side].exists(serial) &&
        (!follower || learned)) begin
      board.own_by_count[Side][expected_count[serial]] = board.own_by_serial[Side][serial];
      if (slot_link_active) begin
        board.linked_by_count[Side][expected_count[serial]] = slot_linked;
        board.check_agc(Side, expected_count[serial]);
      end else begin
        board.check_agc_unpaired(Side, expected_count[serial]);
      end
    end
  endfunction

endmodule
