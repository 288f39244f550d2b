../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_ram_1p.sv
../../../rtl/lib/blw_ram_2p.sv
../../../rtl/chk/blw_ram_1p_chk.sv
../../../rtl/chk/blw_ram_2p_chk.sv
-F ../../sim/sram_models.f
flip_dpi.c
tb_lib_ram.sv
