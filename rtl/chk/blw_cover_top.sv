// Cover points of the top-level test plan

module blw_cover_top
  import blw_pkg::*;
(
    input logic                          clk_i,
    input logic                          block_rst_ni,
    input logic                          dp_rst_ni,
    input logic                          soft_rst_ni,
    input logic                          psel_i,
    input logic                          penable_i,
    input logic                          pwrite_i,
    input logic      [             11:0] paddr_i,
    input logic                          init_busy_i,
    input logic                          coef_req_i,
    input strategy_e                     strategy_i,
    input logic      [        ChanW-1:0] n_select_i,
    input logic      [          ChanW:0] chan_count_i,
    input map_chan_t [  NumChannels-1:0] chan_i,
    input logic      [  NumChannels-1:0] candidate_i,
    input logic      [         LogW-1:0] env_i             [NumChannels],
    input logic                          list_fire_i,
    input logic                          list_done_i,
    input logic      [  FrameSlotsW-1:0] list_count_i,
    input logic      [        ChanW-1:0] list_chan_i,
    input logic                          slot_valid_i,
    input logic                          slot_stim_i,
    input logic                          slot_first_i,
    input logic      [  FrameSlotsW-1:0] frame_slots_i,
    input logic      [  FrameSlotsW-1:0] pulses_per_frame_i,
    input logic                          running_i,
    input logic                          playout_tick_i,
    input logic                          playout_switch_i,
    input logic                          playout_valid_i,
    input logic      [NumElectrodes-1:0] elec_disable_i,
    input logic                          staging_access_i,
    input logic                          map_busy_i,
    input logic                          commit_refused_i,
    input logic                          mute_i,
    input logic                          fault_sticky_i,
    input logic                          fault_clear_i,
    input logic                          link_locked_i,
    input logic                          silence_expired_i,
    input logic                          pulses_queued_i,
    input logic                          cmd_waiting_i,
    input logic                          cmd_sent_i,
    input logic                          cmd_outstanding_i,
    input logic                          cmd_acked_i,
    input logic                          cmd_retried_i,
    input logic                          cmd_failed_i,
    input logic                          bt_error_i,
    input logic                          coef_single_i,
    input logic                          coef_double_i,
    input logic                          hist_single_i,
    input logic                          hist_double_i,
    input logic                          slot_tick_i,
    input logic                          link_mute_i,
    input logic                          rcv_en_i,
    input logic                          pull_in_i
);

  // Derived conditions
  logic tie;
  logic list_div_phase;
  logic [1:0] list_div_code;
  logic full_frame;

  always_comb begin
    tie = 1'b0;
    for (int a = 0; a < NumChannels; a++) begin
      for (int b = a + 1; b < NumChannels; b++) begin
        if (candidate_i[a] && candidate_i[b] && (env_i[a] == env_i[b])) begin
          tie = 1'b1;
        end
      end
    end
  end

  assign list_div_code = (list_chan_i < ChanW'(NumChannels)) ? chan_i[list_chan_i].div_code : '0;
  assign list_div_phase = (list_chan_i < ChanW'(NumChannels)) &&
      (chan_i[list_chan_i].div_phase != '0);
  assign full_frame = slot_valid_i && slot_first_i && (pulses_per_frame_i == frame_slots_i);

  // Sticky history
  logic disable_changed_q;
  logic cleared_in_mute_q;
  logic locked_q;
  logic had_lock_q;
  logic relocked_q;
  logic [NumElectrodes-1:0] elec_disable_q;

  always_ff @(posedge clk_i) begin
    if (!block_rst_ni) begin
      disable_changed_q <= 1'b0;
      cleared_in_mute_q <= 1'b0;
      elec_disable_q <= '0;
    end else begin
      elec_disable_q <= elec_disable_i;
      if (elec_disable_i != elec_disable_q) begin
        disable_changed_q <= 1'b1;
      end else if (playout_tick_i) begin
        disable_changed_q <= 1'b0;
      end
      if (!mute_i) begin
        cleared_in_mute_q <= 1'b0;
      end else if (fault_clear_i && fault_sticky_i) begin
        cleared_in_mute_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      locked_q   <= 1'b0;
      had_lock_q <= 1'b0;
      relocked_q <= 1'b0;
    end else begin
      locked_q <= link_locked_i;
      if (link_locked_i) begin
        had_lock_q <= 1'b1;
      end
      if (link_locked_i && !locked_q && had_lock_q) begin
        relocked_q <= 1'b1;
      end else if (!link_locked_i) begin
        relocked_q <= 1'b0;
      end
    end
  end

  // First cycles of the ports behind the soft reset. CMD_PUSH is served again once the
  // soft reset ends, COEF_DATA once the history clearing after it ends.
  logic soft_rst_q;
  logic init_busy_q;
  logic clear_after_soft_q;
  logic cmd_port_open;
  logic coef_port_open;

  always_ff @(posedge clk_i) begin
    if (!block_rst_ni) begin
      soft_rst_q <= 1'b1;
      init_busy_q <= 1'b0;
      clear_after_soft_q <= 1'b0;
    end else begin
      soft_rst_q  <= soft_rst_ni;
      init_busy_q <= init_busy_i;
      if (!soft_rst_ni) begin
        clear_after_soft_q <= 1'b1;
      end else if (init_busy_q && !init_busy_i) begin
        clear_after_soft_q <= 1'b0;
      end
    end
  end

  assign cmd_port_open  = soft_rst_ni && !soft_rst_q;
  assign coef_port_open = clear_after_soft_q && init_busy_q && !init_busy_i;

  // Host port and resets
  cov_apb_after_block_reset :
  cover property (@(posedge clk_i) !block_rst_ni ##1 (block_rst_ni && psel_i));

  // The access phase of a transfer to a port behind the soft reset falls in that port's
  // first cycle after it
  cov_apb_after_soft_reset :
  cover property (@(posedge clk_i) disable iff (!block_rst_ni)
      psel_i && penable_i && ((cmd_port_open && pwrite_i && (paddr_i == RegCmdPush)) ||
      (coef_port_open && (paddr_i == RegCoefData))));

  cov_coef_after_init :
  cover property (@(posedge clk_i) disable iff (!block_rst_ni)
      init_busy_i ##1 !init_busy_i ##[0:8] coef_req_i);

  // Strategies
  cov_cis_list :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni)
      list_done_i && (strategy_i == StratCis) && (list_count_i != '0));

  cov_nofm_equal_tied :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni)
      list_done_i && (strategy_i == StratNofM) && ({1'b0, n_select_i} == chan_count_i) && tie);

  cov_nofm_below :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni)
      list_done_i && (strategy_i == StratNofM) && ({1'b0, n_select_i} < chan_count_i) &&
      (list_count_i != '0));

  // Frame lengths
  cov_frame_6_full :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni) full_frame && (frame_slots_i == 6));

  cov_frame_24_full :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni) full_frame && (frame_slots_i == 24));

  cov_frame_above_24 :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni)
      slot_valid_i && slot_first_i && (frame_slots_i > 24));

  // Dividers
  cov_divider_2 :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni)
      list_fire_i && (list_div_code == 2'd1) && list_div_phase);

  cov_divider_4 :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni)
      list_fire_i && (list_div_code == 2'd2) && list_div_phase);

  cov_divider_8 :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni)
      list_fire_i && (list_div_code == 2'd3) && list_div_phase);

  // Map swaps
  cov_swap_playing :
  cover property (@(posedge clk_i) disable iff (!block_rst_ni)
      playout_switch_i && playout_valid_i && running_i);

  cov_swap_with_disable :
  cover property (@(posedge clk_i) disable iff (!block_rst_ni)
      playout_switch_i && playout_valid_i && disable_changed_q);

  cov_staging_refused :
  cover property (@(posedge clk_i) disable iff (!block_rst_ni)
      staging_access_i && pwrite_i && map_busy_i);

  cov_commit_refused :
  cover property (@(posedge clk_i) disable iff (!block_rst_ni) commit_refused_i);

  // Faults and mute
  cov_fault_mute :
  cover property (@(posedge clk_i) disable iff (!block_rst_ni) !mute_i ##1 (mute_i && fault_sticky_i));

  cov_fault_early_clear_release :
  cover property (@(posedge clk_i) disable iff (!block_rst_ni) cleared_in_mute_q ##1 !mute_i);

  // Link
  cov_coil_off_queued :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni)
      link_locked_i && silence_expired_i && pulses_queued_i);

  cov_relock_resume :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni) relocked_q && slot_valid_i && slot_stim_i);

  cov_cmd_waiting_full :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni)
      cmd_waiting_i && (pulses_per_frame_i == frame_slots_i));

  cov_cmd_retry :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni) cmd_sent_i && cmd_outstanding_i);

  cov_cmd_duplicate_ack :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni) cmd_acked_i && cmd_retried_i);

  cov_cmd_failed :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni) cmd_failed_i);

  cov_bt_crc_error :
  cover property (@(posedge clk_i) disable iff (!dp_rst_ni) bt_error_i);

  // RAM errors
  cov_coef_single :
  cover property (@(posedge clk_i) disable iff (!block_rst_ni) coef_single_i);

  cov_hist_single :
  cover property (@(posedge clk_i) disable iff (!block_rst_ni) hist_single_i);

  cov_ram_double :
  cover property (@(posedge clk_i) disable iff (!block_rst_ni) coef_double_i || hist_double_i);

  // A follower that only plays its receiver pulls in instead of stepping
  cov_ctrl_receiver_pull_in :
  cover property (@(posedge clk_i) disable iff (!block_rst_ni)
      slot_tick_i && pull_in_i && link_mute_i && rcv_en_i);

