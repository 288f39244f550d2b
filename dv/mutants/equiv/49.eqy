[gold]
read_slang --top blw_ac_comp gold/rtl/pkg/blw_pkg.sv gold/rtl/audio/blw_ac_pkg.sv gold/rtl/lib/blw_log2_rom.sv gold/rtl/lib/blw_log2.sv gold/rtl/lib/blw_exp2_rom.sv gold/rtl/lib/blw_exp2.sv gold/rtl/audio/blw_ac_comp.sv
prep -top blw_ac_comp
memory_map
opt

[gate]
read_slang --top blw_ac_comp rtl/pkg/blw_pkg.sv rtl/audio/blw_ac_pkg.sv rtl/lib/blw_log2_rom.sv rtl/lib/blw_log2.sv rtl/lib/blw_exp2_rom.sv rtl/lib/blw_exp2.sv rtl/audio/blw_ac_comp.sv
prep -top blw_ac_comp
memory_map
opt

[strategy sat]
use sat
depth 2
