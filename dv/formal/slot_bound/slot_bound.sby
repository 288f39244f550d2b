[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 190

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top blw_slot_bound_formal blw_pkg.sv blw_bin_pkg.sv blw_tick_if.sv blw_map_if.sv blw_bin_if.sv blw_timebase.sv blw_slot_bound_formal.sv
prep -top blw_slot_bound_formal

[files]
../../../rtl/pkg/blw_pkg.sv
../../../rtl/pkg/blw_bin_pkg.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_bin_if.sv
../../../rtl/audio/blw_timebase.sv
blw_slot_bound_formal.sv
