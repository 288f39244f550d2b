# Row 44: the framer sets check_done_q instead of clearing it when it takes a slot.
# The flag is read only together with check_ok_q, so the miter carries the rule that
# check_ok_q is never set without check_done_q in either copy, and k-induction shows
# that every other register and every port stay the same.
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --top framer_flat gold_pkg.sv gold_current_pkg.sv gold_event_hold.sv gold_tick_if.sv gold_slot_if.sv gold_cmd_if.sv gold_map_if.sv gold_event_if.sv gold_crc16.sv gold_link_framer.sv framer_flat.sv
hierarchy -top framer_flat
proc
flatten
chformal -remove
cd framer_flat
rename -output u_framer.armed_q armed_q
rename -output u_framer.content_valid_q content_valid_q
rename -output u_framer.content_q content_q
rename -output u_framer.cmd_taken_q cmd_taken_q
rename -output u_framer.cmd_q cmd_q
rename -output u_framer.stage_q stage_q
rename -output u_framer.current_q current_q
rename -output u_framer.width_q width_q
rename -output u_framer.gap_q gap_q
rename -output u_framer.limit_q limit_q
rename -output u_framer.enable_ok_q enable_ok_q
rename -output u_framer.disabled_q disabled_q
rename -output u_framer.level_ok_q level_ok_q
rename -output u_framer.charge_q charge_q
rename -output u_framer.check_done_q check_done_q
rename -output u_framer.check_ok_q check_ok_q
rename -output u_framer.frame_active_q frame_active_q
rename -output u_framer.chip_index_q chip_index_q
rename -output u_framer.shift_q shift_q
rename -output u_framer.link_tx_q link_tx_q
rename -output u_framer.u_crc.crc_q crc_crc_q
rename -output u_framer.u_event_hold.held_q event_held_q
rename -output u_framer.u_event_hold.arg_q event_arg_q
cd ..
memory_map
opt
design -stash gold
read_slang --top framer_flat gate_pkg.sv gate_current_pkg.sv gate_event_hold.sv gate_tick_if.sv gate_slot_if.sv gate_cmd_if.sv gate_map_if.sv gate_event_if.sv gate_crc16.sv gate_link_framer.sv framer_flat.sv
hierarchy -top framer_flat
proc
flatten
chformal -remove
cd framer_flat
rename -output u_framer.armed_q armed_q
rename -output u_framer.content_valid_q content_valid_q
rename -output u_framer.content_q content_q
rename -output u_framer.cmd_taken_q cmd_taken_q
rename -output u_framer.cmd_q cmd_q
rename -output u_framer.stage_q stage_q
rename -output u_framer.current_q current_q
rename -output u_framer.width_q width_q
rename -output u_framer.gap_q gap_q
rename -output u_framer.limit_q limit_q
rename -output u_framer.enable_ok_q enable_ok_q
rename -output u_framer.disabled_q disabled_q
rename -output u_framer.level_ok_q level_ok_q
rename -output u_framer.charge_q charge_q
rename -output u_framer.check_done_q check_done_q
rename -output u_framer.check_ok_q check_ok_q
rename -output u_framer.frame_active_q frame_active_q
rename -output u_framer.chip_index_q chip_index_q
rename -output u_framer.shift_q shift_q
rename -output u_framer.link_tx_q link_tx_q
rename -output u_framer.u_crc.crc_q crc_crc_q
rename -output u_framer.u_event_hold.held_q event_held_q
rename -output u_framer.u_event_hold.arg_q event_arg_q
cd ..
memory_map
opt
design -stash gate
design -copy-from gold -as gold_framer framer_flat
design -copy-from gate -as gate_framer framer_flat
read_verilog -formal -sv 44_miter.sv
prep -top framer_miter

[files]
gold_pkg.sv gold/rtl/pkg/blw_pkg.sv
gold_current_pkg.sv gold/rtl/pkg/blw_current_pkg.sv
gold_event_hold.sv gold/rtl/lib/blw_event_hold.sv
gold_tick_if.sv gold/rtl/if/blw_tick_if.sv
gold_slot_if.sv gold/rtl/if/blw_slot_if.sv
gold_cmd_if.sv gold/rtl/if/blw_cmd_if.sv
gold_map_if.sv gold/rtl/if/blw_map_if.sv
gold_event_if.sv gold/rtl/if/blw_event_if.sv
gold_crc16.sv gold/rtl/lib/blw_crc16.sv
gold_link_framer.sv gold/rtl/link/blw_link_framer.sv
gate_pkg.sv rtl/pkg/blw_pkg.sv
gate_current_pkg.sv rtl/pkg/blw_current_pkg.sv
gate_event_hold.sv rtl/lib/blw_event_hold.sv
gate_tick_if.sv rtl/if/blw_tick_if.sv
gate_slot_if.sv rtl/if/blw_slot_if.sv
gate_cmd_if.sv rtl/if/blw_cmd_if.sv
gate_map_if.sv rtl/if/blw_map_if.sv
gate_event_if.sv rtl/if/blw_event_if.sv
gate_crc16.sv rtl/lib/blw_crc16.sv
gate_link_framer.sv rtl/link/blw_link_framer.sv
framer_flat.sv dv/mutants/equiv/framer_flat.sv
44_miter.sv dv/mutants/equiv/44_miter.sv
