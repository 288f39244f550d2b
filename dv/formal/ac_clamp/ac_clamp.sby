[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
read_slang --top blw_ac_clamp_formal blw_pkg.sv blw_ac_pkg.sv blw_log2_rom.sv blw_log2.sv blw_exp2_rom.sv blw_exp2.sv blw_ac_limit.sv blw_ac_clamp_formal.sv
prep -top blw_ac_clamp_formal
flatten
cutpoint blw_ac_clamp_formal/w:u_limit.out_wide_q
opt_clean

[files]
../../../rtl/pkg/blw_pkg.sv
../../../rtl/audio/blw_ac_pkg.sv
../../../rtl/lib/blw_log2_rom.sv
../../../rtl/lib/blw_log2.sv
../../../rtl/lib/blw_exp2_rom.sv
../../../rtl/lib/blw_exp2.sv
../../../rtl/audio/blw_ac_limit.sv
blw_ac_clamp_formal.sv
