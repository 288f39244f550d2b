pkg/blw_pkg.sv
pkg/blw_bin_pkg.sv
pkg/blw_current_pkg.sv
pkg/blw_coef_pkg.sv
pkg/blw_ac_rom_pkg.sv
audio/blw_ac_pkg.sv
pkg/blw_rcv_pkg.sv
frame/blw_fb_pkg.sv
if/blw_tick_if.sv
if/blw_sample_if.sv
if/blw_chan_if.sv
if/blw_list_if.sv
if/blw_map_if.sv
if/blw_event_if.sv
if/blw_mem_if.sv
if/blw_slot_if.sv
if/blw_cmd_if.sv
if/blw_mute_if.sv
if/blw_link_ctrl_if.sv
if/blw_bin_if.sv
if/blw_fit_if.sv
if/blw_ac_ctrl_if.sv
-F lib/blw_lib.f
audio/blw_timebase.sv
audio/blw_pdm_rx.sv
audio/blw_cic.sv
audio/blw_halfband_dec.sv
audio/blw_i2s_rx.sv
audio/blw_resamp_rom.sv
audio/blw_i2s_resamp.sv
audio/blw_mic_health.sv
audio/blw_frontend.sv
audio/blw_afc_hist.sv
audio/blw_afc_taps.sv
audio/blw_afc_load.sv
audio/blw_afc_events.sv
audio/blw_afc.sv
audio/blw_beamformer.sv
audio/blw_agc.sv
audio/blw_ac_align.sv
audio/blw_ac_mac.sv
audio/blw_ac_xover.sv
audio/blw_ac_comp.sv
audio/blw_ac_shift.sv
audio/blw_ac_limit.sv
audio/blw_ac_path.sv
audio/blw_rcv_interp.sv
audio/blw_rcv_sdm.sv
audio/blw_rcv_out.sv
frame/blw_fb_tree.sv
frame/blw_fb_hist.sv
frame/blw_fb_coef.sv
frame/blw_fb_mac.sv
frame/blw_fb_init.sv
frame/blw_fb_access.sv
frame/blw_fb_fit.sv
frame/blw_fb_event.sv
frame/blw_filterbank.sv
frame/blw_envelope.sv
frame/blw_noise_red.sv
frame/blw_loud_path_a.sv
frame/blw_loud_path_b.sv
frame/blw_loudness.sv
frame/blw_chan_select.sv
link/blw_scheduler.sv
link/blw_link_framer.sv
link/blw_bt_rx.sv
link/blw_link_super.sv
-F bin/blw_bin.f
ctrl/blw_coef_port.sv
ctrl/blw_bin_regs.sv
ctrl/blw_ac_regs.sv
ctrl/blw_apb_regs.sv
ctrl/blw_map_ac_rules.sv
ctrl/blw_map_banks.sv
ctrl/blw_map_checker.sv
ctrl/blw_map_swap.sv
ctrl/blw_timed_commit.sv
ctrl/blw_crc_sweep.sv
ctrl/blw_fault_ctrl.sv
ctrl/blw_event_log.sv
ctrl/blw_watchdog.sv
ctrl/blw_scrubber.sv
ctrl/blw_control.sv
top/blw_top.sv
