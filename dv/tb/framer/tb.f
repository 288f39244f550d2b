../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_event_hold.sv
../../../rtl/pkg/blw_current_pkg.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_slot_if.sv
../../../rtl/if/blw_cmd_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_event_if.sv
../../../rtl/lib/blw_crc16.sv
../../../rtl/link/blw_link_framer.sv
../../../rtl/chk/blw_link_framer_chk.sv
../../../rtl/chk/blw_event_hold_chk.sv
../../../rtl/chk/blw_event_reset_chk.sv
tb_framer.sv
