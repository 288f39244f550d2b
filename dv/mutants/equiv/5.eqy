[gold]
read_slang --top blw_map_checker gold/rtl/pkg/blw_pkg.sv gold/rtl/pkg/blw_current_pkg.sv gold/rtl/lib/blw_crc32.sv gold/rtl/ctrl/blw_map_ac_rules.sv gold/rtl/ctrl/blw_map_checker.sv
prep -top blw_map_checker
memory_map
opt

[gate]
read_slang --top blw_map_checker rtl/pkg/blw_pkg.sv rtl/pkg/blw_current_pkg.sv rtl/lib/blw_crc32.sv rtl/ctrl/blw_map_ac_rules.sv rtl/ctrl/blw_map_checker.sv
prep -top blw_map_checker
memory_map
opt

[strategy sat]
use sat
depth 2
