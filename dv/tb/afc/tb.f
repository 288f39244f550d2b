../../../rtl/pkg/blw_pkg.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_sample_if.sv
../../../rtl/if/blw_event_if.sv
../../../rtl/if/blw_fit_if.sv
../../../rtl/if/blw_ac_ctrl_if.sv
../../../rtl/lib/blw_event_hold.sv
../../../rtl/lib/blw_exp2_rom.sv
../../../rtl/lib/blw_exp2.sv
../../../rtl/lib/blw_nlms_recip.sv
../../../rtl/lib/blw_nlms_mac.sv
../../../rtl/audio/blw_afc_hist.sv
../../../rtl/audio/blw_afc_taps.sv
../../../rtl/audio/blw_afc_load.sv
../../../rtl/audio/blw_afc_events.sv
../../../rtl/audio/blw_afc.sv
../../../rtl/chk/blw_afc_chk.sv
../../../rtl/chk/blw_cover_afc.sv
../../../rtl/chk/blw_event_hold_chk.sv
../../../rtl/chk/blw_event_reset_chk.sv
afc_model_pkg.sv
tb_afc.sv
