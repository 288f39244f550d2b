// Bound checker of the forward link framer

module blw_link_framer_chk
  import blw_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            chip_en_i,
    input logic                            slot_valid_i,
    input logic                            slot_stim_i,
    input logic                            cmd_valid_i,
    input logic                            cmd_ready_i,
    input logic                            mute_i,
    input logic                            map_valid_i,
    input map_fields_t                     map_fields_i,
    input logic        [NumElectrodes-1:0] elec_disable_i,
    input logic                            disable_sample_i,
    input logic                            frame_start_i,
    input frame_head_t                     head_i,
    input logic                            link_tx_i,
    input logic                            event_valid_i,
    input logic                            event_ready_i,
    input event_t                          event_i
);

  stim_body_t                     stim_body;
  logic       [        ElecW-1:0] electrode;
  logic                           stim_start;
  logic       [NumElectrodes-1:0] checked_disable_q;

  assign stim_body  = head_i.body;
  assign electrode  = stim_body.electrode < ElecW'(NumElectrodes) ? stim_body.electrode : '0;
  assign stim_start = frame_start_i && head_i.kind == FrmStim;

  // The framer reads the run-time disable mask in its check cycle, and a host write
  // after that may still let the slot's pulse go out, so hold the mask of that cycle.
  always_ff @(posedge clk_i) begin
    if (disable_sample_i) begin
      checked_disable_q <= elec_disable_i;
    end
  end

  // Stimulation frames
  no_stim_while_muted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stim_start |-> !mute_i);
  stim_electrode_enabled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stim_start |-> map_valid_i && stim_body.electrode < ElecW'(NumElectrodes) &&
      map_fields_i.elec[electrode].enable && !checked_disable_q[electrode]);
  stim_level_within_c_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stim_start |-> stim_body.level <= map_fields_i.elec[electrode].c_level);
  frame_kind_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_start_i |-> head_i.kind != 2'd3);

  // Command handshake
  cmd_only_in_idle_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_ready_i |-> slot_valid_i && !slot_stim_i);

  // Line changes only on chip boundaries
  line_on_chip_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(link_tx_i) |-> $past(chip_en_i));

  // Event handshake
  event_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i && !event_ready_i |=> event_valid_i && $stable(
      event_i
  ));

endmodule

bind blw_link_framer blw_link_framer_chk u_link_framer_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .chip_en_i       (tick.chip_en),
    .slot_valid_i    (slot.valid),
    .slot_stim_i     (slot.stim),
    .cmd_valid_i     (cmd.valid),
    .cmd_ready_i     (cmd.ready),
    .mute_i          (mute_i),
    .map_valid_i     (playout_map.valid),
    .map_fields_i    (playout_map.fields),
    .elec_disable_i  (playout_map.elec_disable),
    .disable_sample_i(stage_q[0]),
    .frame_start_i   (frame_start),
    .head_i          (head),
    .link_tx_i       (link_tx_o),
    .event_valid_i   (events.valid),
    .event_ready_i   (events.ready),
    .event_i         (events.evt)
);

bind blw_link_framer blw_event_reset_chk #(
    .Raises    (1),
    .StablePort(1'b1)
) u_blw_event_reset_chk (
    .clk_i     (clk_i),
    .blk_rst_ni(blk_rst_ni),
    .rst_ni    (rst_ni),
    .raise_i   (fault_raise),
    .lost_i    (events.lost),
    .valid_i   (events.valid),
    .ready_i   (events.ready),
    .evt_i     (events.evt)
);
