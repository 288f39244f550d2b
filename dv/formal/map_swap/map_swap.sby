[tasks]
order_alternate
order_free
banks
cover

[options]
timeout 600
order_alternate: mode prove
order_free: mode prove
banks: mode prove
banks: depth 3
cover: mode cover
cover: depth 20

[engines]
order_alternate: abc pdr
order_free: abc pdr
banks: smtbmc yices
cover: smtbmc yices

[script]
order_alternate: read_slang --top blw_map_swap_formal -G Alternate=1 -G Banks=0 blw_pkg.sv blw_map_if.sv blw_map_swap.sv blw_map_banks.sv blw_map_swap_formal.sv
order_free: read_slang --top blw_map_swap_formal -G Alternate=0 -G Banks=0 blw_pkg.sv blw_map_if.sv blw_map_swap.sv blw_map_banks.sv blw_map_swap_formal.sv
banks: read_slang --top blw_map_swap_formal -G Alternate=0 -G Banks=1 blw_pkg.sv blw_map_if.sv blw_map_swap.sv blw_map_banks.sv blw_map_swap_formal.sv
cover: read_slang --top blw_map_swap_formal -G Alternate=1 -G Banks=1 blw_pkg.sv blw_map_if.sv blw_map_swap.sv blw_map_banks.sv blw_map_swap_formal.sv
prep -top blw_map_swap_formal

[files]
../../../rtl/pkg/blw_pkg.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/ctrl/blw_map_swap.sv
../../../rtl/ctrl/blw_map_banks.sv
blw_map_swap_formal.sv
