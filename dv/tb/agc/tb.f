../../../rtl/pkg/blw_pkg.sv
../../../rtl/pkg/blw_bin_pkg.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_sample_if.sv
../../../rtl/if/blw_bin_if.sv
../../../rtl/lib/blw_log2_rom.sv
../../../rtl/lib/blw_log2.sv
../../../rtl/lib/blw_exp2_rom.sv
../../../rtl/lib/blw_exp2.sv
../../../rtl/audio/blw_agc.sv
../../../rtl/chk/blw_agc_chk.sv
../../../rtl/chk/blw_cover_agc.sv
tb_agc.sv
