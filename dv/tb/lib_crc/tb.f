../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_crc16.sv
../../../rtl/lib/blw_crc32.sv
tb_lib_crc.sv
