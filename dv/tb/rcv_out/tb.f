../../../rtl/pkg/blw_pkg.sv
../../../rtl/pkg/blw_rcv_pkg.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_sample_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_event_if.sv
../../../rtl/if/blw_ac_ctrl_if.sv
../../../rtl/lib/blw_event_hold.sv
../../../rtl/audio/blw_rcv_interp.sv
../../../rtl/audio/blw_rcv_sdm.sv
../../../rtl/audio/blw_rcv_out.sv
../../../rtl/chk/blw_rcv_interp_chk.sv
../../../rtl/chk/blw_rcv_out_chk.sv
../../../rtl/chk/blw_event_hold_chk.sv
../../../rtl/chk/blw_event_reset_chk.sv
tb_rcv_model.sv
tb_rcv_out.sv
