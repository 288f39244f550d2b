../../../rtl/pkg/blw_pkg.sv
../../../rtl/pkg/blw_ac_rom_pkg.sv
../../../rtl/audio/blw_ac_pkg.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_sample_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_event_if.sv
../../../rtl/if/blw_ac_ctrl_if.sv
../../../rtl/lib/blw_event_hold.sv
../../../rtl/lib/blw_ram_1p.sv
../../../rtl/lib/blw_secded_enc.sv
../../../rtl/lib/blw_secded_dec.sv
../../../rtl/lib/blw_log2_rom.sv
../../../rtl/lib/blw_log2.sv
../../../rtl/lib/blw_exp2_rom.sv
../../../rtl/lib/blw_exp2.sv
../../../dv/sim/blw_sram_model.sv
../../../dv/sim/RM_IHPSG13_1P_256x32_c2_bm_bist.sv
../../../rtl/audio/blw_ac_align.sv
../../../rtl/audio/blw_ac_mac.sv
../../../rtl/audio/blw_ac_xover.sv
../../../rtl/audio/blw_ac_comp.sv
../../../rtl/audio/blw_ac_shift.sv
../../../rtl/audio/blw_ac_limit.sv
../../../rtl/audio/blw_ac_path.sv
../../../rtl/chk/blw_ram_1p_chk.sv
../../../rtl/chk/blw_event_hold_chk.sv
../../../rtl/chk/blw_event_reset_chk.sv
../../../rtl/chk/blw_ac_path_chk.sv
tb_ac_path.sv
