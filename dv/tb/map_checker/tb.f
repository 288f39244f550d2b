../../../rtl/pkg/blw_pkg.sv
../../../rtl/pkg/blw_current_pkg.sv
../../../rtl/lib/blw_crc32.sv
../../../rtl/ctrl/blw_map_ac_rules.sv
../../../rtl/ctrl/blw_map_checker.sv
../../../rtl/chk/blw_map_checker_chk.sv
tb_map_checker.sv
