[gold]
read_slang --top noise_red_flat gold/rtl/pkg/blw_pkg.sv gold/rtl/if/blw_map_if.sv gold/rtl/if/blw_chan_if.sv gold/rtl/lib/blw_fifo.sv gold/rtl/frame/blw_noise_red.sv dv/mutants/equiv/noise_red_flat.sv
prep -top noise_red_flat
memory_map
opt

[gate]
read_slang --top noise_red_flat rtl/pkg/blw_pkg.sv rtl/if/blw_map_if.sv rtl/if/blw_chan_if.sv rtl/lib/blw_fifo.sv rtl/frame/blw_noise_red.sv dv/mutants/equiv/noise_red_flat.sv
prep -top noise_red_flat
memory_map
opt

[strategy sat]
use sat
depth 2
