// Cover points of the binaural link's test plan

module blw_cover_bin
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        enable_i,
    input bin_role_e                   role_i,
    input bin_state_e                  state_i,
    input logic                        mismatch_rise_i,
    input logic                        slot_tick_i,
    input logic       [SlotPhaseW-1:0] slot_phase_i,
    input logic                        stimulating_i,
    input logic                        rx_good_i,
    input logic                        rx_bad_i,
    input logic                        count_valid_i,
    input logic                        count_jump_i,
    input logic                        link_active_i,
    input logic                        mail_tx_done_i,
    input logic                        mail_rx_new_i,
    input logic                        mail_lost_i
);

  // Link state
  cov_bin_up :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (state_i == BinDown) ##1 (state_i == BinUp));

  cov_bin_locked :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (state_i == BinUp) ##1 (state_i == BinLocked));

  // A fall while enabled, so the host clearing ENABLE does not count
  cov_bin_lock_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (enable_i && (state_i == BinLocked)) ##1 (enable_i && (state_i != BinLocked)));

  cov_bin_role_mismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mismatch_rise_i);

  // Follower grid moves, seen on the timebase's phase. Only a step holds the last
  // phase, and only pull-in holds phase 140, because tracking adds one cycle at 100.
  cov_bin_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (!stimulating_i && (slot_phase_i == BinStepPhase)) ##1 (slot_phase_i == BinStepPhase));

  cov_bin_pull_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (stimulating_i && (slot_phase_i == BinExtendPhase1)) ##1 (slot_phase_i == BinExtendPhase1));

  cov_bin_track_skip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (slot_phase_i == BinShortenPhase - 1'b1) ##1 (slot_phase_i == BinShortenPhase + 1'b1));

  cov_bin_strobe_on_tick :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_tick_i && (rx_good_i || rx_bad_i));

  // Shared count
  cov_bin_count_learned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ((role_i == BinFollower) && !count_valid_i) ##1 count_valid_i);

  cov_bin_count_jump :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_jump_i);

  // Linked AGC
  cov_bin_agc_paired :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_tick_i ##1 link_active_i);

  // Mailbox
  cov_bin_mail_sent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mail_tx_done_i);

  cov_bin_mail_delivered :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mail_rx_new_i);

  cov_bin_mail_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mail_lost_i);

endmodule

bind blw_bin_link blw_cover_bin u_cover_bin (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .enable_i       (bin.enable),
    .role_i         (bin.role),
    .state_i        (bin.state),
    .mismatch_rise_i(u_lock.mismatch_rise_o),
    .slot_tick_i    (bin.slot_tick),
    .slot_phase_i   (bin.slot_phase),
    .stimulating_i  (bin.stimulating),
    .rx_good_i      (u_rx.frame_valid_o),
    .rx_bad_i       (u_rx.frame_error_o),
    .count_valid_i  (bin.count_valid),
    .count_jump_i   (bin.count_jump),
    .link_active_i  (bin.link_active),
    .mail_tx_done_i (bin.mail_tx_done),
    .mail_rx_new_i  (bin.mail_rx_new),
    .mail_lost_i    (u_mailbox.lost_event_o)
);
