../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_event_hold.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_cmd_if.sv
../../../rtl/if/blw_link_ctrl_if.sv
../../../rtl/if/blw_event_if.sv
../../../rtl/lib/blw_sync.sv
../../../rtl/lib/blw_crc16.sv
../../../rtl/lib/blw_chip_decoder.sv
../../../rtl/lib/blw_fifo.sv
../../../rtl/link/blw_bt_rx.sv
../../../rtl/link/blw_link_super.sv
../../../rtl/chk/blw_fifo_chk.sv
../../../rtl/chk/blw_link_super_chk.sv
../../../rtl/chk/blw_chip_decoder_chk.sv
../../../rtl/chk/blw_event_hold_chk.sv
../../../rtl/chk/blw_event_reset_chk.sv
tb_link_super.sv
