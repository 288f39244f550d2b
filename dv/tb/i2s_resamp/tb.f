../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_ram_2p.sv
../../../rtl/audio/blw_resamp_rom.sv
../../../rtl/audio/blw_i2s_resamp.sv
../../../rtl/chk/blw_i2s_resamp_chk.sv
../../../rtl/chk/blw_cover_resamp.sv
tb_i2s_resamp.sv
