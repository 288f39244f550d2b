// Binaural link state, phase detector and shared slot count
//
// Every good frame gives the slot phase at which its sync was decided. From the phase
// where a frame on an aligned grid would be decided (receive latency plus modem delay
// less the offset) we get the grid error E, positive when we are late, and add what
// the timebase has moved our grid since that sync. E decides the lock, and a follower
// turns it into one slot-length request per slot. The follower also rebuilds the
// leader's 32-bit count from the last four frames and learns its offset at each lock.

module blw_bin_lock
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             slot_tick_i,
    input  logic        [    SlotPhaseW-1:0] slot_phase_i,
    input  logic        [     BinCountW-1:0] slot_count_i,
    input  logic                             stimulating_i,
    // Configuration
    input  logic                             enable_i,
    input  bin_role_e                        role_i,
    input  logic        [ BinDownSlotsW-1:0] down_slots_i,
    input  logic        [BinModemDelayW-1:0] modem_delay_i,
    input  logic signed [    BinOffsetW-1:0] offset_i,
    // Receiver
    input  logic                             sync_i,
    input  logic                             frame_valid_i,
    input  logic                             frame_error_i,
    input  bin_role_e                        far_role_i,
    input  bin_state_e                       far_state_i,
    input  logic        [  BinCountLowW-1:0] far_count_low_i,
    input  logic        [     BinPieceW-1:0] far_piece_i,
    input  logic        [    SlotPhaseW-1:0] arrival_phase_i,
    input  logic        [     BinCountW-1:0] arrival_count_i,
    // State and count
    output bin_state_e                       state_o,
    output bin_role_e                        far_role_o,
    output logic                             far_up_o,
    output logic                             role_mismatch_o,
    output logic                             mismatch_rise_o,
    output logic signed [  BinPhaseErrW-1:0] phase_error_o,
    output logic                             count_valid_o,
    output logic        [     BinCountW-1:0] shared_count_o,
    output logic                             count_jump_o,
    output logic        [     EventArgW-1:0] count_change_o,
    output logic                             count_learn_o,
    // Timebase
    output bin_adjust_e                      adjust_o,
    output logic        [      BinStepW-1:0] adjust_cycles_o,
    output logic                             step_taken_o
);

  // Cycles from the sender's first chip on its line to our sync decision, with no
  // modem delay: chip 15 starts 300 cycles later, and the synchronizer, the median
  // and the middle of the chip add 16.
  localparam int unsigned RxLatency = 15 * LinkChipCycles + 16;
  localparam int unsigned FirstChipPhase = FrameStartPhase + 1;
  localparam int unsigned WideW = 14;
  localparam int unsigned ShiftW = 14;
  localparam logic signed [WideW-1:0] Slot = WideW'(SlotCycles);
  localparam logic signed [WideW-1:0] HalfSlot = WideW'(SlotCycles / 2);
  localparam logic signed [WideW-1:0] LockLimit = WideW'(BinLockWindow);
  localparam logic signed [WideW-1:0] ExtendLimit = WideW'(BinExtendMax);
  localparam int unsigned MeasStages = 4;
  localparam int unsigned RunW = $clog2(BinUpFrames + 1);
  localparam int unsigned SilentW = BinDownSlotsW + 2;
  localparam int unsigned StepsW = 2;

  // Expected decision phase, from the registers
  logic signed [       WideW-1:0]                expected_q;
  logic signed [       WideW-1:0]                expected_mod_q;
  logic signed [       WideW-1:0]                signed_offset;

  // Grid moves since each sync
  logic signed [      ShiftW-1:0]                grid_shift_q;
  logic signed [      ShiftW-1:0]                sync_shift_q;
  logic signed [      ShiftW-1:0]                frame_shift_q;
  logic                                          step_open_q;
  logic        [      StepsW-1:0]                steps_q;
  logic        [      StepsW-1:0]                sync_steps_q;
  logic                                          sync_open_q;
  logic                                          frame_clean;
  logic                                          step_wait_q;
  logic                                          step_taken;
  logic        [  SlotPhaseW-1:0]                last_phase_q;
  logic                                          phase_held;
  logic                                          phase_skipped;

  // Measurement pipeline
  logic        [  MeasStages-1:0]                meas_q;
  logic signed [       WideW-1:0]                diff_q;
  logic signed [       WideW-1:0]                error_q;
  logic signed [       WideW-1:0]                adjusted_q;
  logic signed [       WideW-1:0]                final_q;
  logic signed [       WideW-1:0]                wrap_in;
  logic signed [       WideW-1:0]                wrap_out;
  logic        [   BinCountW-1:0]                arrival_count_q;
  logic                                          arrival_on_tick_q;
  bin_role_e                                     frame_role_q;
  bin_state_e                                    frame_state_q;
  logic                                          aligned;
  logic                                          complementary;
  logic                                          from_leader;
  logic                                          locked_now;
  logic                                          low_mismatch;
  logic                                          whole_mismatch;
  logic                                          count_mismatch;

  // Link state
  bin_state_e                                    state_q;
  bin_state_e                                    state_d;
  logic        [        RunW-1:0]                run_q;
  logic        [        RunW-1:0]                run_d;
  logic        [     SilentW-1:0]                silent_q;
  logic        [     SilentW-1:0]                down_tick;
  logic        [BinCountLowW-1:0]                last_low_q;
  logic                                          last_low_valid_q;
  logic                                          consecutive;
  logic                                          mismatch_q;
  bin_role_e                                     far_role_q;
  logic signed [       WideW-1:0]                live_q;
  logic                                          live_in_window;
  logic                                          requesting;
  bin_adjust_e                                   adjust;
  logic        [    BinStepW-1:0]                adjust_cycles;
  logic signed [       WideW-1:0]                error_base_q;
  logic signed [       WideW-1:0]                live_error;

  // Far count from the last four frames
  logic        [   BinPieces-1:0][BinPieceW-1:0] pieces_q;
  logic        [   BinPieces-1:0][BinPieceW-1:0] pieces_d;
  logic        [   BinCountW-1:0]                far_raw;
  logic                                          far_carry;
  logic        [   BinCountW-1:0]                far_count_q;
  logic                                          far_count_ok_q;
  logic        [        RunW-1:0]                far_frames_q;
  logic                                          far_in_time;

  // Shared count
  logic                                          count_valid_q;
  logic        [   BinCountW-1:0]                count_offset_q;
  logic        [   BinCountW-1:0]                count_base_q;
  logic        [   BinCountW-1:0]                new_offset_q;
  logic signed [             2:0]                slot_skew_q;
  logic signed [             2:0]                slot_wrap;
  logic        [   BinCountW-1:0]                offset_move;
  logic                                          count_jump_q;
  logic                                          count_learn_q;
  logic                                          learn_pending_q;
  logic        [   EventArgW-1:0]                count_change_q;
  logic signed [       WideW-1:0]                arrival_time;
  logic signed [             2:0]                slot_skew;

  // Requests
  logic        [    BinStepW-1:0]                step_length;

  // Expected decision phase. A follower sits OFFSET after the leader, so the leader's
  // frame is decided that much earlier in the follower's slot.
  assign signed_offset = (role_i == BinFollower) ? -WideW'(offset_i) : WideW'(offset_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expected_q <= '0;
      expected_mod_q <= '0;
    end else begin
      expected_q <= WideW'(FirstChipPhase + RxLatency) + WideW'(modem_delay_i) + signed_offset;
      if (expected_q < 0) begin
        expected_mod_q <= expected_q + Slot;
      end else if (expected_q >= Slot) begin
        expected_mod_q <= expected_q - Slot;
      end else begin
        expected_mod_q <= expected_q;
      end
    end
  end

  // Grid moves, counted as the timebase makes them: a held phase adds a cycle and a
  // skipped one takes one off. The timebase refuses a step while we stimulate.
  assign step_taken = slot_tick_i && (adjust == AdjStep) && !stimulating_i;
  assign phase_held = (slot_phase_i == last_phase_q);
  assign phase_skipped = (slot_phase_i == last_phase_q + SlotPhaseW'(2));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_phase_q <= '0;
      grid_shift_q <= '0;
      sync_shift_q <= '0;
      step_open_q <= 1'b0;
      steps_q <= '0;
      sync_steps_q <= '0;
      sync_open_q <= 1'b0;
    end else begin
      last_phase_q <= slot_phase_i;
      if (phase_held) begin
        grid_shift_q <= grid_shift_q + 1'b1;
      end else if (phase_skipped) begin
        grid_shift_q <= grid_shift_q - 1'b1;
      end

      // A step is made at the end of the slot that takes it. A frame is clean when no
      // step was being made at its sync and none has been taken since.
      if (slot_tick_i) begin
        step_open_q <= step_taken;
      end
      if (step_taken) begin
        steps_q <= steps_q + 1'b1;
      end

      if (sync_i) begin
        sync_shift_q <= grid_shift_q;
        sync_steps_q <= steps_q + StepsW'(step_taken);
        sync_open_q  <= step_open_q || step_taken;
      end
    end
  end

  // Wrap into -1,280 to 1,279
  always_comb begin
    if (wrap_in >= HalfSlot) begin
      wrap_out = wrap_in - Slot;
    end else if (wrap_in < -HalfSlot) begin
      wrap_out = wrap_in + Slot;
    end else begin
      wrap_out = wrap_in;
    end
  end

  assign wrap_in = meas_q[2] ? adjusted_q : diff_q;

  // A correction that wraps means the moves since the sync carried our slot numbering
  // across a slot of the far grid, as a step from a late grid does
  always_comb begin
    if (adjusted_q >= HalfSlot) begin
      slot_wrap = 3'sd1;
    end else if (adjusted_q < -HalfSlot) begin
      slot_wrap = -3'sd1;
    end else begin
      slot_wrap = 3'sd0;
    end
  end

  // Measurement: E, wrapped, plus the grid moves since the sync, wrapped again
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      meas_q <= '0;
      diff_q <= '0;
      error_q <= '0;
      adjusted_q <= '0;
      final_q <= '0;
      frame_shift_q <= '0;
      arrival_count_q <= '0;
      arrival_on_tick_q <= 1'b0;
      frame_role_q <= BinLeader;
      frame_state_q <= BinDown;
    end else begin
      meas_q <= {meas_q[MeasStages-2:0], frame_valid_i};
      if (frame_valid_i) begin
        diff_q <= expected_mod_q - WideW'(arrival_phase_i);
        arrival_count_q <= arrival_count_i;
        arrival_on_tick_q <= (arrival_phase_i == '0);
        frame_role_q <= far_role_i;
        frame_state_q <= far_state_i;
      end
      if (meas_q[0]) begin
        error_q <= wrap_out;
        frame_shift_q <= grid_shift_q - sync_shift_q;
      end
      if (meas_q[1]) begin
        adjusted_q <= error_q + frame_shift_q;
      end
      if (meas_q[2]) begin
        final_q <= wrap_out;
      end
    end
  end

  assign frame_clean = (sync_steps_q == steps_q) && !sync_open_q;
  assign complementary = (frame_role_q != role_i);

  assign from_leader = (frame_role_q == BinLeader);
  assign aligned = (final_q <= LockLimit) && (final_q >= -LockLimit);

  // A locked follower whose learned offset no longer fits the leader's count has missed
  // a restart of that count, so it falls back to up and learns again. count_low is
  // checked on every good frame and the whole count on every frame that completes one,
  // because a restart by a multiple of 16 slots leaves count_low as it was.
  assign low_mismatch = (new_offset_q[BinCountLowW-1:0] != count_offset_q[BinCountLowW-1:0]);
  assign whole_mismatch = far_count_ok_q && (new_offset_q != count_offset_q);
  assign count_mismatch = count_valid_q && !learn_pending_q && (state_q == BinLocked) &&
      (low_mismatch || whole_mismatch);

  always_comb begin
    if (role_i == BinFollower) begin
      locked_now = complementary && aligned && !count_mismatch &&
          (frame_state_q == BinUp || frame_state_q == BinLocked);
    end else begin
      locked_now = complementary && (frame_state_q == BinLocked);
    end
  end

  // Up and down
  assign consecutive = last_low_valid_q && (far_count_low_i == last_low_q + 1'b1);
  assign down_tick   = SilentW'(down_slots_i) + SilentW'(2);

  always_comb begin
    if (!consecutive) begin
      run_d = RunW'(1);
    end else if (run_q != RunW'(BinUpFrames)) begin
      run_d = run_q + 1'b1;
    end else begin
      run_d = run_q;
    end
  end

  always_comb begin
    state_d = state_q;
    if (!enable_i) begin
      state_d = BinDown;
    end else if (frame_valid_i && state_q == BinDown && run_d == RunW'(BinUpFrames)) begin
      state_d = BinUp;
    end else if (slot_tick_i && !frame_valid_i && (silent_q + 1'b1 >= down_tick)) begin
      state_d = BinDown;
    end else if (meas_q[3] && state_q != BinDown) begin
      state_d = locked_now ? BinLocked : BinUp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= BinDown;
      run_q <= '0;
      silent_q <= '0;
      last_low_q <= '0;
      last_low_valid_q <= 1'b0;
      mismatch_q <= 1'b0;
      far_role_q <= BinLeader;
    end else begin
      state_q <= state_d;

      if (!enable_i) begin
        run_q <= '0;
        silent_q <= '0;
        last_low_valid_q <= 1'b0;
      end else if (frame_valid_i) begin
        silent_q <= '0;
        last_low_q <= far_count_low_i;
        last_low_valid_q <= 1'b1;
        run_q <= run_d;
      end else begin
        if (frame_error_i) begin
          run_q <= '0;
          last_low_valid_q <= 1'b0;
        end
        if (slot_tick_i && silent_q != '1) begin
          silent_q <= silent_q + 1'b1;
        end
      end

      if (state_d == BinDown) begin
        mismatch_q <= 1'b0;
      end else if (meas_q[3]) begin
        mismatch_q <= !complementary;
      end

      if (meas_q[3]) begin
        far_role_q <= frame_role_q;
      end
    end
  end

  // The live estimate, PHASE_ERROR, follows the grid moves made after the last frame,
  // so a step shows at once and not only with the next frame
  always_comb begin
    live_error = error_base_q + grid_shift_q;
    if (live_error >= HalfSlot) begin
      live_error = live_error - Slot;
    end else if (live_error < -HalfSlot) begin
      live_error = live_error + Slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      error_base_q <= '0;
      live_q       <= '0;
    end else begin
      if (meas_q[3] && role_i == BinFollower && from_leader) begin
        error_base_q <= final_q - grid_shift_q;
      end
      live_q <= live_error;
    end
  end

  // Far count. Of the last four frames, those with j above ours belong to the group
  // before ours, so their pieces may need the carry that the group step brought.
  always_comb begin
    pieces_d = pieces_q;
    pieces_d[far_count_low_i[BinPieceSelW-1:0]] = far_piece_i;
  end

  always_comb begin
    far_raw = {pieces_d[3], pieces_d[2], pieces_d[1], pieces_d[0], far_count_low_i};
    unique case (far_count_low_i[BinPieceSelW-1:0])
      2'd0: far_carry = (far_raw[10:2] == '0);
      2'd1: far_carry = (far_raw[17:2] == '0);
      2'd2: far_carry = (far_raw[24:2] == '0);
      default: far_carry = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pieces_q <= '0;
      far_count_q <= '0;
      far_count_ok_q <= 1'b0;
    end else if (frame_valid_i) begin
      pieces_q <= pieces_d;
      far_count_ok_q <= (run_d == RunW'(BinUpFrames)) && far_in_time &&
          (far_frames_q >= RunW'(BinUpFrames - 1));
      unique case (far_count_low_i[BinPieceSelW-1:0])
        2'd0: far_count_q <= far_raw + BinCountW'({far_carry, 11'd0});
        2'd1: far_count_q <= far_raw + BinCountW'({far_carry, 18'd0});
        2'd2: far_count_q <= far_raw + BinCountW'({far_carry, 25'd0});
        default: far_count_q <= far_raw;
      endcase
    end
  end

  // The four frames of a far count must also follow each other in time. Their count
  // bits alone would let a far side that restarted after a reset join pieces of its old
  // count to its new one, one time in sixteen. A tick in the cycle of the strobe counts
  // as one between the two frames.
  assign far_in_time = (silent_q < SilentW'(2)) || (silent_q == SilentW'(2) && !slot_tick_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      far_frames_q <= '0;
    end else if (!enable_i || frame_error_i) begin
      far_frames_q <= '0;
    end else if (frame_valid_i && !far_in_time) begin
      far_frames_q <= RunW'(1);
    end else if (frame_valid_i && far_frames_q != RunW'(BinUpFrames)) begin
      far_frames_q <= far_frames_q + 1'b1;
    end
  end

  // Shared count. The frame decided in local slot n belongs to the leader slot that our
  // aligned slot n - k carries, k being the whole slots in its unwrapped decision time.
  assign arrival_time = expected_q - error_q;

  always_comb begin
    if (arrival_time < 0) begin
      slot_skew = -3'sd1;
    end else if (arrival_time < Slot) begin
      slot_skew = 3'sd0;
    end else if (arrival_time < 2 * Slot) begin
      slot_skew = 3'sd1;
    end else begin
      slot_skew = 3'sd2;
    end
  end

  assign offset_move = new_offset_q - count_offset_q;

  // One wide add per stage, done by the time the frame's lock is decided
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_skew_q  <= '0;
      count_base_q <= '0;
      new_offset_q <= '0;
    end else begin
      // A sync at phase 0 was decided in the tick cycle, while the slot count still held
      // the slot before, so the count it came with is one short
      if (meas_q[1]) begin
        slot_skew_q  <= slot_skew - (arrival_on_tick_q ? 3'sd1 : 3'sd0);
        count_base_q <= far_count_q - arrival_count_q;
      end
      if (meas_q[2]) begin
        new_offset_q <= count_base_q + BinCountW'(slot_skew_q + slot_wrap);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      learn_pending_q <= 1'b0;
      count_offset_q <= '0;
      count_jump_q <= 1'b0;
      count_learn_q <= 1'b0;
      count_change_q <= '0;
    end else begin
      count_jump_q  <= 1'b0;
      count_learn_q <= 1'b0;
      // A follower learns from the first locked frame that has a whole far count
      if (!enable_i) begin
        count_valid_q   <= 1'b0;
        learn_pending_q <= 1'b0;
      end else if (role_i == BinLeader) begin
        learn_pending_q <= 1'b0;
        if (state_d == BinLocked) begin
          count_valid_q <= 1'b1;
        end
      end else if (state_d != BinLocked) begin
        learn_pending_q <= 1'b0;
      end else if (meas_q[3] && (state_q != BinLocked || learn_pending_q)) begin
        if (far_count_ok_q) begin
          learn_pending_q <= 1'b0;
          count_valid_q <= 1'b1;
          count_offset_q <= new_offset_q;
          count_learn_q <= 1'b1;
          count_jump_q <= count_valid_q && (offset_move > BinCountW'(1)) && (offset_move != '1);
          count_change_q <= offset_move[EventArgW-1:0];
        end else begin
          learn_pending_q <= 1'b1;
        end
      end
      if (role_i == BinLeader) begin
        count_offset_q <= '0;
      end
    end
  end

  // Slot-length requests: follower only, up, last good frame from a leader. The
  // timebase takes the request in the tick cycle, and it comes from the live estimate,
  // which already holds every move made so far.
  assign live_in_window = (live_q <= LockLimit) && (live_q >= -LockLimit);
  assign step_length = (live_q < 0) ? BinStepW'(-live_q) : BinStepW'(Slot - live_q);
  assign requesting = enable_i && (role_i == BinFollower) && (state_q != BinDown) &&
      (far_role_q == BinLeader);

  always_comb begin
    adjust = AdjNone;
    adjust_cycles = '0;
    if (requesting) begin
      if (!live_in_window && !stimulating_i) begin
        if (!step_wait_q) begin
          adjust = AdjStep;
          adjust_cycles = step_length;
        end
      end else if (!live_in_window) begin
        adjust = AdjExtend;
        adjust_cycles = (step_length < BinStepW'(ExtendLimit)) ? step_length :
            BinStepW'(ExtendLimit);
      end else if (state_q == BinLocked && live_q < 0) begin
        adjust = AdjExtend;
        adjust_cycles = BinStepW'(1);
      end else if (state_q == BinLocked && live_q > 0) begin
        adjust = AdjShorten;
        adjust_cycles = BinStepW'(1);
      end
    end
  end

  // After a step we wait for a frame that started after it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_wait_q <= 1'b0;
    end else if (!enable_i || role_i == BinLeader) begin
      step_wait_q <= 1'b0;
    end else if (step_taken) begin
      step_wait_q <= 1'b1;
    end else if (meas_q[3] && frame_clean) begin
      step_wait_q <= 1'b0;
    end
  end

  assign state_o = state_q;
  assign far_role_o = far_role_q;
  assign far_up_o = (frame_state_q == BinUp) || (frame_state_q == BinLocked);
  assign role_mismatch_o = mismatch_q;
  assign mismatch_rise_o = meas_q[3] && (state_d != BinDown) && !complementary && !mismatch_q;
  assign phase_error_o = (role_i == BinLeader) ? '0 : BinPhaseErrW'(live_q);
  assign count_valid_o = count_valid_q;
  assign shared_count_o = (role_i == BinLeader) ? slot_count_i : slot_count_i + count_offset_q;
  assign count_jump_o = count_jump_q;
  assign count_change_o = count_change_q;
  assign count_learn_o = count_learn_q;
  assign adjust_o = adjust;
  assign adjust_cycles_o = adjust_cycles;
  assign step_taken_o = step_taken;

endmodule
