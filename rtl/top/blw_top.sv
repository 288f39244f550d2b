// Billow-CI sound processor top level.
// The audio half turns the PDM and I2S inputs into one 24 kHz stream, the
// frame half turns each analysis frame into a pulse list, and the playout side
// sends one link frame per 41.67 us slot. The acoustic path takes the
// beamformer output to the hearing-aid receiver, and its canceller takes the
// receiver's sound back out of both microphones before the beamformer. Control
// holds the map, the faults and the host port, and can mute the link from any
// fault within one slot and the receiver within one sample.

module blw_top
  import blw_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,
    output logic        irq_o,
    output logic        pdm_clk_o,
    input  logic        pdm_data_i,
    input  logic        i2s_sck_i,
    input  logic        i2s_ws_i,
    input  logic        i2s_sd_i,
    output logic        link_tx_o,
    output logic        mute_o,
    input  logic        bt_rx_i,
    output logic        bin_tx_o,
    input  logic        bin_rx_i,
    output logic        rcv_pdm_o,
    output logic        rcv_en_o
);

  // Resets
  logic blk_rst_n;
  logic soft_rst_n;
  logic dp_rst_n;

  blw_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(blk_rst_n)
  );

  assign dp_rst_n = blk_rst_n & soft_rst_n;

  // Unit connections
  blw_tick_if tick ();
  blw_map_if compute_map ();
  blw_map_if playout_map ();
  blw_mute_if mute_path ();
  blw_mem_if host_mem ();
  blw_mem_if scrub_mem ();
  blw_link_ctrl_if link_ctrl ();
  blw_cmd_if command ();
  blw_slot_if slot ();
  blw_list_if pulse_list ();
  blw_fit_if fit_paths ();
  blw_ac_ctrl_if ac_ctrl ();

  blw_sample_if front ();
  blw_sample_if rear ();
  blw_sample_if aux ();
  blw_sample_if front_cancelled ();
  blw_sample_if rear_cancelled ();
  blw_sample_if beam ();
  blw_sample_if agc_out ();
  blw_sample_if rcv_sample ();

  blw_chan_if #(.payload_t(fb_result_t)) fb_out ();
  blw_chan_if #(.payload_t(env_result_t)) env_out ();
  blw_chan_if #(.payload_t(nr_result_t)) nr_out ();
  blw_chan_if #(.payload_t(loud_result_t)) loud_out ();

  blw_event_if ev_frontend ();
  blw_event_if ev_beamformer ();
  blw_event_if ev_filterbank ();
  blw_event_if ev_loudness ();
  blw_event_if ev_scheduler ();
  blw_event_if ev_framer ();
  blw_event_if ev_super ();
  blw_event_if ev_binaural ();
  blw_event_if ev_afc ();
  blw_event_if ev_ac_path ();
  blw_event_if ev_receiver ();

  // One binaural view shared by the link, the timebase, the AGC and the control unit
  blw_bin_if bin ();

  logic [            1:0]      mic_excluded;
  logic                        running;
  logic                        fb_init_busy;
  logic                        pass_busy;
  logic [NumChannels-1:0][1:0] stream_sel;

  // A side stimulates whenever its link is not muted or its receiver plays,
  // because a follower's grid step would cut either output for up to a slot
  logic                        stimulating;

  assign stimulating = !mute_o || rcv_en_o;

  // Timebase stays on the block reset, so timestamps run on through a soft reset
  blw_timebase u_timebase (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_n),
      .stimulating_i(stimulating),
      .tick         (tick),
      .map          (compute_map),
      .bin          (bin)
  );

  // Audio half
  blw_frontend u_frontend (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_n),
      .blk_rst_ni    (blk_rst_n),
      .tick          (tick),
      .pdm_data_i    (pdm_data_i),
      .i2s_sck_i     (i2s_sck_i),
      .i2s_ws_i      (i2s_ws_i),
      .i2s_sd_i      (i2s_sd_i),
      .pdm_clk_o     (pdm_clk_o),
      .map           (compute_map),
      .front         (front),
      .rear          (rear),
      .aux           (aux),
      .mic_excluded_o(mic_excluded),
      .events        (ev_frontend)
  );

  // The canceller's subtract adds one cycle between the front end and the
  // beamformer, in every mode
  blw_afc u_afc (
      .clk_i     (clk_i),
      .rst_ni    (dp_rst_n),
      .blk_rst_ni(blk_rst_n),
      .tick      (tick),
      .map       (compute_map),
      .front     (front),
      .rear      (rear),
      .reference (rcv_sample),
      .front_out (front_cancelled),
      .rear_out  (rear_cancelled),
      .fit       (fit_paths),
      .ac_ctrl   (ac_ctrl),
      .events    (ev_afc)
  );

  blw_beamformer u_beamformer (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_n),
      .blk_rst_ni    (blk_rst_n),
      .tick          (tick),
      .map           (compute_map),
      .front         (front_cancelled),
      .rear          (rear_cancelled),
      .mic_excluded_i(mic_excluded),
      .out           (beam),
      .events        (ev_beamformer)
  );

  blw_agc u_agc (
      .clk_i (clk_i),
      .rst_ni(dp_rst_n),
      .map   (compute_map),
      .mic   (beam),
      .aux   (aux),
      .bin   (bin),
      .out   (agc_out)
  );

  // Acoustic path
  blw_ac_path u_ac_path (
      .clk_i     (clk_i),
      .rst_ni    (dp_rst_n),
      .blk_rst_ni(blk_rst_n),
      .tick      (tick),
      .map       (compute_map),
      .beam      (beam),
      .rcv_sample(rcv_sample),
      .ac_ctrl   (ac_ctrl),
      .events    (ev_ac_path)
  );

  blw_rcv_out u_rcv_out (
      .clk_i     (clk_i),
      .rst_ni    (dp_rst_n),
      .blk_rst_ni(blk_rst_n),
      .tick      (tick),
      .map       (compute_map),
      .rcv_sample(rcv_sample),
      .ac_ctrl   (ac_ctrl),
      .events    (ev_receiver),
      .rcv_pdm_o (rcv_pdm_o),
      .rcv_en_o  (rcv_en_o)
  );

  // Frame half
  blw_filterbank u_filterbank (
      .clk_i       (clk_i),
      .rst_ni      (dp_rst_n),
      .blk_rst_ni  (blk_rst_n),
      .tick        (tick),
      .sample      (agc_out),
      .out         (fb_out),
      .host        (host_mem),
      .scrub       (scrub_mem),
      .fit         (fit_paths),
      .stream_sel_i(stream_sel),
      .running_i   (running),
      .init_busy_o (fb_init_busy),
      .pass_busy_o (pass_busy),
      .events      (ev_filterbank)
  );

  blw_envelope u_envelope (
      .clk_i (clk_i),
      .rst_ni(dp_rst_n),
      .map   (compute_map),
      .in    (fb_out),
      .out   (env_out)
  );

  blw_noise_red u_noise_red (
      .clk_i (clk_i),
      .rst_ni(dp_rst_n),
      .map   (compute_map),
      .in    (env_out),
      .out   (nr_out)
  );

  blw_loudness u_loudness (
      .clk_i     (clk_i),
      .rst_ni    (dp_rst_n),
      .blk_rst_ni(blk_rst_n),
      .map       (compute_map),
      .in        (nr_out),
      .out       (loud_out),
      .fault     (ev_loudness)
  );

  blw_chan_select u_chan_select (
      .clk_i (clk_i),
      .rst_ni(dp_rst_n),
      .tick  (tick),
      .map   (compute_map),
      .in    (loud_out),
      .list  (pulse_list)
  );

  // Playout side
  blw_scheduler u_scheduler (
      .clk_i      (clk_i),
      .rst_ni     (dp_rst_n),
      .blk_rst_ni (blk_rst_n),
      .tick       (tick),
      .list       (pulse_list),
      .pass_busy_i(pass_busy),
      .compute_map(compute_map),
      .playout_map(playout_map),
      .mute       (mute_path),
      .slot       (slot),
      .events     (ev_scheduler)
  );

  blw_link_framer u_link_framer (
      .clk_i      (clk_i),
      .rst_ni     (dp_rst_n),
      .blk_rst_ni (blk_rst_n),
      .tick       (tick),
      .slot       (slot),
      .cmd        (command),
      .playout_map(playout_map),
      .mute_i     (mute_o),
      .link_tx_o  (link_tx_o),
      .events     (ev_framer)
  );

  blw_link_super u_link_super (
      .clk_i     (clk_i),
      .rst_ni    (dp_rst_n),
      .blk_rst_ni(blk_rst_n),
      .tick      (tick),
      .map       (playout_map),
      .bt_rx_i   (bt_rx_i),
      .cmd       (command),
      .link_ctrl (link_ctrl),
      .events    (ev_super)
  );

  // Binaural link
  // It stays on the block reset like the timebase, because the shared count, the
  // mailbox and a pending timed commit outlive a soft datapath reset.
  blw_bin_link u_bin_link (
      .clk_i   (clk_i),
      .rst_ni  (blk_rst_n),
      .tick    (tick),
      .bin     (bin),
      .bin_tx_o(bin_tx_o),
      .bin_rx_i(bin_rx_i),
      .events  (ev_binaural)
  );

  // Control
  blw_control u_control (
      .clk_i           (clk_i),
      .rst_ni          (blk_rst_n),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .mute_o          (mute_o),
      .tick            (tick),
      .compute_map     (compute_map),
      .playout_map     (playout_map),
      .mute            (mute_path),
      .host_mem        (host_mem),
      .scrub_mem       (scrub_mem),
      .link            (link_ctrl),
      .frontend_event  (ev_frontend),
      .beamformer_event(ev_beamformer),
      .filterbank_event(ev_filterbank),
      .loudness_event  (ev_loudness),
      .scheduler_event (ev_scheduler),
      .framer_event    (ev_framer),
      .supervisor_event(ev_super),
      .binaural_event  (ev_binaural),
      .afc_event       (ev_afc),
      .ac_path_event   (ev_ac_path),
      .receiver_event  (ev_receiver),
      .ac_ctrl         (ac_ctrl),
      .fit_path_valid_i(fit_paths.path_valid),
      .bin             (bin),
      .dp_rst_no       (soft_rst_n),
      .running_o       (running),
      .stream_sel_o    (stream_sel),
      .fb_init_busy_i  (fb_init_busy)
  );

endmodule
