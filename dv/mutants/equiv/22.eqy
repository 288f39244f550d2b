[gold]
read_slang --top blw_halfband_dec gold/rtl/pkg/blw_pkg.sv gold/rtl/pkg/blw_coef_pkg.sv gold/rtl/audio/blw_halfband_dec.sv
prep -top blw_halfband_dec
memory_map
opt

[gate]
read_slang --top blw_halfband_dec rtl/pkg/blw_pkg.sv rtl/pkg/blw_coef_pkg.sv rtl/audio/blw_halfband_dec.sv
prep -top blw_halfband_dec
memory_map
opt

[strategy sat]
use sat
depth 2
