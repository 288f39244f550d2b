[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top blw_scheduler_formal blw_pkg.sv blw_event_hold.sv blw_tick_if.sv blw_list_if.sv blw_map_if.sv blw_mute_if.sv blw_slot_if.sv blw_event_if.sv blw_scheduler.sv blw_scheduler_formal.sv
prep -top blw_scheduler_formal

[files]
../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_event_hold.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_list_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_mute_if.sv
../../../rtl/if/blw_slot_if.sv
../../../rtl/if/blw_event_if.sv
../../../rtl/link/blw_scheduler.sv
../common/blw_scheduler_bench.svh
blw_scheduler_formal.sv
