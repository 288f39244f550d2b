../../../rtl/pkg/blw_pkg.sv
../../../rtl/if/blw_chan_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/lib/blw_fifo.sv
../../../rtl/lib/blw_log2_rom.sv
../../../rtl/lib/blw_log2.sv
../../../rtl/frame/blw_envelope.sv
../../../rtl/frame/blw_noise_red.sv
../../../rtl/chk/blw_fifo_chk.sv
../../../rtl/chk/blw_chan_stream_chk.sv
../../../rtl/chk/blw_envelope_chk.sv
../../../rtl/chk/blw_noise_red_chk.sv
tb_envelope_nr.sv
