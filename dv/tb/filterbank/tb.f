../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_event_hold.sv
../../../rtl/pkg/blw_coef_pkg.sv
../../../rtl/frame/blw_fb_pkg.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_sample_if.sv
../../../rtl/if/blw_chan_if.sv
../../../rtl/if/blw_mem_if.sv
../../../rtl/if/blw_event_if.sv
../../../rtl/if/blw_fit_if.sv
../../../rtl/lib/blw_fifo.sv
../../../rtl/lib/blw_ram_1p.sv
../../../rtl/lib/blw_ram_2p.sv
../../../rtl/lib/blw_secded_enc.sv
../../../rtl/lib/blw_secded_dec.sv
../../../dv/sim/blw_sram_model.sv
../../../dv/sim/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
../../../dv/sim/RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
../../../rtl/frame/blw_fb_init.sv
../../../rtl/frame/blw_fb_tree.sv
../../../rtl/frame/blw_fb_mac.sv
../../../rtl/frame/blw_fb_coef.sv
../../../rtl/frame/blw_fb_hist.sv
../../../rtl/frame/blw_fb_access.sv
../../../rtl/frame/blw_fb_fit.sv
../../../rtl/frame/blw_fb_event.sv
../../../rtl/frame/blw_filterbank.sv
../../../rtl/chk/blw_fifo_chk.sv
../../../rtl/chk/blw_ram_1p_chk.sv
../../../rtl/chk/blw_ram_2p_chk.sv
../../../rtl/chk/blw_filterbank_chk.sv
../../../rtl/chk/blw_event_hold_chk.sv
tb_filterbank.sv
