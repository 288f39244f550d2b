../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_event_hold.sv
../../../rtl/pkg/blw_coef_pkg.sv
../../../rtl/pkg/blw_bin_pkg.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_sample_if.sv
../../../rtl/if/blw_event_if.sv
../../../rtl/if/blw_bin_if.sv
../../../rtl/lib/blw_sync.sv
../../../rtl/lib/blw_ram_2p.sv
../../../rtl/audio/blw_timebase.sv
../../../rtl/audio/blw_pdm_rx.sv
../../../rtl/audio/blw_cic.sv
../../../rtl/audio/blw_halfband_dec.sv
../../../rtl/audio/blw_i2s_rx.sv
../../../rtl/audio/blw_resamp_rom.sv
../../../rtl/audio/blw_i2s_resamp.sv
../../../rtl/audio/blw_mic_health.sv
../../../rtl/audio/blw_frontend.sv
../../../rtl/chk/blw_timebase_chk.sv
../../../rtl/chk/blw_pdm_rx_chk.sv
../../../rtl/chk/blw_cic_chk.sv
../../../rtl/chk/blw_halfband_dec_chk.sv
../../../rtl/chk/blw_i2s_rx_chk.sv
../../../rtl/chk/blw_i2s_resamp_chk.sv
../../../rtl/chk/blw_cover_resamp.sv
../../../rtl/chk/blw_ram_2p_chk.sv
../../../rtl/chk/blw_mic_health_chk.sv
../../../rtl/chk/blw_frontend_chk.sv
../../../rtl/chk/blw_event_hold_chk.sv
../../../rtl/chk/blw_event_reset_chk.sv
tb_i2s.sv