endmodule

bind blw_top blw_cover_top u_cover_top (
    .clk_i(clk_i),
    .block_rst_ni(blk_rst_n),
    .dp_rst_ni(dp_rst_n),
    .soft_rst_ni(soft_rst_n),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .pwrite_i(pwrite_i),
    .paddr_i(paddr_i),
    .init_busy_i(fb_init_busy),
    .coef_req_i(host_mem.req),
    .strategy_i(compute_map.fields.strategy),
    .n_select_i(compute_map.fields.n_select),
    .chan_count_i(compute_map.derived.chan_count),
    .chan_i(compute_map.fields.chan),
    .candidate_i(u_chan_select.candidate_q),
    .env_i(u_chan_select.env_q),
    .list_fire_i(pulse_list.valid && pulse_list.ready),
    .list_done_i(pulse_list.done && pulse_list.ready),
    .list_count_i(pulse_list.count),
    .list_chan_i(pulse_list.pulse.chan),
    .slot_valid_i(slot.valid),
    .slot_stim_i(slot.stim),
    .slot_first_i(slot.first_slot),
    .frame_slots_i(playout_map.fields.frame_slots),
    .pulses_per_frame_i(playout_map.derived.pulses_per_frame),
    .running_i(running),
    .playout_tick_i(tick.playout_tick),
    .playout_switch_i(u_control.playout_switch),
    .playout_valid_i(u_control.playout_valid),
    .elec_disable_i(u_control.elec_disable),
    .staging_access_i(u_control.u_regs.write_done && u_control.u_regs.hit_staging),
    .map_busy_i(u_control.check_busy || u_control.swap_pending),
    .commit_refused_i(u_control.busy_reject),
    .mute_i(u_control.u_faults.mute_q),
    .fault_sticky_i(|u_control.u_faults.sticky_q),
    .fault_clear_i(|u_control.u_faults.clear_i),
    .link_locked_i(link_ctrl.locked),
    .silence_expired_i(u_link_super.silence_expired),
    .pulses_queued_i(|u_scheduler.entry_valid_q),
    .cmd_waiting_i(link_ctrl.cmd_waiting),
    .cmd_sent_i(u_link_super.host_sent),
    .cmd_outstanding_i(u_link_super.sent_q),
    .cmd_acked_i(u_link_super.ack_match),
    .cmd_retried_i(u_link_super.tries_q != '0),
    .cmd_failed_i(u_link_super.cmd_failed),
    .bt_error_i(u_link_super.rx_error),
    .coef_single_i(u_filterbank.coef_read_valid && u_filterbank.coef_read_single),
    .coef_double_i(u_filterbank.coef_read_valid && u_filterbank.coef_read_double),
    .hist_single_i     ((u_filterbank.hist_a_valid && u_filterbank.hist_a_single) ||
        (u_filterbank.hist_b_valid && u_filterbank.hist_b_single)),
    .hist_double_i     ((u_filterbank.hist_a_valid && u_filterbank.hist_a_double) ||
        (u_filterbank.hist_b_valid && u_filterbank.hist_b_double)),
    .slot_tick_i(tick.slot_tick),
    .link_mute_i(mute_o),
    .rcv_en_i(rcv_en_o),
    .pull_in_i(bin.adjust == blw_bin_pkg::AdjExtend)
);
