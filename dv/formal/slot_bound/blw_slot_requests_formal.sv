module blw_slot_requests_formal
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             slot_tick_i,
    input logic        [    SlotPhaseW-1:0] slot_phase_i,
    input logic        [     BinCountW-1:0] slot_count_i,
    input logic                             stimulating_i,
    input logic                             enable_i,
    input bin_role_e                        role_i,
    input logic        [ BinDownSlotsW-1:0] down_slots_i,
    input logic        [BinModemDelayW-1:0] modem_delay_i,
    input logic signed [    BinOffsetW-1:0] offset_i,
    input logic                             sync_i,
    input logic                             frame_valid_i,
    input logic                             frame_error_i,
    input bin_role_e                        far_role_i,
    input bin_state_e                       far_state_i,
    input logic        [  BinCountLowW-1:0] far_count_low_i,
    input logic        [     BinPieceW-1:0] far_piece_i,
    input logic        [    SlotPhaseW-1:0] arrival_phase_i,
    input logic        [     BinCountW-1:0] arrival_count_i
);

  bin_adjust_e                adjust;
  logic        [BinStepW-1:0] adjust_cycles;

  blw_bin_lock u_lock (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slot_tick_i    (slot_tick_i),
      .slot_phase_i   (slot_phase_i),
      .slot_count_i   (slot_count_i),
      .stimulating_i  (stimulating_i),
      .enable_i       (enable_i),
      .role_i         (role_i),
      .down_slots_i   (down_slots_i),
      .modem_delay_i  (modem_delay_i),
      .offset_i       (offset_i),
      .sync_i         (sync_i),
      .frame_valid_i  (frame_valid_i),
      .frame_error_i  (frame_error_i),
      .far_role_i     (far_role_i),
      .far_state_i    (far_state_i),
      .far_count_low_i(far_count_low_i),
      .far_piece_i    (far_piece_i),
      .arrival_phase_i(arrival_phase_i),
      .arrival_count_i(arrival_count_i),
      .state_o        (),
      .far_role_o     (),
      .far_up_o       (),
      .role_mismatch_o(),
      .mismatch_rise_o(),
      .phase_error_o  (),
      .count_valid_o  (),
      .shared_count_o (),
      .count_jump_o   (),
      .count_change_o (),
      .count_learn_o  (),
      .adjust_o       (adjust),
      .adjust_cycles_o(adjust_cycles),
      .step_taken_o   ()
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Requests
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      leader_a : assert (adjust == AdjNone || (enable_i && role_i == BinFollower));
      step_a : assert (adjust != AdjStep || !stimulating_i);
      extend_a : assert (adjust != AdjExtend || (adjust_cycles <= BinStepW'(BinExtendMax)));
      shorten_a : assert (adjust != AdjShorten || adjust_cycles == BinStepW'(1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      step_c : cover (adjust == AdjStep);
      shorten_c : cover (adjust == AdjShorten);
    end
  end

endmodule
