// Bound checker of the link supervisor

module blw_link_super_chk
  import blw_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            slot_tick_i,
    input logic      [1:0] state_i,
    input logic      [1:0] state_next_i,
    input logic            locked_i,
    input logic      [2:0] good_i,
    input logic            cmd_valid_i,
    input logic            cmd_ready_i,
    input cmd_body_t       cmd_i,
    input logic            relock_out_i,
    input logic      [3:0] relock_seq_i,
    input logic            sent_i,
    input logic      [3:0] cmd_seq_i,
    input logic      [3:0] tries_i,
    input logic      [3:0] retry_limit_i,
    input logic            queue_push_i,
    input logic            queue_full_i,
    input logic            queue_pop_i,
    input logic            queue_empty_i,
    input logic      [2:0] queue_level_i,
    input logic            cmd_done_i,
    input logic            cmd_failed_i,
    input logic            rx_valid_i,
    input logic            rx_error_i,
    input logic            frame_missing_i,
    input logic      [7:0] valid_frames_i,
    input logic            event_valid_i,
    input logic            event_ready_i,
    input event_t          event_i
);

  localparam logic [1:0] Lost = 2'd0;
  localparam logic [1:0] Relocking = 2'd1;
  localparam logic [1:0] Locked = 2'd2;

  logic cmd_sent;
  logic relock_sent;
  logic host_sent;
  logic lock_ending;

  assign cmd_sent = cmd_valid_i && cmd_ready_i;
  assign relock_sent = cmd_sent && (cmd_i.opcode == CmdRelock);
  assign host_sent = cmd_sent && (cmd_i.opcode != CmdRelock);
  assign lock_ending = (state_i == Locked) && (state_next_i != Locked);

  // Link state
  state_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_i != 2'd3);
  locked_matches_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) locked_i == (state_i == Locked));
  no_lock_without_relock_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_i == Lost |=> state_i != Locked);
  good_count_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) good_i < 3'd4);
  lock_after_four_frames_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_i == Relocking ##1 state_i == Locked |-> $past(
      good_i
  ) == 3'd3 && $past(
      rx_valid_i
  ));
  relock_waits_one_ack_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) relock_out_i |-> state_i == Lost);

  // Command frames
  // A command that ends while its retry waits is replaced by the next head, which has
  // not been sent yet
  cmd_held_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_i |=> !cmd_valid_i || $stable(
      cmd_i
  ) || ($past(
      cmd_done_i || cmd_failed_i
  ) && !sent_i));
  cmd_withdrawn_on_state_change_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_i |=> cmd_valid_i || state_i != $past(
      state_i
  ) || $past(
      cmd_done_i || cmd_failed_i
  ) || lock_ending);
  host_not_at_lock_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_sent |-> !lock_ending);
  relock_only_when_lost_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) relock_sent |-> state_i == Lost);
  relock_new_number_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      relock_sent |=> relock_out_i && relock_seq_i == $past(
      cmd_i.seq
  ));
  host_only_when_locked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_sent |-> state_i == Locked);
  host_cmd_not_nop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_sent |-> cmd_i.opcode != CmdNop);
  cmd_reserved_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i |-> cmd_i.reserved == '0);
  retries_within_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_sent && sent_i |-> tries_i < retry_limit_i);
  retry_keeps_number_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_sent && sent_i |-> cmd_i.seq == cmd_seq_i);
  done_and_failed_exclusive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmd_done_i && cmd_failed_i));
  end_only_when_sent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_done_i || cmd_failed_i |-> sent_i);

  // Queue
  no_push_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push_i |-> !queue_full_i);
  no_pop_when_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_pop_i |-> !queue_empty_i);
  queue_level_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_level_i <= 3'd4);
  sent_only_with_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_i |-> !queue_empty_i);

  // Receiver strobes
  rx_strobes_exclusive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rx_valid_i && rx_error_i));

  // Valid frames in a row
  valid_frames_cleared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_error_i || frame_missing_i |=> valid_frames_i == '0);
  valid_frames_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_valid_i |=> valid_frames_i == (($past(
      valid_frames_i
  ) == 8'hFF) ? 8'hFF : $past(
      valid_frames_i
  ) + 8'd1));
  valid_frames_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rx_valid_i && !rx_error_i && !frame_missing_i |=> $stable(
      valid_frames_i
  ));

  // Event handshake
  event_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i && !event_ready_i |=> event_valid_i);
  event_code_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i |-> event_i.code inside {EvLinkLost, EvLinkLocked, EvCmdDone, EvCmdFailed,
      EvBtCrcError});

  // Covers
  relock_cycle_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_i == Relocking ##1 state_i == Locked);
  retry_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) host_sent && sent_i);
  valid_frames_saturated_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid_frames_i == 8'hFF && rx_valid_i);
  slot_with_pulse_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_tick_i && cmd_valid_i && !cmd_ready_i);

endmodule

bind blw_link_super blw_link_super_chk u_link_super_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .slot_tick_i    (tick.slot_tick),
    .state_i        (state_q),
    .state_next_i   (state_d),
    .locked_i       (link_ctrl.locked),
    .good_i         (good_q),
    .cmd_valid_i    (cmd.valid),
    .cmd_ready_i    (cmd.ready),
    .cmd_i          (cmd.cmd),
    .relock_out_i   (relock_out_q),
    .relock_seq_i   (relock_seq_q),
    .sent_i         (sent_q),
    .cmd_seq_i      (cmd_seq_q),
    .tries_i        (tries_q),
    .retry_limit_i  (retry_limit),
    .queue_push_i   (queue_push),
    .queue_full_i   (queue_full),
    .queue_pop_i    (queue_pop),
    .queue_empty_i  (queue_empty),
    .queue_level_i  (queue_level),
    .cmd_done_i     (cmd_done),
    .cmd_failed_i   (cmd_failed),
    .rx_valid_i     (rx_valid),
    .rx_error_i     (rx_error),
    .frame_missing_i(frame_missing),
    .valid_frames_i (link_ctrl.valid_frames),
    .event_valid_i  (events.valid),
    .event_ready_i  (events.ready),
    .event_i        (events.evt)
);

bind blw_link_super blw_event_reset_chk #(
    .Raises          (5),
    .StablePort      (1'b0),
    .FirstCycleRaises(5'b00001)
) u_blw_event_reset_chk (
    .clk_i(clk_i),
    .blk_rst_ni(blk_rst_ni),
    .rst_ni(rst_ni),
    .raise_i({lost_raise, locked_raise, failed_raise, done_raise, crc_raise}),
    .lost_i(events.lost),
    .valid_i(events.valid),
    .ready_i(events.ready),
    .evt_i(events.evt)
);
