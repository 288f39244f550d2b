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

# The first-tap flags differ only in their reset value. They and the valids that guard
# them are left unmatched, so that each side keeps its own copies inside the
# accumulator's partition and the proof can see that a reset clears both valids.
[match blw_i2s_resamp]
gold-nomatch fetch_first_q
gold-nomatch prod_first_q
gold-nomatch fetch_valid_q
gold-nomatch prod_valid_q

# A flag that differs needs a reset two cycles back, so the induction must reach
# past the two pipeline stages.
[strategy sat]
use sat
depth 5
