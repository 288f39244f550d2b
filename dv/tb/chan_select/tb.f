../../../rtl/pkg/blw_pkg.sv
../../../rtl/if/blw_chan_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_list_if.sv
../../../rtl/frame/blw_chan_select.sv
../../../rtl/chk/blw_chan_stream_chk.sv
../../../rtl/chk/blw_chan_select_chk.sv
tb_chan_select.sv
