../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_secded_enc.sv
../../../rtl/lib/blw_secded_dec.sv
tb_lib_secded.sv
