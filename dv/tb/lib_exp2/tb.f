../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_exp2_rom.sv
../../../rtl/lib/blw_exp2.sv
tb_lib_exp2.sv
