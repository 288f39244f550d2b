../../../rtl/pkg/blw_pkg.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/audio/blw_mic_health.sv
../../../rtl/chk/blw_mic_health_chk.sv
tb_mic_health.sv
