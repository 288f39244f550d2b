[gold]
read_slang --top afc_load_flat gold/rtl/pkg/blw_pkg.sv gold/rtl/if/blw_fit_if.sv gold/rtl/audio/blw_afc_load.sv dv/mutants/equiv/afc_load_flat.sv
prep -top afc_load_flat
memory_map
opt

[gate]
read_slang --top afc_load_flat rtl/pkg/blw_pkg.sv rtl/if/blw_fit_if.sv rtl/audio/blw_afc_load.sv dv/mutants/equiv/afc_load_flat.sv
prep -top afc_load_flat
memory_map
opt

[strategy sat]
use sat
depth 2
