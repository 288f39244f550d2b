// Bound checker of the binaural link

module blw_bin_link_chk
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         enable_i,
    input bin_role_e                    role_i,
    input logic                         stimulating_i,
    input logic                         slot_tick_i,
    input logic        [SlotPhaseW-1:0] slot_phase_i,
    input logic                         chip_en_i,
    input bin_state_e                   state_i,
    input bin_role_e                    far_role_i,
    input logic                         count_valid_i,
    input logic                         count_jump_i,
    input bin_adjust_e                  adjust_i,
    input logic        [  BinStepW-1:0] adjust_cycles_i,
    input logic                         rx_valid_i,
    input logic                         rx_error_i,
    input logic                         bin_tx_i,
    input logic                         mail_tx_valid_i,
    input logic                         mail_tx_ready_i,
    input logic                         mail_tx_busy_i,
    input logic                         mail_tx_done_i,
    input logic                         mail_rx_new_i,
    input logic                         mail_rx_valid_i,
    input logic                         event_valid_i,
    input logic                         event_ready_i,
    input event_t                       event_i
);

  localparam int unsigned LengthW = 13;
  localparam int unsigned GapW = 5;

  logic      [   LengthW-1:0] slot_length_q;
  logic                       stimulated_slot_q;
  logic                       leader_slot_q;
  bin_role_e                  role_last_q;
  logic                       length_known_q;
  logic                       held;
  logic      [      GapW-1:0] since_hold_q;
  logic      [SlotPhaseW-1:0] last_phase_q;

  // Configuration. The register block refuses a role change while enabled.
  role_stable_while_enabled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_i && $past(
      enable_i
  ) |-> $stable(
      role_i
  ));

  // The lock unit places a sync at phase 0 in the slot that the tick of its cycle
  // starts, which holds only while phase 0 is never held or skipped
  phase_zero_is_tick_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_tick_i == (slot_phase_i == '0));

  // Link state
  locked_roles_differ_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_i == BinLocked |-> far_role_i != role_i);
  down_while_disabled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i |=> state_i == BinDown);
  count_valid_from_lock_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      count_valid_i
  ) |-> state_i == BinLocked);
  count_jump_needs_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_jump_i |-> count_valid_i);
  frame_strobes_exclusive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rx_valid_i && rx_error_i));

  // Slot-length requests
  requests_only_from_follower_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adjust_i != AdjNone |-> enable_i && role_i == BinFollower);
  extend_within_three_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adjust_i == AdjExtend |-> adjust_cycles_i >= BinStepW'(1) &&
      adjust_cycles_i <= BinStepW'(BinExtendMax));
  shorten_by_one_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adjust_i == AdjShorten |-> adjust_cycles_i == BinStepW'(1));
  shorten_only_locked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adjust_i == AdjShorten |-> state_i == BinLocked);
  step_within_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adjust_i == AdjStep |-> adjust_cycles_i >= BinStepW'(1) &&
      adjust_cycles_i <= BinStepW'(BinStepMax));

  // Held phases of pull-in and tracking, at most one per PDM period. The step hold at
  // the last phase is the one exception.
  assign held = (slot_phase_i == last_phase_q) && (slot_phase_i != BinStepPhase);

  always_ff @(posedge clk_i) begin
    last_phase_q <= slot_phase_i;
    role_last_q  <= role_i;
    if (!rst_ni) begin
      since_hold_q <= '1;
    end else if (held) begin
      since_hold_q <= '0;
    end else if (since_hold_q != '1) begin
      since_hold_q <= since_hold_q + 1'b1;
    end
  end

  one_hold_per_pdm_period_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held |-> since_hold_q >= GapW'(PdmDiv - 1));

  // Slot length of a slot stimulated throughout, and of a slot led throughout
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_length_q <= '0;
      stimulated_slot_q <= 1'b0;
      leader_slot_q <= 1'b0;
      length_known_q <= 1'b0;
    end else if (slot_tick_i) begin
      slot_length_q <= LengthW'(1);
      stimulated_slot_q <= stimulating_i;
      leader_slot_q <= enable_i && role_i == BinLeader && role_last_q == BinLeader;
      length_known_q <= 1'b1;
    end else begin
      slot_length_q <= slot_length_q + 1'b1;
      if (!stimulating_i) begin
        stimulated_slot_q <= 1'b0;
      end
      if (!enable_i || role_i != BinLeader) begin
        leader_slot_q <= 1'b0;
      end
    end
  end

  stimulated_slot_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_tick_i && length_known_q && stimulated_slot_q && stimulating_i |->
      slot_length_q >= LengthW'(SlotCyclesMin) && slot_length_q <= LengthW'(SlotCyclesMax));
  leader_slot_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_tick_i && length_known_q && leader_slot_q && enable_i && role_i == BinLeader |->
      slot_length_q == LengthW'(SlotCycles));

  // Line changes only on chip enables
  line_on_chip_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(bin_tx_i) |-> $past(chip_en_i));

  // Mailbox
  mail_accept_sets_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mail_tx_valid_i && mail_tx_ready_i |=> mail_tx_busy_i);
  mail_ready_when_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mail_tx_ready_i |-> enable_i && !mail_tx_busy_i);
  mail_busy_ends_with_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      mail_tx_busy_i
  ) && $past(
      enable_i
  ) && enable_i |-> mail_tx_done_i);
  mail_delivery_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mail_rx_new_i |-> mail_rx_valid_i);

  // Event handshake. The port shows the lowest pending place, and the places are in code
  // order, so a waiting event can only give way to one with a lower code.
  event_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i && !event_ready_i |=> event_valid_i);
  event_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i && !event_ready_i |=> $stable(
      event_i
  ) || event_i.code < $past(
      event_i.code
  ));
  event_code_binaural_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i |-> event_i.code inside {EvBinState, EvBinMismatch, EvBinCountJump, EvBinStep,
                                             EvBinMailLost});

endmodule

bind blw_bin_link blw_bin_link_chk u_bin_link_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .enable_i       (bin.enable),
    .role_i         (bin.role),
    .stimulating_i  (bin.stimulating),
    .slot_tick_i    (bin.slot_tick),
    .slot_phase_i   (bin.slot_phase),
    .chip_en_i      (tick.chip_en),
    .state_i        (state),
    .far_role_i     (bin.far_role),
    .count_valid_i  (count_valid),
    .count_jump_i   (count_jump),
    .adjust_i       (adjust),
    .adjust_cycles_i(adjust_cycles),
    .rx_valid_i     (rx_frame_valid),
    .rx_error_i     (rx_frame_error),
    .bin_tx_i       (bin_tx_o),
    .mail_tx_valid_i(bin.mail_tx_valid),
    .mail_tx_ready_i(bin.mail_tx_ready),
    .mail_tx_busy_i (bin.mail_tx_busy),
    .mail_tx_done_i (bin.mail_tx_done),
    .mail_rx_new_i  (bin.mail_rx_new),
    .mail_rx_valid_i(bin.mail_rx_valid),
    .event_valid_i  (events.valid),
    .event_ready_i  (events.ready),
    .event_i        (events.evt)
);
