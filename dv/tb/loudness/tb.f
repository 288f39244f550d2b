../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_event_hold.sv
../../../rtl/if/blw_chan_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_event_if.sv
../../../rtl/frame/blw_loud_path_a.sv
../../../rtl/frame/blw_loud_path_b.sv
../../../rtl/frame/blw_loudness.sv
../../../rtl/chk/blw_chan_stream_chk.sv
../../../rtl/chk/blw_loudness_chk.sv
../../../rtl/chk/blw_event_hold_chk.sv
../../../rtl/chk/blw_event_reset_chk.sv
tb_loudness.sv
