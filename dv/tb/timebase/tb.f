../../../rtl/pkg/blw_pkg.sv
../../../rtl/pkg/blw_bin_pkg.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_bin_if.sv
../../../rtl/audio/blw_timebase.sv
../../../rtl/chk/blw_timebase_chk.sv
../../../rtl/chk/blw_slot_bound_formal_chk.sv
tb_timebase.sv
