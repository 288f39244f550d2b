../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_event_hold.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_sample_if.sv
../../../rtl/if/blw_event_if.sv
../../../rtl/lib/blw_exp2_rom.sv
../../../rtl/lib/blw_exp2.sv
../../../rtl/lib/blw_nlms_recip.sv
../../../rtl/lib/blw_nlms_mac.sv
../../../rtl/audio/blw_beamformer.sv
../../../rtl/chk/blw_beamformer_chk.sv
../../../rtl/chk/blw_event_hold_chk.sv
../../../rtl/chk/blw_event_reset_chk.sv
tb_beamformer.sv
