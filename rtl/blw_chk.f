chk/blw_afc_chk.sv
chk/blw_agc_chk.sv
chk/blw_ac_path_chk.sv
chk/blw_apb_regs_chk.sv
chk/blw_ac_regs_chk.sv
chk/blw_bin_agc_pair_chk.sv
chk/blw_beamformer_chk.sv
chk/blw_bin_link_chk.sv
chk/blw_bin_lock_formal_chk.sv
chk/blw_bin_mailbox_formal_chk.sv
chk/blw_chan_select_chk.sv
chk/blw_chan_stream_chk.sv
chk/blw_chip_decoder_chk.sv
chk/blw_cic_chk.sv
chk/blw_control_chk.sv
chk/blw_cover_afc.sv
chk/blw_cover_agc.sv
chk/blw_cover_bin.sv
chk/blw_cover_resamp.sv
chk/blw_cover_top.sv
chk/blw_cover_timed.sv
chk/blw_envelope_chk.sv
chk/blw_event_hold_chk.sv
chk/blw_event_log_chk.sv
chk/blw_event_reset_chk.sv
chk/blw_event_log_formal_chk.sv
chk/blw_fault_ctrl_chk.sv
chk/blw_fb_mac_formal_chk.sv
chk/blw_fifo_chk.sv
chk/blw_fifo_formal_chk.sv
chk/blw_filterbank_chk.sv
chk/blw_frontend_chk.sv
chk/blw_halfband_dec_chk.sv
chk/blw_handover_formal_chk.sv
chk/blw_i2s_rx_chk.sv
chk/blw_i2s_resamp_chk.sv
chk/blw_link_framer_chk.sv
chk/blw_link_loss_chk.sv
chk/blw_link_super_chk.sv
chk/blw_loudness_chk.sv
chk/blw_map_banks_formal_chk.sv
chk/blw_map_checker_chk.sv
chk/blw_map_swap_formal_chk.sv
chk/blw_mic_health_chk.sv
chk/blw_noise_red_chk.sv
chk/blw_pdm_rx_chk.sv
chk/blw_rcv_interp_chk.sv
chk/blw_rcv_out_chk.sv
chk/blw_ram_1p_chk.sv
chk/blw_ram_2p_chk.sv
chk/blw_scheduler_chk.sv
chk/blw_scheduler_formal_chk.sv
chk/blw_slot_bound_formal_chk.sv
chk/blw_timebase_chk.sv
chk/blw_top_timing_chk.sv
