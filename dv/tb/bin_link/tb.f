../../../rtl/pkg/blw_pkg.sv
../../../rtl/pkg/blw_bin_pkg.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_event_if.sv
../../../rtl/if/blw_bin_if.sv
../../../rtl/lib/blw_sync.sv
../../../rtl/lib/blw_crc16.sv
../../../rtl/lib/blw_chip_decoder.sv
-F ../../../rtl/bin/blw_bin.f
../../../rtl/chk/blw_bin_lock_formal_chk.sv
../../../rtl/chk/blw_bin_mailbox_formal_chk.sv
../../../rtl/chk/blw_chip_decoder_chk.sv
../../../rtl/chk/blw_bin_agc_pair_chk.sv
tb_bin_model_pkg.sv
tb_bin_side.sv
tb_bin_link.sv
