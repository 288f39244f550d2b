../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_sync.sv
../../../rtl/lib/blw_rst_sync.sv
tb_lib_sync.sv
