../../../rtl/pkg/blw_pkg.sv
../../../rtl/pkg/blw_bin_pkg.sv
../../../rtl/lib/blw_event_hold.sv
../../../rtl/pkg/blw_current_pkg.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_mute_if.sv
../../../rtl/if/blw_mem_if.sv
../../../rtl/if/blw_link_ctrl_if.sv
../../../rtl/if/blw_event_if.sv
../../../rtl/if/blw_bin_if.sv
../../../rtl/if/blw_ac_ctrl_if.sv
../../../rtl/lib/blw_crc32.sv
../../../rtl/lib/blw_ram_2p.sv
../../../rtl/ctrl/blw_map_ac_rules.sv
../../../rtl/ctrl/blw_map_checker.sv
../../../rtl/ctrl/blw_map_swap.sv
../../../rtl/ctrl/blw_timed_commit.sv
../../../rtl/ctrl/blw_map_banks.sv
../../../rtl/ctrl/blw_crc_sweep.sv
../../../rtl/ctrl/blw_event_log.sv
../../../rtl/ctrl/blw_fault_ctrl.sv
../../../rtl/ctrl/blw_watchdog.sv
../../../rtl/ctrl/blw_scrubber.sv
../../../rtl/ctrl/blw_coef_port.sv
../../../rtl/ctrl/blw_bin_regs.sv
../../../rtl/ctrl/blw_ac_regs.sv
../../../rtl/ctrl/blw_apb_regs.sv
../../../rtl/ctrl/blw_control.sv
../../../rtl/chk/blw_map_checker_chk.sv
../../../rtl/chk/blw_apb_regs_chk.sv
../../../rtl/chk/blw_ac_regs_chk.sv
../../../rtl/chk/blw_control_chk.sv
../../../rtl/chk/blw_fault_ctrl_chk.sv
../../../rtl/chk/blw_event_log_chk.sv
../../../rtl/chk/blw_ram_2p_chk.sv
tb_control.sv
../../../rtl/chk/blw_event_log_formal_chk.sv
../../../rtl/chk/blw_map_swap_formal_chk.sv
../../../rtl/chk/blw_map_banks_formal_chk.sv
../../../rtl/chk/blw_event_hold_chk.sv
