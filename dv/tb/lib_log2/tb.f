../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_log2_rom.sv
../../../rtl/lib/blw_log2.sv
tb_lib_log2.sv
