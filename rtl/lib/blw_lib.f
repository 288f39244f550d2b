blw_sync.sv
blw_rst_sync.sv
blw_ram_1p.sv
blw_ram_2p.sv
blw_secded_enc.sv
blw_secded_dec.sv
blw_crc16.sv
blw_chip_decoder.sv
blw_crc32.sv
blw_fifo.sv
blw_event_hold.sv
blw_log2_rom.sv
blw_log2.sv
blw_exp2_rom.sv
blw_exp2.sv
blw_nlms_recip.sv
blw_nlms_mac.sv
