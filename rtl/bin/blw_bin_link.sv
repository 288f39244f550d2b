// Binaural synchronization link
//
// One frame per slot goes out on bin_tx_o with our role, link state, shared count
// bits, AGC attenuation and a mailbox byte, and the frames from the far side are
// decoded from bin_rx_i. The lock unit turns each good frame into the link state, the
// follower's slot-length requests to the timebase and the shared count, and the AGC
// pairing and the mailbox take their fields from the same frames.

module blw_bin_link
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
           blw_tick_if.dst  tick,
           blw_bin_if.link  bin,
    output logic            bin_tx_o,
    input  logic            bin_rx_i,
           blw_event_if.src events
);

  // Transmit
  logic                           tx_enable;
  logic                           frame_start;
  logic                           frame_end;
  bin_head_t                      tx_head;
  logic        [   BinCountW-1:0] tx_count;
  logic        [   BinAttenW-1:0] own_code;
  logic                           mail_field_valid;
  logic        [ BinMailNumW-1:0] mail_field_num;
  logic        [ BinMailPosW-1:0] mail_field_pos;
  logic        [             7:0] mail_field_byte;

  // Receive
  logic                           rx_sync;
  logic                           rx_valid;
  logic                           rx_error;
  logic                           rx_frame_valid;
  logic                           rx_frame_error;
  bin_head_t                      rx_head;
  logic        [  SlotPhaseW-1:0] arrival_phase;
  logic        [   BinCountW-1:0] arrival_count;

  // Lock
  bin_state_e                     state;
  bin_state_e                     state_q;
  logic                           count_valid;
  logic        [   BinCountW-1:0] shared_count;
  logic                           count_jump;
  logic                           mismatch_rise;
  logic                           far_up;
  logic        [   EventArgW-1:0] count_change;
  logic                           both_up;
  logic                           count_learn;
  logic                           step_taken;
  logic                           lost_event;
  logic        [ BinMailNumW-1:0] lost_inc;
  logic                           learned_q;
  logic                           tx_linked;
  bin_state_e                     far_state;
  logic                           far_linked;
  bin_adjust_e                    adjust;
  logic        [    BinStepW-1:0] adjust_cycles;
  logic        [BinMailLostW-1:0] mail_lost;

  assign tx_enable = bin.enable;

  // Frame fields, taken by the transmitter at the frame start
  assign tx_count  = count_valid ? shared_count : bin.slot_count;

  always_comb begin
    tx_head = '0;
    tx_head.role = bin.role;
    tx_head.state = tx_linked ? FrameLinked : bin_frame_state_e'(state);
    tx_head.count_low = tx_count[BinCountLowW-1:0];
    unique case (tx_count[BinPieceSelW-1:0])
      2'd0: tx_head.count_piece = tx_count[BinCountLowW+:BinPieceW];
      2'd1: tx_head.count_piece = tx_count[BinCountLowW+BinPieceW+:BinPieceW];
      2'd2: tx_head.count_piece = tx_count[BinCountLowW+2*BinPieceW+:BinPieceW];
      default: tx_head.count_piece = tx_count[BinCountLowW+3*BinPieceW+:BinPieceW];
    endcase
    tx_head.atten = own_code;
    tx_head.mail_valid = mail_field_valid;
    tx_head.mail_num = mail_field_num;
    tx_head.mail_pos = mail_field_pos;
    tx_head.mail_byte = mail_field_valid ? mail_field_byte : '0;
  end

  blw_bin_tx #(
      .PayloadW(BinHeadBits)
  ) u_tx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (tx_enable),
      .chip_en_i    (tick.chip_en),
      .slot_phase_i (bin.slot_phase),
      .payload_i    (tx_head),
      .frame_start_o(frame_start),
      .frame_end_o  (frame_end),
      .tx_o         (bin_tx_o)
  );

  // Receive, ignored while the link is off
  blw_bin_rx #(
      .PayloadW(BinHeadBits),
      .CountW  (BinCountW)
  ) u_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (bin.enable),
      .rx_i           (bin_rx_i),
      .slot_phase_i   (bin.slot_phase),
      .slot_count_i   (bin.slot_count),
      .sync_o         (rx_sync),
      .frame_valid_o  (rx_valid),
      .frame_error_o  (rx_error),
      .payload_o      (rx_head),
      .arrival_phase_o(arrival_phase),
      .arrival_count_o(arrival_count)
  );

  assign rx_frame_valid = rx_valid && bin.enable;
  assign rx_frame_error = rx_error && bin.enable;

  // A far side that sends linked is locked for every rule of the lock unit
  assign far_linked = (rx_head.state == FrameLinked);
  assign far_state = far_linked ? BinLocked : bin_state_e'(rx_head.state);

  // Link state, phase detector and shared count
  blw_bin_lock u_lock (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slot_tick_i    (bin.slot_tick),
      .slot_phase_i   (bin.slot_phase),
      .slot_count_i   (bin.slot_count),
      .stimulating_i  (bin.stimulating),
      .enable_i       (bin.enable),
      .role_i         (bin.role),
      .down_slots_i   (bin.down_slots),
      .modem_delay_i  (bin.modem_delay),
      .offset_i       (bin.offset),
      .sync_i         (rx_sync),
      .frame_valid_i  (rx_frame_valid),
      .frame_error_i  (rx_frame_error),
      .far_role_i     (rx_head.role),
      .far_state_i    (far_state),
      .far_count_low_i(rx_head.count_low),
      .far_piece_i    (rx_head.count_piece),
      .arrival_phase_i(arrival_phase),
      .arrival_count_i(arrival_count),
      .state_o        (state),
      .far_role_o     (bin.far_role),
      .far_up_o       (far_up),
      .role_mismatch_o(bin.role_mismatch),
      .mismatch_rise_o(mismatch_rise),
      .phase_error_o  (bin.phase_error),
      .count_valid_o  (count_valid),
      .shared_count_o (shared_count),
      .count_jump_o   (count_jump),
      .count_change_o (count_change),
      .count_learn_o  (count_learn),
      .adjust_o       (adjust),
      .adjust_cycles_o(adjust_cycles),
      .step_taken_o   (step_taken)
  );

  assign bin.adjust = adjust;
  assign bin.adjust_cycles = adjust_cycles;
  assign bin.state = state;
  assign bin.count_valid = count_valid;
  assign bin.shared_count = shared_count;
  assign bin.count_jump = count_jump;
  assign bin.state_change = bin.enable && (state != state_q);

  // AGC pairing. We send linked while locked with the leader's count, which a follower
  // has once it learns its offset after the lock, and with agc_link set in the AGC's map.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      learned_q <= 1'b0;
    end else if (count_learn) begin
      learned_q <= 1'b1;
    end else if (state != BinLocked) begin
      learned_q <= 1'b0;
    end
  end

  assign tx_linked = (state == BinLocked) && count_valid && bin.agc_link &&
      ((bin.role == BinLeader) || learned_q || count_learn);

  blw_bin_agc_pair u_agc_pair (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (bin.enable),
      .slot_tick_i    (bin.slot_tick),
      .shared_low_i   (tx_count[BinIndexW-1:0]),
      .own_valid_i    (bin.own_valid),
      .own_atten_i    (bin.own_atten),
      .own_code_o     (own_code),
      .frame_start_i  (frame_start),
      .frame_count_i  (tx_head.count_low),
      .frame_linked_i (tx_linked),
      .remote_valid_i (rx_frame_valid),
      .remote_linked_i(far_linked),
      .remote_count_i (rx_head.count_low),
      .remote_code_i  (rx_head.atten),
      .sample_index_o (bin.sample_index),
      .link_active_o  (bin.link_active),
      .linked_atten_o (bin.linked_atten),
      .remote_atten_o (bin.remote_atten)
  );

  assign bin.agc_linked = bin.link_active;

  // Mailbox
  assign both_up = (state != BinDown) && far_up;

  blw_bin_mailbox u_mailbox (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (bin.enable),
      .slot_tick_i     (bin.slot_tick),
      .both_up_i       (both_up),
      .tx_valid_i      (bin.mail_tx_valid),
      .tx_ready_o      (bin.mail_tx_ready),
      .tx_word_i       (bin.mail_tx_word),
      .tx_busy_o       (bin.mail_tx_busy),
      .tx_num_o        (bin.mail_tx_num),
      .tx_done_o       (bin.mail_tx_done),
      .frame_start_i   (frame_start),
      .frame_end_i     (frame_end),
      .field_valid_o   (mail_field_valid),
      .field_num_o     (mail_field_num),
      .field_pos_o     (mail_field_pos),
      .field_byte_o    (mail_field_byte),
      .rx_frame_valid_i(rx_frame_valid),
      .rx_mail_valid_i (rx_head.mail_valid),
      .rx_num_i        (rx_head.mail_num),
      .rx_pos_i        (rx_head.mail_pos),
      .rx_byte_i       (rx_head.mail_byte),
      .rx_count_i      (rx_head.count_low),
      .rx_valid_o      (bin.mail_rx_valid),
      .rx_word_o       (bin.mail_rx_word),
      .rx_num_o        (bin.mail_rx_num),
      .rx_new_o        (bin.mail_rx_new),
      .rx_read_i       (bin.mail_rx_read),
      .lost_o          (mail_lost),
      .lost_event_o    (lost_event),
      .lost_inc_o      (lost_inc)
  );

  assign bin.mail_lost = mail_lost;

  // Events, one place for each code, state changes first
  typedef enum logic [2:0] {
    PlaceState,
    PlaceMismatch,
    PlaceJump,
    PlaceStep,
    PlaceLost
  } place_e;

  localparam int unsigned Places = 5;

  logic        [Places-1:0]                raise;
  logic        [Places-1:0]                pending_q;
  logic        [Places-1:0][EventArgW-1:0] raise_arg;
  logic        [Places-1:0][EventArgW-1:0] arg_q;
  logic        [Places-1:0]                take;
  logic        [Places-1:0]                drop;
  logic        [Places-1:0]                first;
  event_code_e                             place_code[Places];

  assign place_code[PlaceState] = EvBinState;
  assign place_code[PlaceMismatch] = EvBinMismatch;
  assign place_code[PlaceJump] = EvBinCountJump;
  assign place_code[PlaceStep] = EvBinStep;
  assign place_code[PlaceLost] = EvBinMailLost;

  // A disabled link raises nothing, not even its own fall to down
  assign raise[PlaceState] = bin.enable && (state != state_q);
  assign raise[PlaceMismatch] = bin.enable && mismatch_rise;
  assign raise[PlaceJump] = bin.enable && count_jump;
  assign raise[PlaceStep] = bin.enable && step_taken;
  assign raise[PlaceLost] = bin.enable && lost_event;

  assign raise_arg[PlaceState] = EventArgW'({state_q, state});
  assign raise_arg[PlaceMismatch] = EventArgW'(bin.role);
  assign raise_arg[PlaceJump] = count_change;
  assign raise_arg[PlaceStep] = EventArgW'(adjust_cycles);
  assign raise_arg[PlaceLost] = EventArgW'(lost_inc);

  // Lowest place pending first
  assign first = pending_q & ~(pending_q - 1'b1);
  assign take = (events.valid && events.ready) ? first : '0;
  assign drop = raise & pending_q & ~take;

  always_comb begin
    events.evt = '0;
    for (int p = Places - 1; p >= 0; p--) begin
      if (first[p]) begin
        events.evt.code = place_code[p];
        events.evt.arg  = arg_q[p];
      end
    end
  end

  assign events.valid = |pending_q;
  assign events.lost  = EventLostW'($countones(drop));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
      arg_q <= '0;
      state_q <= BinDown;
    end else begin
      state_q <= state;
      for (int p = 0; p < Places; p++) begin
        if (raise[p] && !drop[p]) begin
          pending_q[p] <= 1'b1;
          arg_q[p] <= raise_arg[p];
        end else if (take[p]) begin
          pending_q[p] <= 1'b0;
        end
      end
    end
  end

endmodule
