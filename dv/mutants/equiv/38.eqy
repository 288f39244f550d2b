[gold]
read_slang --top blw_i2s_resamp gold/rtl/pkg/blw_pkg.sv gold/rtl/lib/blw_ram_2p.sv gold/rtl/audio/blw_resamp_rom.sv gold/rtl/audio/blw_i2s_resamp.sv
prep -top blw_i2s_resamp
memory_map
opt

[gate]
read_slang --top blw_i2s_resamp rtl/pkg/blw_pkg.sv rtl/lib/blw_ram_2p.sv rtl/audio/blw_resamp_rom.sv rtl/audio/blw_i2s_resamp.sv
prep -top blw_i2s_resamp
memory_map
opt

[strategy sat]
use sat
depth 2
