// Link supervisor
//
// We decode back frames and keep the link state: lost after a silence of bt_timeout
// slots, relocking once the implant acknowledges our last RELOCK, and locked after
// four more valid frames. While lost we send RELOCK in idle slots, every 36 slots until
// one is answered. Host commands wait in a four-entry queue and the head is sent only
// while locked and never at the tick that ends the lock, numbered from the shared 4-bit
// counter and retried from its own transmission slot until it is acknowledged or runs
// out of retries. For the host we also count valid back frames in a row, which a bad
// frame or a missing one clears.

module blw_link_super
  import blw_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                blk_rst_ni,
          blw_tick_if.dst      tick,
          blw_map_if.unit      map,
    input logic                bt_rx_i,
          blw_cmd_if.tx        cmd,
          blw_link_ctrl_if.sup link_ctrl,
          blw_event_if.src     events
);

  localparam int unsigned SlotCountW = 8;
  localparam int unsigned RelockTimerW = 6;
  localparam int unsigned SeqW = 4;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueLevelW = $clog2(QueueDepth + 1);
  localparam int unsigned GoodW = 3;
  localparam int unsigned FramesW = 8;

  localparam logic [SlotCountW-1:0] LinkTimeoutMax = SlotCountW'(36);
  localparam logic [SlotCountW-1:0] CmdTimeoutNoMap = SlotCountW'(36);
  localparam logic [RelockTimerW-1:0] RelockRepeatSlots = RelockTimerW'(36);
  // After any reset the first RELOCK waits until replies queued before the reset have
  // drained. Otherwise an old relock ack with number 0 could lock the link.
  localparam logic [RelockTimerW-1:0] ResetQuietSlots = RelockTimerW'(36);
  localparam logic [GoodW-1:0] FramesToLock = GoodW'(4);
  // Back frames come every 6 slots. We call one missing after 8 slot ticks without a
  // valid frame, which leaves room for the implant's clock and our chip tracking.
  localparam logic [SlotCountW-1:0] MissingSlots = SlotCountW'(8);
  // After 15 failures in a row the implant may remember the number of our next command,
  // so we re-lock to clear it.
  localparam logic [SeqW-1:0] FailLimit = SeqW'(15);

  typedef enum logic [1:0] {
    LinkLost      = 2'd0,
    LinkRelocking = 2'd1,
    LinkLocked    = 2'd2
  } link_state_e;

  typedef struct packed {
    cmd_opcode_e opcode;
    logic [23:0] arg;
  } queue_entry_t;

  // Receiver
  logic                            rx_valid;
  logic                            rx_error;
  logic                            implant_unlocked;
  bt_head_t                        rx_head;

  // Limits from the map
  logic         [  SlotCountW-1:0] link_limit;
  logic         [  SlotCountW-1:0] cmd_limit;
  logic         [        SeqW-1:0] retry_limit;

  // Link state
  link_state_e                     state_q;
  link_state_e                     state_d;
  logic         [  SlotCountW-1:0] silence_q;
  logic                            silence_expired;
  logic         [       GoodW-1:0] good_q;
  logic         [RelockTimerW-1:0] relock_timer_q;
  logic                            relock_out_q;
  logic         [        SeqW-1:0] relock_seq_q;
  logic         [        SeqW-1:0] seq_q;
  logic                            relock_ack;
  logic                            enter_lost;
  logic         [     FramesW-1:0] valid_frames_q;
  logic                            frame_missing;

  // Command queue and the head in flight
  logic                            queue_push;
  logic                            queue_pop;
  logic                            queue_full;
  logic                            queue_empty;
  logic         [ QueueLevelW-1:0] queue_level;
  queue_entry_t                    queue_in;
  queue_entry_t                    head;
  logic                            sent_q;
  logic                            resend_q;
  logic         [        SeqW-1:0] cmd_seq_q;
  logic         [        SeqW-1:0] tries_q;
  logic         [  SlotCountW-1:0] cmd_timer_q;
  logic                            cmd_expired;
  logic                            ack_match;
  logic                            cmd_done;
  logic                            cmd_failed;
  logic                            fail_limit_hit;
  logic         [        SeqW-1:0] fails_q;
  logic                            waiting_q;

  // Command frame request
  logic                            relock_req;
  logic                            host_req;
  logic                            relock_sent;
  logic                            host_sent;
  logic                            lock_ending;

  // Status towards control
  logic                            last_done_q;
  logic                            last_failed_q;
  logic                            cmd_end_q;
  logic         [        SeqW-1:0] last_seq_q;
  logic                            report_valid_q;
  logic         [       ElecW-1:0] report_electrode_q;
  logic         [             9:0] report_impedance_q;
  logic                            report_compliance_q;

  // Events
  logic                            lost_pending;
  logic                            locked_pending;
  logic                            failed_pending;
  logic                            done_pending;
  logic                            crc_pending;
  logic         [             7:0] failed_arg;
  logic         [             7:0] done_arg;
  event_t                          event_out;
  logic                            event_take;

  blw_bt_rx u_bt_rx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sample_en_i  (tick.bt_sample_en),
      .rx_i         (bt_rx_i),
      .frame_valid_o(rx_valid),
      .frame_error_o(rx_error),
      .head_o       (rx_head)
  );

  // A link timeout of 0 or above 1.5 ms, or no map at all, falls back to 36 slots
  always_comb begin
    link_limit  = LinkTimeoutMax;
    cmd_limit   = CmdTimeoutNoMap;
    retry_limit = '0;
    if (map.valid) begin
      if ((map.fields.bt_timeout != '0) && (map.fields.bt_timeout <= LinkTimeoutMax)) begin
        link_limit = map.fields.bt_timeout;
      end
      cmd_limit   = (map.fields.cmd_timeout == '0) ? SlotCountW'(1) : map.fields.cmd_timeout;
      retry_limit = map.fields.cmd_retries;
    end
  end

  // Silence since the last valid back frame, in slot ticks
  assign silence_expired = tick.slot_tick && !rx_valid &&
      ((silence_q + 1'b1) >= link_limit) && (silence_q != '1);

  assign frame_missing = tick.slot_tick && !rx_valid && ((silence_q + 1'b1) == MissingSlots);

  // A status frame whose locked bit is clear says the implant has missed our
  // frames, so the link counts as lost at once.
  assign implant_unlocked = rx_valid && (rx_head.kind == BtStatus) && !rx_head.payload[0];

  // A frame handed over at the tick that loses the lock would carry sent_q into the lost
  // state and escape the failure at the loss, so we hold the head back in that cycle. The
  // failure limit needs no term here, because it only ends a head that waits for its ack.
  assign lock_ending = silence_expired || implant_unlocked;

  // Command frame requests
  assign relock_req = (state_q == LinkLost) && (relock_timer_q == '0);
  assign host_req = (state_q == LinkLocked) && !lock_ending && !queue_empty &&
      (!sent_q || resend_q);
  assign relock_sent = relock_req && cmd.ready;
  assign host_sent = host_req && cmd.ready;

  always_comb begin
    cmd.valid = relock_req || host_req;
    cmd.cmd   = '0;
    if (relock_req) begin
      cmd.cmd.seq = seq_q;
      cmd.cmd.opcode = CmdRelock;
    end else begin
      cmd.cmd.seq = sent_q ? cmd_seq_q : seq_q;
      cmd.cmd.opcode = head.opcode;
      cmd.cmd.arg = head.arg;
    end
  end

  // Acks and the command timer
  assign relock_ack = rx_valid && (rx_head.kind == BtRelockAck) && (state_q == LinkLost) &&
      relock_out_q && (rx_head.seq == relock_seq_q);
  assign ack_match = rx_valid && (rx_head.kind == BtAck) && (state_q == LinkLocked) && sent_q &&
      (rx_head.seq == cmd_seq_q) && (rx_head.payload[3:0] == head.opcode);
  assign cmd_expired = tick.slot_tick && sent_q && !resend_q && !host_sent &&
      ((cmd_timer_q + 1'b1) >= cmd_limit);
  assign cmd_done = ack_match;
  assign cmd_failed = !ack_match && sent_q &&
      ((cmd_expired && (tries_q >= retry_limit)) || (state_q == LinkLocked && enter_lost));
  assign fail_limit_hit = !ack_match && sent_q && cmd_expired && (tries_q >= retry_limit) &&
      (fails_q == FailLimit - 1'b1);


  // Link state
  always_comb begin
    state_d = state_q;
    enter_lost = 1'b0;
    unique case (state_q)
      LinkLost: begin
        if (relock_ack) begin
          state_d = LinkRelocking;
        end
      end
      LinkRelocking: begin
        if (rx_error || silence_expired || implant_unlocked) begin
          state_d = LinkLost;
          enter_lost = 1'b1;
        end else if (rx_valid && (good_q == FramesToLock - 1'b1)) begin
          state_d = LinkLocked;
        end
      end
      LinkLocked: begin
        if (silence_expired || fail_limit_hit || implant_unlocked) begin
          state_d = LinkLost;
          enter_lost = 1'b1;
        end
      end
      default: begin
        state_d = LinkLost;
        enter_lost = 1'b1;
      end
    endcase
  end

  // Queue
  assign link_ctrl.cmd_ready = rst_ni && !queue_full;
  assign queue_push = link_ctrl.cmd_valid && link_ctrl.cmd_ready;
  assign queue_pop = cmd_done || cmd_failed;
  assign queue_in.opcode = link_ctrl.cmd_opcode;
  assign queue_in.arg = link_ctrl.cmd_arg;

  blw_fifo #(
      .Width($bits(queue_entry_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .wdata_i(queue_in),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .rdata_o(head),
      .empty_o(queue_empty),
      .level_o(queue_level)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= LinkLost;
      silence_q <= '0;
      good_q <= '0;
      valid_frames_q <= '0;
      relock_timer_q <= ResetQuietSlots;
      relock_out_q <= 1'b0;
      relock_seq_q <= '0;
      seq_q <= '0;
      sent_q <= 1'b0;
      resend_q <= 1'b0;
      cmd_seq_q <= '0;
      tries_q <= '0;
      cmd_timer_q <= '0;
      fails_q <= '0;
      waiting_q <= 1'b0;
      last_done_q <= 1'b0;
      last_failed_q <= 1'b0;
      cmd_end_q <= 1'b0;
      last_seq_q <= '0;
      report_valid_q <= 1'b0;
      report_electrode_q <= '0;
      report_impedance_q <= '0;
      report_compliance_q <= 1'b0;
    end else begin
      state_q <= state_d;

      // Silence counter
      if (rx_valid) begin
        silence_q <= '0;
      end else if (tick.slot_tick && (silence_q != '1)) begin
        silence_q <= silence_q + 1'b1;
      end

      // Valid frames in a row, for the host
      if (rx_error || frame_missing) begin
        valid_frames_q <= '0;
      end else if (rx_valid && (valid_frames_q != '1)) begin
        valid_frames_q <= valid_frames_q + 1'b1;
      end

      // Valid frames after the relock ack
      if (state_d != LinkRelocking) begin
        good_q <= '0;
      end else if (rx_valid && (state_q == LinkRelocking)) begin
        good_q <= good_q + 1'b1;
      end

      // RELOCK pacing
      if (enter_lost) begin
        relock_timer_q <= '0;
        relock_out_q   <= 1'b0;
      end else if (relock_sent) begin
        // The slot tick that sends it is the first of the 36, so the timer runs out
        // at the 35th tick after it and the next RELOCK takes the 36th
        relock_timer_q <= RelockRepeatSlots - 1'b1;
        relock_out_q   <= 1'b1;
        relock_seq_q   <= seq_q;
      end else if (tick.slot_tick && (relock_timer_q != '0)) begin
        relock_timer_q <= relock_timer_q - 1'b1;
      end
      if (relock_ack) begin
        relock_out_q <= 1'b0;
      end

      // Sequence numbers, one per new frame
      if (relock_sent || (host_sent && !sent_q)) begin
        seq_q <= seq_q + 1'b1;
      end

      // Head command
      if (cmd_done || cmd_failed) begin
        sent_q <= 1'b0;
        resend_q <= 1'b0;
        tries_q <= '0;
        cmd_timer_q <= '0;
      end else if (host_sent) begin
        sent_q <= 1'b1;
        resend_q <= 1'b0;
        cmd_timer_q <= '0;
        if (!sent_q) begin
          cmd_seq_q <= seq_q;
          tries_q   <= '0;
        end else begin
          tries_q <= tries_q + 1'b1;
        end
      end else if (cmd_expired) begin
        resend_q <= 1'b1;
      end else if (tick.slot_tick && sent_q && !resend_q) begin
        cmd_timer_q <= cmd_timer_q + 1'b1;
      end

      // A re-lock clears the implant's number and our failure count
      if (cmd_done || enter_lost) begin
        fails_q <= '0;
      end else if (cmd_failed) begin
        fails_q <= fails_q + 1'b1;
      end

      if (host_sent || !host_req) begin
        waiting_q <= 1'b0;
      end else if (tick.slot_tick) begin
        waiting_q <= 1'b1;
      end

      if (cmd_done || cmd_failed) begin
        last_done_q <= cmd_done;
        last_failed_q <= cmd_failed;
        last_seq_q <= cmd_seq_q;
      end
      cmd_end_q <= cmd_done || cmd_failed;

      // Impedance and compliance reports
      report_valid_q <= rx_valid && (rx_head.kind == BtImpedance);
      if (rx_valid && (rx_head.kind == BtImpedance)) begin
        report_electrode_q  <= rx_head.payload[15:11];
        report_compliance_q <= rx_head.payload[10];
        report_impedance_q  <= rx_head.payload[9:0];
      end
    end
  end

  // Events, one held at a time, link changes first
  always_comb begin
    event_out = '0;
    if (lost_pending) begin
      event_out.code = EvLinkLost;
    end else if (locked_pending) begin
      event_out.code = EvLinkLocked;
    end else if (failed_pending) begin
      event_out.code = EvCmdFailed;
      event_out.arg  = EventArgW'(failed_arg);
    end else if (done_pending) begin
      event_out.code = EvCmdDone;
      event_out.arg  = EventArgW'(done_arg);
    end else begin
      event_out.code = EvBtCrcError;
    end
  end

  assign event_take = events.valid && events.ready;

  // One place per kind, each taken when its code is on the port
  // A CRC error is registered by the receiver after the frame, so one that shows in
  // the first reset cycle was found before the reset and is still raised. The other
  // raises are decoded from our state in their cycle and wait for the reset to end.
  logic lost_raise;
  logic locked_raise;
  logic failed_raise;
  logic done_raise;
  logic crc_raise;
  logic lost_drop;
  logic locked_drop;
  logic failed_drop;
  logic done_drop;
  logic crc_drop;
  logic lost_arg;
  logic locked_arg;
  logic crc_arg;
  logic unused_args;

  assign lost_raise   = rst_ni && (state_q == LinkLocked) && (state_d == LinkLost);
  assign locked_raise = rst_ni && (state_q != LinkLocked) && (state_d == LinkLocked);
  assign failed_raise = rst_ni && cmd_failed;
  assign done_raise   = rst_ni && cmd_done;
  assign crc_raise    = rx_error;

  blw_event_hold #(
      .ArgW  (1),
      .CountW(1)
  ) u_lost_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(lost_raise),
      .arg_i        (1'b0),
      .take_i       (event_take && (event_out.code == EvLinkLost)),
      .held_o       (lost_pending),
      .arg_o        (lost_arg),
      .lost_o       (lost_drop)
  );

  blw_event_hold #(
      .ArgW  (1),
      .CountW(1)
  ) u_locked_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(locked_raise),
      .arg_i        (1'b0),
      .take_i       (event_take && (event_out.code == EvLinkLocked)),
      .held_o       (locked_pending),
      .arg_o        (locked_arg),
      .lost_o       (locked_drop)
  );

  blw_event_hold #(
      .ArgW  (8),
      .CountW(1)
  ) u_failed_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(failed_raise),
      .arg_i        ({cmd_seq_q, head.opcode}),
      .take_i       (event_take && (event_out.code == EvCmdFailed)),
      .held_o       (failed_pending),
      .arg_o        (failed_arg),
      .lost_o       (failed_drop)
  );

  blw_event_hold #(
      .ArgW  (8),
      .CountW(1)
  ) u_done_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(done_raise),
      .arg_i        ({cmd_seq_q, head.opcode}),
      .take_i       (event_take && (event_out.code == EvCmdDone)),
      .held_o       (done_pending),
      .arg_o        (done_arg),
      .lost_o       (done_drop)
  );

  blw_event_hold #(
      .ArgW  (1),
      .CountW(1)
  ) u_crc_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(crc_raise),
      .arg_i        (1'b0),
      .take_i       (event_take && (event_out.code == EvBtCrcError)),
      .held_o       (crc_pending),
      .arg_o        (crc_arg),
      .lost_o       (crc_drop)
  );

  assign unused_args = lost_arg ^ locked_arg ^ crc_arg;

  assign events.lost = EventLostW'(lost_drop) + EventLostW'(locked_drop) + EventLostW'(failed_drop) +
      EventLostW'(done_drop) + EventLostW'(crc_drop);

  assign events.valid = lost_pending || locked_pending || failed_pending || done_pending ||
      crc_pending;
  assign events.evt = event_out;

  // Status
  assign link_ctrl.locked = (state_q == LinkLocked);
  assign link_ctrl.state = state_q;
  assign link_ctrl.queue_level = 4'(queue_level);
  assign link_ctrl.cmd_waiting = waiting_q;
  assign link_ctrl.cmd_done = last_done_q;
  assign link_ctrl.cmd_failed = last_failed_q;
  assign link_ctrl.cmd_end = cmd_end_q;
  assign link_ctrl.cmd_seq = last_seq_q;
  assign link_ctrl.valid_frames = valid_frames_q;
  assign link_ctrl.report_valid = report_valid_q;
  assign link_ctrl.report_electrode = report_electrode_q;
  assign link_ctrl.report_impedance = report_impedance_q;
  assign link_ctrl.report_compliance = report_compliance_q;

endmodule
