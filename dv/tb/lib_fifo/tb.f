../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_fifo.sv
../../../rtl/chk/blw_fifo_chk.sv
tb_lib_fifo.sv
../../../rtl/chk/blw_fifo_formal_chk.sv
