module blw_rcv_mute_formal
  import blw_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      slot_tick_i,
    input logic                      rise_en_i,
    input logic                      map_valid_i,
    input logic                      ac_enable_i,
    input logic        [ AcMpoW-1:0] mpo_i,
    input logic        [       15:0] ovl_window_i,
    input logic                      sample_valid_i,
    input logic signed [SampleW-1:0] sample_i,
    input logic                      rcv_mute_i,
    input logic                      event_ready_i
);

  blw_tick_if tick ();
  blw_map_if map ();
  blw_sample_if rcv_sample ();
  blw_ac_ctrl_if ac_ctrl ();
  blw_event_if events ();

  logic rcv_pdm;
  logic rcv_en;

  always_comb begin
    tick.pdm_clk = 1'b0;
    tick.pdm_fall_en = 1'b0;
    tick.pdm_rise_en = rise_en_i;
    tick.slot_tick = slot_tick_i;
    tick.slot_phase = '0;
    tick.chip_en = 1'b0;
    tick.bit_en = 1'b0;
    tick.bt_sample_en = 1'b0;
    tick.compute_tick = 1'b0;
    tick.playout_tick = 1'b0;
    tick.slot_count = '0;
    tick.frame_count = '0;
    map.valid = map_valid_i;
    map.bank = 1'b0;
    map.fields = '0;
    map.fields.ac.enable = ac_enable_i;
    map.fields.ac.mpo = mpo_i;
    map.fields.ac.ovl_window = ovl_window_i;
    map.derived = '0;
    map.elec_disable = '0;
    rcv_sample.valid = sample_valid_i;
    rcv_sample.data = sample_i;
    ac_ctrl.rcv_mute = rcv_mute_i;
    ac_ctrl.afc_freeze = 1'b0;
    ac_ctrl.afc_restart = 1'b0;
    ac_ctrl.volume = '0;
    ac_ctrl.tap_index = '0;
    events.ready = event_ready_i;
  end

  blw_rcv_out u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .blk_rst_ni(rst_ni),
      .tick      (tick),
      .map       (map),
      .rcv_sample(rcv_sample),
      .ac_ctrl   (ac_ctrl),
      .events    (events),
      .rcv_pdm_o (rcv_pdm),
      .rcv_en_o  (rcv_en)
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

  // The timebase never raises the slot tick and a PDM enable together
  always_comb begin
    assume (!(slot_tick_i && rise_en_i));
  end

  logic past_valid_q = 1'b0;
  logic past_reset_q;
  logic past_off_q;
  logic past_muted_q;
  logic past_muted_tick_q;

  always_ff @(posedge clk_i) begin
    past_valid_q      <= started_q;
    past_reset_q      <= !rst_ni;
    past_off_q        <= !(map_valid_i && ac_enable_i);
    past_muted_q      <= rst_ni && map_valid_i && ac_enable_i && rcv_mute_i;
    past_muted_tick_q <= rst_ni && map_valid_i && ac_enable_i && rcv_mute_i && slot_tick_i;
  end

  always_ff @(posedge clk_i) begin
    if (past_valid_q) begin
      // A mute zeroes the modulator input in the next cycle
      if (past_muted_q) begin
        mute_input_a : assert (u_dut.modulator_input == '0);
      end
      // and the driver enable at the slot tick
      if (past_muted_tick_q) begin
        mute_enable_a : assert (!rcv_en);
      end
      // Both outputs are low after a reset cycle or a cycle with the path off
      if (past_reset_q || past_off_q) begin
        off_outputs_a : assert (!rcv_pdm && !rcv_en);
      end
    end
  end

  // Cover: the receiver plays a 1, and a mute meets a modulator update in flight
  always_ff @(posedge clk_i) begin
    if (past_valid_q && rst_ni) begin
      cover (rcv_pdm && rcv_en);
      cover (past_muted_q && rcv_pdm && u_dut.u_sdm.stage_q != '0);
    end
  end

endmodule
