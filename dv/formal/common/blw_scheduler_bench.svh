// Scheduler with its interfaces tied to the including harness's free inputs

// The harness declares the inputs used below and a playout_tick net ahead of this
// file. The properties read the interfaces by name and the scheduler's overrun_event.
blw_tick_if tick ();
blw_list_if list ();
blw_map_if compute_map ();
blw_map_if playout_map ();
blw_mute_if mute ();
blw_slot_if slot ();
blw_event_if events ();

// Timebase
assign tick.pdm_clk = 1'b0;
assign tick.pdm_fall_en = 1'b0;
assign tick.pdm_rise_en = 1'b0;
assign tick.slot_tick = slot_tick_i;
assign tick.slot_phase = '0;
assign tick.chip_en = 1'b0;
assign tick.bit_en = 1'b0;
assign tick.bt_sample_en = 1'b0;
assign tick.compute_tick = compute_tick_i;
assign tick.playout_tick = playout_tick;
assign tick.slot_count = '0;
assign tick.frame_count = frame_count_i;

// Selector list
assign list.valid = list_valid_i;
assign list.pulse = list_pulse_i;
assign list.done = list_done_i;
assign list.count = list_count_i;

// Map views
assign compute_map.valid = compute_valid_i;
assign compute_map.bank = compute_bank_i;
assign compute_map.fields = compute_fields_i;
assign compute_map.derived = compute_derived_i;
assign compute_map.elec_disable = elec_disable_i;
assign playout_map.valid = playout_valid_i;
assign playout_map.bank = playout_bank_i;
assign playout_map.fields = playout_fields_i;
assign playout_map.derived = playout_derived_i;
assign playout_map.elec_disable = elec_disable_i;

// Control
assign mute.mute = mute_i;
assign mute.release_armed = release_armed_i;
assign mute.fault_pulse = fault_pulse_i;

assign events.ready = event_ready_i;

blw_scheduler u_scheduler (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .blk_rst_ni (rst_ni),
    .tick       (tick),
    .list       (list),
    .pass_busy_i(pass_busy_i),
    .compute_map(compute_map),
    .playout_map(playout_map),
    .mute       (mute),
    .slot       (slot),
    .events     (events)
);
