// Flat-port shell around the link framer for the equivalence proof

module framer_flat
  import blw_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         slot_tick_i,
    input  logic        [SlotPhaseW-1:0] slot_phase_i,
    input  logic                         chip_en_i,
    input  logic                         slot_valid_i,
    input  logic                         slot_stim_i,
    input  logic                         slot_first_i,
    input  logic        [     ElecW-1:0] slot_electrode_i,
    input  logic        [    LevelW-1:0] slot_level_i,
    input  logic                         cmd_valid_i,
    output logic                         cmd_ready_o,
    input  cmd_body_t                    cmd_i,
    input  logic                         map_valid_i,
    input  logic                         map_bank_i,
    input  map_fields_t                  map_fields_i,
    input  map_derived_t                 map_derived_i,
    input  logic     [NumElectrodes-1:0] map_disable_i,
    input  logic                         mute_i,
    output logic                         link_tx_o,
    output logic                         event_valid_o,
    input  logic                         event_ready_i,
    output event_t                       event_o,
    output logic        [EventLostW-1:0] event_lost_o
);

  blw_tick_if tick ();
  blw_slot_if slot ();
  blw_cmd_if cmd ();
  blw_map_if playout_map ();
  blw_event_if events ();

  // Tick fields the framer never reads
  assign tick.pdm_clk      = 1'b0;
  assign tick.pdm_fall_en  = 1'b0;
  assign tick.pdm_rise_en  = 1'b0;
  assign tick.bit_en       = 1'b0;
  assign tick.bt_sample_en = 1'b0;
  assign tick.compute_tick = 1'b0;
  assign tick.playout_tick = 1'b0;
  assign tick.slot_count   = '0;
  assign tick.frame_count  = '0;

  assign tick.slot_tick  = slot_tick_i;
  assign tick.slot_phase = slot_phase_i;
  assign tick.chip_en    = chip_en_i;

  assign slot.valid      = slot_valid_i;
  assign slot.stim       = slot_stim_i;
  assign slot.first_slot = slot_first_i;
  assign slot.electrode  = slot_electrode_i;
  assign slot.level      = slot_level_i;

  assign cmd.valid   = cmd_valid_i;
  assign cmd.cmd     = cmd_i;
  assign cmd_ready_o = cmd.ready;

  assign playout_map.valid        = map_valid_i;
  assign playout_map.bank         = map_bank_i;
  assign playout_map.fields       = map_fields_i;
  assign playout_map.derived      = map_derived_i;
  assign playout_map.elec_disable = map_disable_i;

  assign event_valid_o = events.valid;
  assign events.ready  = event_ready_i;
  assign event_o       = events.evt;
  assign event_lost_o  = events.lost;

  blw_link_framer u_framer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .blk_rst_ni (rst_ni),
      .tick       (tick),
      .slot       (slot),
      .cmd        (cmd),
      .playout_map(playout_map),
      .mute_i     (mute_i),
      .link_tx_o  (link_tx_o),
      .events     (events)
  );

endmodule
