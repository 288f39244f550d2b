../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_event_hold.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_list_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_mute_if.sv
../../../rtl/if/blw_slot_if.sv
../../../rtl/if/blw_event_if.sv
../../../rtl/link/blw_scheduler.sv
../../../rtl/chk/blw_scheduler_chk.sv
tb_scheduler.sv
../../../rtl/chk/blw_scheduler_formal_chk.sv
../../../rtl/chk/blw_event_hold_chk.sv
../../../rtl/chk/blw_event_reset_chk.sv
