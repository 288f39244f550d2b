// Both copies of the link framer side by side. Every register but check_done_q must
// match, and in each copy check_ok_q may only be set together with check_done_q.

module framer_miter (
    input logic clk,
    input logic rst_n,
    input logic slot_tick,
    input logic [11:0] slot_phase,
    input logic chip_en,
    input logic slot_valid,
    input logic slot_stim,
    input logic slot_first,
    input logic [4:0] slot_electrode,
    input logic [7:0] slot_level,
    input logic cmd_valid,
    input logic [35:0] cmd,
    input logic map_valid,
    input logic map_bank,
    input logic [3579:0] map_fields,
    input logic [323:0] map_derived,
    input logic [23:0] map_disable,
    input logic mute,
    input logic event_ready
);

  logic gold_cmd_ready;
  logic gold_link_tx;
  logic gold_event_valid;
  logic [31:0] gold_event;
  logic [2:0] gold_event_lost;
  logic gold_armed_q;
  logic gold_content_valid_q;
  logic [14:0] gold_content_q;
  logic gold_cmd_taken_q;
  logic [35:0] gold_cmd_q;
  logic [2:0] gold_stage_q;
  logic [14:0] gold_current_q;
  logic [7:0] gold_width_q;
  logic [7:0] gold_gap_q;
  logic [23:0] gold_limit_q;
  logic gold_enable_ok_q;
  logic gold_disabled_q;
  logic gold_level_ok_q;
  logic [22:0] gold_charge_q;
  logic gold_check_done_q;
  logic gold_check_ok_q;
  logic gold_frame_active_q;
  logic [6:0] gold_chip_index_q;
  logic [55:0] gold_shift_q;
  logic gold_link_tx_q;
  logic [15:0] gold_crc_q;
  logic gold_event_held_q;
  logic [31:0] gold_event_arg_q;
  logic gate_cmd_ready;
  logic gate_link_tx;
  logic gate_event_valid;
  logic [31:0] gate_event;
  logic [2:0] gate_event_lost;
  logic gate_armed_q;
  logic gate_content_valid_q;
  logic [14:0] gate_content_q;
  logic gate_cmd_taken_q;
  logic [35:0] gate_cmd_q;
  logic [2:0] gate_stage_q;
  logic [14:0] gate_current_q;
  logic [7:0] gate_width_q;
  logic [7:0] gate_gap_q;
  logic [23:0] gate_limit_q;
  logic gate_enable_ok_q;
  logic gate_disabled_q;
  logic gate_level_ok_q;
  logic [22:0] gate_charge_q;
  logic gate_check_done_q;
  logic gate_check_ok_q;
  logic gate_frame_active_q;
  logic [6:0] gate_chip_index_q;
  logic [55:0] gate_shift_q;
  logic gate_link_tx_q;
  logic [15:0] gate_crc_q;
  logic gate_event_held_q;
  logic [31:0] gate_event_arg_q;
  logic init = 1'b1;

  gold_framer u_gold (
      .clk_i(clk),
      .rst_ni(rst_n),
      .slot_tick_i(slot_tick),
      .slot_phase_i(slot_phase),
      .chip_en_i(chip_en),
      .slot_valid_i(slot_valid),
      .slot_stim_i(slot_stim),
      .slot_first_i(slot_first),
      .slot_electrode_i(slot_electrode),
      .slot_level_i(slot_level),
      .cmd_valid_i(cmd_valid),
      .cmd_i(cmd),
      .map_valid_i(map_valid),
      .map_bank_i(map_bank),
      .map_fields_i(map_fields),
      .map_derived_i(map_derived),
      .map_disable_i(map_disable),
      .mute_i(mute),
      .event_ready_i(event_ready),
      .cmd_ready_o(gold_cmd_ready),
      .link_tx_o(gold_link_tx),
      .event_valid_o(gold_event_valid),
      .event_o(gold_event),
      .event_lost_o(gold_event_lost),
      .armed_q(gold_armed_q),
      .content_valid_q(gold_content_valid_q),
      .content_q(gold_content_q),
      .cmd_taken_q(gold_cmd_taken_q),
      .cmd_q(gold_cmd_q),
      .stage_q(gold_stage_q),
      .current_q(gold_current_q),
      .width_q(gold_width_q),
      .gap_q(gold_gap_q),
      .limit_q(gold_limit_q),
      .enable_ok_q(gold_enable_ok_q),
      .disabled_q(gold_disabled_q),
      .level_ok_q(gold_level_ok_q),
      .charge_q(gold_charge_q),
      .check_done_q(gold_check_done_q),
      .check_ok_q(gold_check_ok_q),
      .frame_active_q(gold_frame_active_q),
      .chip_index_q(gold_chip_index_q),
      .shift_q(gold_shift_q),
      .link_tx_q(gold_link_tx_q),
      .crc_crc_q(gold_crc_q),
      .event_held_q(gold_event_held_q),
      .event_arg_q(gold_event_arg_q)
  );

  gate_framer u_gate (
      .clk_i(clk),
      .rst_ni(rst_n),
      .slot_tick_i(slot_tick),
      .slot_phase_i(slot_phase),
      .chip_en_i(chip_en),
      .slot_valid_i(slot_valid),
      .slot_stim_i(slot_stim),
      .slot_first_i(slot_first),
      .slot_electrode_i(slot_electrode),
      .slot_level_i(slot_level),
      .cmd_valid_i(cmd_valid),
      .cmd_i(cmd),
      .map_valid_i(map_valid),
      .map_bank_i(map_bank),
      .map_fields_i(map_fields),
      .map_derived_i(map_derived),
      .map_disable_i(map_disable),
      .mute_i(mute),
      .event_ready_i(event_ready),
      .cmd_ready_o(gate_cmd_ready),
      .link_tx_o(gate_link_tx),
      .event_valid_o(gate_event_valid),
      .event_o(gate_event),
      .event_lost_o(gate_event_lost),
      .armed_q(gate_armed_q),
      .content_valid_q(gate_content_valid_q),
      .content_q(gate_content_q),
      .cmd_taken_q(gate_cmd_taken_q),
      .cmd_q(gate_cmd_q),
      .stage_q(gate_stage_q),
      .current_q(gate_current_q),
      .width_q(gate_width_q),
      .gap_q(gate_gap_q),
      .limit_q(gate_limit_q),
      .enable_ok_q(gate_enable_ok_q),
      .disabled_q(gate_disabled_q),
      .level_ok_q(gate_level_ok_q),
      .charge_q(gate_charge_q),
      .check_done_q(gate_check_done_q),
      .check_ok_q(gate_check_ok_q),
      .frame_active_q(gate_frame_active_q),
      .chip_index_q(gate_chip_index_q),
      .shift_q(gate_shift_q),
      .link_tx_q(gate_link_tx_q),
      .crc_crc_q(gate_crc_q),
      .event_held_q(gate_event_held_q),
      .event_arg_q(gate_event_arg_q)
  );

  always @(posedge clk) init <= 1'b0;

  always @* begin
    // Both copies power up in the same state; the datapath registers have no reset
    if (init) begin
      assume (!rst_n);
      assume (gold_armed_q == gate_armed_q);
      assume (gold_content_valid_q == gate_content_valid_q);
      assume (gold_content_q == gate_content_q);
      assume (gold_cmd_taken_q == gate_cmd_taken_q);
      assume (gold_cmd_q == gate_cmd_q);
      assume (gold_stage_q == gate_stage_q);
      assume (gold_current_q == gate_current_q);
      assume (gold_width_q == gate_width_q);
      assume (gold_gap_q == gate_gap_q);
      assume (gold_limit_q == gate_limit_q);
      assume (gold_enable_ok_q == gate_enable_ok_q);
      assume (gold_disabled_q == gate_disabled_q);
      assume (gold_level_ok_q == gate_level_ok_q);
      assume (gold_charge_q == gate_charge_q);
      assume (gold_check_done_q == gate_check_done_q);
      assume (gold_check_ok_q == gate_check_ok_q);
      assume (gold_frame_active_q == gate_frame_active_q);
      assume (gold_chip_index_q == gate_chip_index_q);
      assume (gold_shift_q == gate_shift_q);
      assume (gold_link_tx_q == gate_link_tx_q);
      assume (gold_crc_q == gate_crc_q);
      assume (gold_event_held_q == gate_event_held_q);
      assume (gold_event_arg_q == gate_event_arg_q);
    end
    if (!init) begin
      assert (gold_cmd_ready == gate_cmd_ready);
      assert (gold_link_tx == gate_link_tx);
      assert (gold_event_valid == gate_event_valid);
      assert (gold_event == gate_event);
      assert (gold_event_lost == gate_event_lost);
      assert (gold_armed_q == gate_armed_q);
      assert (gold_content_valid_q == gate_content_valid_q);
      assert (gold_content_q == gate_content_q);
      assert (gold_cmd_taken_q == gate_cmd_taken_q);
      assert (gold_cmd_q == gate_cmd_q);
      assert (gold_stage_q == gate_stage_q);
      assert (gold_current_q == gate_current_q);
      assert (gold_width_q == gate_width_q);
      assert (gold_gap_q == gate_gap_q);
      assert (gold_limit_q == gate_limit_q);
      assert (gold_enable_ok_q == gate_enable_ok_q);
      assert (gold_disabled_q == gate_disabled_q);
      assert (gold_level_ok_q == gate_level_ok_q);
      assert (gold_charge_q == gate_charge_q);
      assert (gold_check_ok_q == gate_check_ok_q);
      assert (gold_frame_active_q == gate_frame_active_q);
      assert (gold_chip_index_q == gate_chip_index_q);
      assert (gold_shift_q == gate_shift_q);
      assert (gold_link_tx_q == gate_link_tx_q);
      assert (gold_crc_q == gate_crc_q);
      assert (gold_event_held_q == gate_event_held_q);
      assert (gold_event_arg_q == gate_event_arg_q);
      assert (!gold_check_ok_q || gold_check_done_q);
      assert (!gate_check_ok_q || gate_check_done_q);
    end
  end

endmodule
