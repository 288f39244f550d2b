../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_sync.sv
../../../rtl/audio/blw_i2s_rx.sv
../../../rtl/chk/blw_i2s_rx_chk.sv
tb_i2s.sv
