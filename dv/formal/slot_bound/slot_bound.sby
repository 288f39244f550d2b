[tasks]
prove
cover
requests
requests_cover

[options]
timeout 600
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 190
requests: mode prove
requests: depth 2
requests_cover: mode cover
requests_cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices
requests: smtbmc yices
requests_cover: smtbmc yices

[script]
prove: read_slang --top blw_slot_bound_formal blw_pkg.sv blw_bin_pkg.sv blw_tick_if.sv blw_map_if.sv blw_bin_if.sv blw_timebase.sv blw_slot_bound_formal.sv
cover: read_slang --top blw_slot_bound_formal blw_pkg.sv blw_bin_pkg.sv blw_tick_if.sv blw_map_if.sv blw_bin_if.sv blw_timebase.sv blw_slot_bound_formal.sv
requests: read_slang --top blw_slot_requests_formal blw_pkg.sv blw_bin_pkg.sv blw_bin_lock.sv blw_slot_requests_formal.sv
requests_cover: read_slang --top blw_slot_requests_formal blw_pkg.sv blw_bin_pkg.sv blw_bin_lock.sv blw_slot_requests_formal.sv
prove: prep -top blw_slot_bound_formal
cover: prep -top blw_slot_bound_formal
requests: prep -top blw_slot_requests_formal
requests_cover: prep -top blw_slot_requests_formal

[files]
../../../rtl/pkg/blw_pkg.sv
../../../rtl/pkg/blw_bin_pkg.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_bin_if.sv
../../../rtl/audio/blw_timebase.sv
../../../rtl/bin/blw_bin_lock.sv
blw_slot_bound_formal.sv
blw_slot_requests_formal.sv
