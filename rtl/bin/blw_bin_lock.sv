// Binaural link state, phase detector and shared slot count
//
// Every good frame gives the slot phase at which its sync was decided. We take off the
// receiver's fixed latency, the modem delay and the interaural offset, and whatever the
// timebase has moved our grid since that sync, and wrap the rest into half a slot
// either way. That phase error decides the lock, and a follower turns it into one
// slot-length request per slot. The follower also rebuilds the leader's full slot count
// from four frames and keeps its offset to the local count.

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
    output logic                             role_mismatch_o,
    output logic signed [  BinPhaseErrW-1:0] phase_error_o,
    output logic                             count_valid_o,
    output logic        [     BinCountW-1:0] shared_count_o,
    output logic                             count_jump_o,
    output logic                             mismatch_rise_o,
    // Timebase
    output bin_adjust_e                      adjust_o,
    output logic        [      BinStepW-1:0] adjust_cycles_o
);

  // Sync decision to frame start of the sender, with no modem delay: the sender's
  // chip 15 starts at phase 309 and the receiver decides it 16 cycles later.
  localparam int unsigned RxLatency = FrameStartPhase + 1 + 15 * LinkChipCycles + 16;
  localparam int unsigned WideW = 14;
  localparam int unsigned ShiftW = 14;
  localparam int signed Slot = int'(SlotCycles);
  localparam int signed HalfSlot = int'(SlotCycles / 2);
  localparam logic signed [WideW-1:0] AlignLimit = WideW'(BinAlignCycles);
  localparam logic signed [WideW-1:0] ExtendLimit = WideW'(BinExtendMax);
  localparam int unsigned MeasStages = 4;
  localparam int unsigned RunW = $clog2(BinUpFrames + 1);
  localparam int unsigned SilentW = BinDownSlotsW + 2;

  // Expected arrival, from the registers
  logic signed [       WideW-1:0] expected_q;
  logic signed [       WideW-1:0] expected_mod_q;
  logic signed [       WideW-1:0] signed_offset;

  // Grid moves since each sync
  logic signed [      ShiftW-1:0] grid_shift_q;
  logic signed [      ShiftW-1:0] sync_shift_q;
  logic signed [      ShiftW-1:0] frame_shift_q;
  bin_adjust_e                    applied_kind_q;
  logic        [    BinStepW-1:0] applied_cycles_q;
  logic        [  SlotPhaseW-1:0] apply_phase;
  logic signed [      ShiftW-1:0] pending_shift;

  // Measurement pipeline
  logic        [  MeasStages-1:0] meas_q;
  logic signed [       WideW-1:0] diff_q;
  logic signed [       WideW-1:0] error_q;
  logic signed [       WideW-1:0] adjusted_q;
  logic signed [       WideW-1:0] final_q;
  logic signed [       WideW-1:0] arrival_time;
  logic        [   BinCountW-1:0] arrival_count_q;
  logic        [   BinCountW-1:0] frame_count_q;
  bin_role_e                      frame_role_q;
  logic                           frame_far_locked_q;
  logic signed [       WideW-1:0] wrap_in;
  logic signed [       WideW-1:0] wrap_out;
  logic                           aligned;
  logic                           complementary;

  // Link state
  bin_state_e                     state_q;
  bin_state_e                     state_d;
  logic        [        RunW-1:0] run_q;
  logic        [   SilentW-1:0] silent_q;
  logic        [   SilentW-1:0] down_limit;
  logic        [BinCountLowW-1:0] last_low_q;
  logic                           last_low_valid_q;
  logic                           consecutive;
  bin_role_e                      far_role_q;
  logic                           mismatch_q;
  logic signed [BinPhaseErrW-1:0] phase_error_q;

  // Leader count, rebuilt from the pieces
  logic        [ BinPieces-2:0][BinPieceW-1:0] pieces_q;
  logic        [BinPieceSelW-1:0]                piece_next_q;
  logic                                          piece_run_q;
  logic                                          group_done;
  logic        [   BinCountW-1:0]                far_count;
  logic        [  MeasStages-1:0]                group_pipe_q;
  logic                                          group_measured_q;

  // Shared count
  logic                           learn_q;
  logic                           count_valid_q;
  logic        [   BinCountW-1:0] count_offset_q;
  logic        [   BinCountW-1:0] new_offset;
  logic        [   BinCountW-1:0] offset_move;
  logic        [   BinCountW-1:0] shared_count_q;
  logic                           count_jump_q;
  logic signed [             2:0] slot_skew_q;

  // Requests
  bin_adjust_e                    adjust_q;
  logic        [    BinStepW-1:0] adjust_cycles_q;

  // Expected arrival phase. A follower's grid sits offset cycles after the leader's,
  // so the leader's frame arrives that much earlier in the follower's slot.
  assign signed_offset = (role_i == BinFollower) ? -WideW'(offset_i) : WideW'(offset_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expected_q <= '0;
      expected_mod_q <= '0;
    end else begin
      expected_q <= WideW'(RxLatency) + WideW'(modem_delay_i) + signed_offset;
      if (expected_q < 0) begin
        expected_mod_q <= expected_q + WideW'(Slot);
      end else if (expected_q >= WideW'(Slot)) begin
        expected_mod_q <= expected_q - WideW'(Slot);
      end else begin
        expected_mod_q <= expected_q;
      end
    end
  end

  // Grid moves, counted where the timebase applies them in the slot
  always_comb begin
    unique case (applied_kind_q)
      AdjExtend: apply_phase = BinExtendPhase0;
      AdjShorten: apply_phase = BinShortenPhase;
      AdjStep: apply_phase = BinStepPhase;
      default: apply_phase = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grid_shift_q <= '0;
      sync_shift_q <= '0;
      applied_kind_q <= AdjNone;
      applied_cycles_q <= '0;
    end else begin
      if (slot_tick_i) begin
        applied_kind_q <= adjust_q;
        applied_cycles_q <= adjust_cycles_q;
      end else if (applied_kind_q != AdjNone && slot_phase_i == apply_phase) begin
        applied_kind_q <= AdjNone;
        if (applied_kind_q == AdjShorten) begin
          grid_shift_q <= grid_shift_q - 1'b1;
        end else begin
          grid_shift_q <= grid_shift_q + ShiftW'(applied_cycles_q);
        end
      end
      if (sync_i) begin
        sync_shift_q <= grid_shift_q;
      end
    end
  end

  // A move that the timebase has taken at the tick but not yet made counts as made,
  // because the request that a new measurement gives replaces only the one not taken.
  always_comb begin
    unique case (applied_kind_q)
      AdjExtend, AdjStep: pending_shift = ShiftW'(applied_cycles_q);
      AdjShorten: pending_shift = '1;
      default: pending_shift = '0;
    endcase
  end

  // Wrap into half a slot either way
  always_comb begin
    if (wrap_in >= WideW'(HalfSlot)) begin
      wrap_out = wrap_in - WideW'(Slot);
    end else if (wrap_in < -WideW'(HalfSlot)) begin
      wrap_out = wrap_in + WideW'(Slot);
    end else begin
      wrap_out = wrap_in;
    end
  end

  assign wrap_in = meas_q[2] ? adjusted_q : diff_q;

  // Measurement pipeline: difference, wrap, grid moves, wrap again
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      meas_q <= '0;
      diff_q <= '0;
      error_q <= '0;
      adjusted_q <= '0;
      final_q <= '0;
      frame_shift_q <= '0;
      arrival_count_q <= '0;
      frame_count_q <= '0;
      frame_role_q <= BinLeader;
      frame_far_locked_q <= 1'b0;
    end else begin
      meas_q <= {meas_q[MeasStages-2:0], frame_valid_i};
      if (frame_valid_i) begin
        diff_q <= WideW'(arrival_phase_i) - expected_mod_q;
        arrival_count_q <= arrival_count_i;
        frame_role_q <= far_role_i;
        frame_far_locked_q <= (far_state_i == BinLocked);
      end
      if (meas_q[0]) begin
        error_q <= wrap_out;
        frame_shift_q <= grid_shift_q + pending_shift - sync_shift_q;
      end
      if (meas_q[1]) begin
        adjusted_q <= error_q - frame_shift_q;
      end
      if (meas_q[2]) begin
        final_q <= wrap_out;
      end
      if (group_done) begin
        frame_count_q <= far_count;
      end
    end
  end

  assign aligned = (final_q <= AlignLimit) && (final_q >= -AlignLimit);
  assign complementary = (frame_role_q != role_i);

  // Four consecutive frames bring the leader count, piece j in the frame whose
  // count bits 1:0 are j
  assign group_done = frame_valid_i && piece_run_q && (piece_next_q == BinPieceSelW'(BinPieces - 1)) &&
      (far_count_low_i[BinPieceSelW-1:0] == piece_next_q) && consecutive;
  assign far_count = {far_piece_i, pieces_q[2], pieces_q[1], pieces_q[0], far_count_low_i};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pieces_q <= '0;
      piece_next_q <= '0;
      piece_run_q <= 1'b0;
    end else if (frame_valid_i) begin
      if (far_count_low_i[BinPieceSelW-1:0] != BinPieceSelW'(BinPieces - 1)) begin
        pieces_q[far_count_low_i[BinPieceSelW-1:0]] <= far_piece_i;
      end
      if (far_count_low_i[BinPieceSelW-1:0] == '0) begin
        piece_run_q <= 1'b1;
        piece_next_q <= BinPieceSelW'(1);
      end else if (piece_run_q && consecutive && (far_count_low_i[BinPieceSelW-1:0] == piece_next_q)) begin
        piece_next_q <= piece_next_q + 1'b1;
        piece_run_q <= (piece_next_q != BinPieceSelW'(BinPieces - 1));
      end else begin
        piece_run_q <= 1'b0;
      end
    end else if (frame_error_i) begin
      piece_run_q <= 1'b0;
    end
  end

  // Up and down
  assign consecutive = last_low_valid_q && (far_count_low_i == last_low_q + 1'b1);
  assign down_limit = (down_slots_i == '0) ? SilentW'(1 << BinDownSlotsW) + 1'b1 :
      SilentW'(down_slots_i) + 1'b1;

  always_comb begin
    state_d = state_q;
    if (!enable_i) begin
      state_d = BinDown;
    end else if (slot_tick_i && (silent_q + 1'b1 >= down_limit)) begin
      state_d = BinDown;
    end else if (frame_valid_i && (state_q == BinDown) && (run_q == RunW'(BinUpFrames - 1)) &&
                 consecutive) begin
      state_d = BinUp;
    end else if (meas_q[3] && (state_q != BinDown)) begin
      if (complementary && (role_i == BinFollower ? aligned : frame_far_locked_q)) begin
        state_d = BinLocked;
      end else begin
        state_d = BinUp;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= BinDown;
      run_q <= '0;
      silent_q <= '0;
      last_low_q <= '0;
      last_low_valid_q <= 1'b0;
      far_role_q <= BinLeader;
      mismatch_q <= 1'b0;
      phase_error_q <= '0;
    end else begin
      state_q <= state_d;

      if (!enable_i) begin
        run_q <= '0;
        silent_q <= '0;
        last_low_valid_q <= 1'b0;
        mismatch_q <= 1'b0;
      end else if (frame_valid_i) begin
        silent_q <= '0;
        last_low_q <= far_count_low_i;
        last_low_valid_q <= 1'b1;
        if (consecutive && run_q != RunW'(BinUpFrames)) begin
          run_q <= run_q + 1'b1;
        end else if (!consecutive) begin
          run_q <= RunW'(1);
        end
      end else begin
        if (frame_error_i) begin
          run_q <= '0;
          last_low_valid_q <= 1'b0;
        end
        if (slot_tick_i && silent_q != '1) begin
          silent_q <= silent_q + 1'b1;
        end
      end
      if (state_d == BinDown && state_q != BinDown) begin
        run_q <= '0;
        mismatch_q <= 1'b0;
      end

      if (meas_q[3]) begin
        far_role_q <= frame_role_q;
        mismatch_q <= (state_q != BinDown) && !complementary;
        phase_error_q <= BinPhaseErrW'(final_q);
      end
    end
  end

  // Shared count. The frame decided at local count arrival_count belongs to the leader
  // slot that starts skew slots earlier or later on our grid, which follows from the
  // unwrapped arrival time.
  assign arrival_time = expected_q + final_q;
  assign new_offset = frame_count_q - arrival_count_q + BinCountW'(signed'(slot_skew_q));
  assign offset_move = new_offset - count_offset_q;

  always_comb begin
    if (arrival_time < 0) begin
      slot_skew_q = 3'sd1;
    end else if (arrival_time < WideW'(Slot)) begin
      slot_skew_q = 3'sd0;
    end else if (arrival_time < WideW'(2 * Slot)) begin
      slot_skew_q = -3'sd1;
    end else begin
      slot_skew_q = -3'sd2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      learn_q <= 1'b0;
      count_valid_q <= 1'b0;
      count_offset_q <= '0;
      shared_count_q <= '0;
      count_jump_q <= 1'b0;
    end else begin
      count_jump_q <= 1'b0;
      if (state_d == BinLocked && state_q != BinLocked) begin
        learn_q <= 1'b1;
      end else if (state_d != BinLocked) begin
        learn_q <= 1'b0;
      end

      if (role_i == BinLeader) begin
        count_offset_q <= '0;
        if (state_q == BinLocked) begin
          count_valid_q <= 1'b1;
        end
      end else if (learn_q && meas_q[3] && (state_d == BinLocked) && group_measured_q) begin
        learn_q <= 1'b0;
        count_offset_q <= new_offset;
        count_valid_q <= 1'b1;
        count_jump_q <= count_valid_q && (offset_move > BinCountW'(1)) && (offset_move < '1);
      end

      shared_count_q <= slot_count_i + count_offset_q;
    end
  end

  // The leader count of a complete group is taken once its fourth frame is measured
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      group_pipe_q <= '0;
      group_measured_q <= 1'b0;
    end else begin
      group_pipe_q <= {group_pipe_q[MeasStages-2:0], group_done};
      group_measured_q <= group_pipe_q[MeasStages-2];
    end
  end

  // Slot-length requests, follower only, one per measured frame and held to the slot tick
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      adjust_q <= AdjNone;
      adjust_cycles_q <= '0;
    end else begin
      if (slot_tick_i) begin
        adjust_q <= AdjNone;
        adjust_cycles_q <= '0;
      end
      if (meas_q[3] && enable_i && (role_i == BinFollower) && (state_q != BinDown) && complementary) begin
        if (aligned) begin
          if (final_q > 0) begin
            adjust_q <= AdjExtend;
            adjust_cycles_q <= BinStepW'(1);
          end else if (final_q < 0) begin
            adjust_q <= AdjShorten;
            adjust_cycles_q <= BinStepW'(1);
          end else begin
            adjust_q <= AdjNone;
            adjust_cycles_q <= '0;
          end
        end else if (!stimulating_i) begin
          adjust_q <= AdjStep;
          adjust_cycles_q <= (final_q > 0) ? BinStepW'(final_q) : BinStepW'(final_q + WideW'(Slot));
        end else begin
          adjust_q <= AdjExtend;
          if (final_q > 0 && final_q < ExtendLimit) begin
            adjust_cycles_q <= BinStepW'(final_q);
          end else begin
            adjust_cycles_q <= BinStepW'(BinExtendMax);
          end
        end
      end
    end
  end

  assign state_o = state_q;
  assign far_role_o = far_role_q;
  assign role_mismatch_o = mismatch_q;
  assign phase_error_o = (role_i == BinLeader) ? '0 : phase_error_q;
  assign count_valid_o = count_valid_q;
  assign shared_count_o = (role_i == BinLeader) ? slot_count_i : shared_count_q;
  assign count_jump_o = count_jump_q;
  assign mismatch_rise_o = meas_q[3] && (state_q != BinDown) && !complementary && !mismatch_q;
  assign adjust_o = adjust_q;
  assign adjust_cycles_o = adjust_cycles_q;

endmodule
