[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
prove: read_slang --top blw_handover_formal blw_pkg.sv blw_event_hold.sv blw_tick_if.sv blw_list_if.sv blw_map_if.sv blw_mute_if.sv blw_slot_if.sv blw_event_if.sv blw_scheduler.sv blw_handover_formal.sv
cover: read_slang -G AnyPosition=0 -G TrackSlot=2 --top blw_handover_formal blw_pkg.sv blw_event_hold.sv blw_tick_if.sv blw_list_if.sv blw_map_if.sv blw_mute_if.sv blw_slot_if.sv blw_event_if.sv blw_scheduler.sv blw_handover_formal.sv
prep -top blw_handover_formal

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
blw_handover_formal.sv
