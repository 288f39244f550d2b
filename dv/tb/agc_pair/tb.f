../../../rtl/pkg/blw_pkg.sv
../../../rtl/pkg/blw_bin_pkg.sv
../../../rtl/bin/blw_bin_agc_pair.sv
../../../rtl/chk/blw_bin_agc_pair_chk.sv
tb_agc_pair.sv
