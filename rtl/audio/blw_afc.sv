// Two feedback cancellers, one per microphone, on one pipelined multiplier. The
// microphone samples leave one cycle after they arrive, less the estimate that the
// previous sample period computed. The receiver sample of the slot then starts a
// fixed sequence: power guard, reference power and step, the NLMS update of both
// tap sets, the tap-distance guard, and the estimates for the next sample.

module blw_afc
  import blw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic blk_rst_ni,
    blw_tick_if.dst tick,
    blw_map_if.unit map,
    blw_sample_if.rx front,
    blw_sample_if.rx rear,
    blw_sample_if.rx reference,
    blw_sample_if.tx front_out,
    blw_sample_if.tx rear_out,
    blw_fit_if.afc fit,
    blw_ac_ctrl_if.afc ac_ctrl,
    blw_event_if.src events
);

  localparam int unsigned MulW = SampleW + 1;
  localparam int unsigned ProdW = 2 * MulW;
  localparam int unsigned AccW = ProdW + 6;
  localparam int unsigned RefDepth = 2 * AfcTaps;
  localparam int unsigned RefIdxW = $clog2(RefDepth);
  localparam int unsigned EnergyW = 53;
  localparam int unsigned EnergyMsbW = $clog2(EnergyW);
  localparam int unsigned EnergyEpsShift = 30;
  localparam int unsigned StepW = 23;
  localparam int unsigned EstFrac = AfcTapW - 1;
  localparam int unsigned UpdateW = 34;
  localparam int unsigned PowerW = 31;
  localparam int unsigned PowerShift = 6;
  localparam int unsigned PowerInShift = 22;
  localparam int unsigned GuardPowerShift = 8;
  localparam int unsigned MarginFrac = 12;
  localparam int unsigned MarginMantFrac = 15;
  localparam int unsigned GuardW = ProdW + 16;
  localparam int unsigned CountW = 16;
  localparam int unsigned IdxW = AfcTapIdxW;
  localparam int unsigned OpW = 4;

  typedef enum logic [OpW-1:0] {
    OpIdle,
    OpStart,
    OpGuardPow,
    OpGuardCmp,
    OpPower,
    OpStep,
    OpGain,
    OpUpdate0,
    OpUpdate1,
    OpPush,
    OpEst0,
    OpEst1,
    OpFinish
  } op_e;

  typedef logic signed [SampleW-1:0] sample_t;

  // Sequencer
  op_e op_q;
  logic [IdxW-1:0] idx_q;
  logic op_last;
  logic product_op;

  // Samples
  sample_t push_sample_q;
  logic [AfcMics-1:0] out_valid_q;
  sample_t out_q[AfcMics];
  sample_t mic_q[AfcMics];
  sample_t used_estimate_q[AfcMics];
  sample_t estimate_q[AfcMics];
  logic [AfcMics-1:0] mic_valid;
  sample_t mic_data[AfcMics];
  logic mic_active;

  // Conditions of the running sequence
  logic active_q;
  logic map_seen_q;
  logic map_bank_q;
  logic restart_pending_q;
  logic [5:0] bulk_q;
  logic [7:0] mu_q;
  logic [15:0] bound_q;
  logic [15:0] hold_q;
  logic [15:0] margin_q;
  logic [AfcMics-1:0] path_ok_q;
  logic [AfcMics-1:0] base_q;
  logic [AfcMics-1:0] update_q;
  logic [AfcMics-1:0] adapting_q;
  logic start_now;
  logic swap_now;
  logic [AfcMics-1:0] new_request;
  logic [AfcMics-1:0] path_ok_now;
  logic [AfcMics-1:0] base_now;
  logic [5:0] bulk_now;

  // Loader
  logic [AfcMics-1:0] load_request;
  logic [AfcMics-1:0] apply;
  logic [AfcMics-1:0] apply_ok;
  logic [AfcMics-1:0] apply_fail;
  logic [AfcMics-1:0] loading;
  logic [AfcMics-1:0] load_ended;
  logic [AfcMics-1:0] load_ok;
  logic load_fail;
  logic load_fail_mic;
  logic fit_write;
  logic fit_mic;
  logic [IdxW-1:0] fit_tap;
  logic signed [AfcTapW-1:0] fit_value;

  // Datapath
  logic [RefIdxW-1:0] hist_offset;
  sample_t hist_data;
  logic tap_read_mic;
  logic signed [AfcTapW-1:0] tap_read;
  logic signed [MulW-1:0] issue_a;
  logic signed [MulW-1:0] issue_b;
  logic drain;
  logic advance;
  logic [OpW-1:0] prod_op_bits;
  logic prod_valid;
  op_e prod_op;
  logic [IdxW-1:0] prod_idx;
  logic prod_last;
  logic signed [ProdW-1:0] prod;
  logic signed [AccW-1:0] acc;
  logic [AfcMics-1:0] estimate_done_q;
  logic signed [AccW-1:0] acc_start;
  logic signed [AccW-1:0] acc_sum;
  logic [EnergyW-1:0] energy_q;
  logic [EnergyMsbW-1:0] energy_msb;
  logic [NlmsRecipW-1:0] recip;
  logic [EnergyMsbW-1:0] gain_shift_q;
  logic [EnergyMsbW-1:0] update_shift_q;
  logic [StepW-1:0] step_q;
  logic signed [ProdW-1:0] gain_raw_q[AfcMics];
  sample_t gain_q[AfcMics];
  logic update_valid_q;
  logic update_mic_q;
  logic [IdxW-1:0] update_tap_q;
  logic signed [UpdateW-1:0] update_value_q;

  // Guard
  logic [PowerW-1:0] estimate_power_q[AfcMics];
  logic [PowerW-1:0] mic_power_q[AfcMics];
  logic [CountW-1:0] run_q[AfcMics];
  logic [AfcMics-1:0] distance_q;
  logic distance_hit;
  logic distance_mic;
  logic [15:0] margin_mant;
  logic margin_valid;
  logic signed [LogW-LogFrac-1:0] margin_shift;
  logic compare_mic;
  logic power_hit;
  logic power_fire;
  logic [AfcMics-1:0] power_reset;
  logic [AfcMics-1:0] tap_reset;
  logic [AfcMics-1:0] power_reset_q;
  logic [AfcMics-1:0] tap_reset_q;
  logic [AfcMics-1:0] guard_reset;

  function automatic sample_t saturate_sample(input logic signed [AccW-1:0] value);
    if (value > AccW'(2 ** (SampleW - 1) - 1)) begin
      return {1'b0, {(SampleW - 1) {1'b1}}};
    end else if (value < -AccW'(2 ** (SampleW - 1))) begin
      return {1'b1, {(SampleW - 1) {1'b0}}};
    end
    return value[SampleW-1:0];
  endfunction

  // Subtract stage
  assign mic_valid   = {rear.valid, front.valid};
  assign mic_data[0] = front.data;
  assign mic_data[1] = rear.data;
  assign mic_active  = map.valid && map.fields.ac.enable;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      for (int unsigned m = 0; m < AfcMics; m++) begin
        out_q[m] <= '0;
        mic_q[m] <= '0;
        used_estimate_q[m] <= '0;
      end
    end else begin
      out_valid_q <= mic_valid;
      for (int unsigned m = 0; m < AfcMics; m++) begin
        if (mic_valid[m]) begin
          mic_q[m] <= mic_data[m];
          used_estimate_q[m] <= estimate_q[m];
          if (mic_active) begin
            out_q[m] <= saturate_sample(AccW'(mic_data[m]) - AccW'(estimate_q[m]));
          end else begin
            out_q[m] <= mic_data[m];
          end
        end
      end
    end
  end

  assign front_out.valid = out_valid_q[0];
  assign front_out.data = out_q[0];
  assign rear_out.valid = out_valid_q[1];
  assign rear_out.data = out_q[1];

  // Sequencer
  assign product_op = (op_q != OpIdle) && (op_q != OpStart) && (op_q != OpPush)
      && (op_q != OpFinish);

  always_comb begin
    unique case (op_q)
      OpGuardPow: op_last = (idx_q == IdxW'(2 * AfcMics - 1));
      OpGuardCmp, OpGain: op_last = (idx_q == IdxW'(AfcMics - 1));
      OpStep: op_last = 1'b1;
      default: op_last = (idx_q == IdxW'(AfcTaps - 1));
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      op_q  <= OpIdle;
      idx_q <= '0;
    end else begin
      unique case (op_q)
        OpIdle: begin
          if (reference.valid) begin
            op_q <= OpStart;
          end
        end
        OpStart, OpPush: begin
          op_q  <= op_e'(op_q + 1'b1);
          idx_q <= '0;
        end
        OpFinish: begin
          op_q <= OpIdle;
        end
        default: begin
          if (advance) begin
            idx_q <= '0;
            op_q  <= op_e'(op_q + 1'b1);
          end else if (!drain && !op_last) begin
            idx_q <= idx_q + 1'b1;
          end
        end
      endcase
    end
  end

  // Reference of the sequence
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      push_sample_q <= '0;
    end else if (op_q == OpIdle && reference.valid) begin
      push_sample_q <= reference.data;
    end
  end

  // Start conditions
  assign start_now = mic_active && !active_q;
  assign swap_now  = map.valid && (!map_seen_q || (map.bank != map_bank_q));
  assign bulk_now  = (map.fields.ac.afc_bulk == '0) ? 6'd1 : map.fields.ac.afc_bulk;

  always_comb begin
    for (int unsigned m = 0; m < AfcMics; m++) begin
      new_request[m] = start_now || restart_pending_q || ac_ctrl.afc_restart
          || (swap_now && fit.path_written[m]);
      path_ok_now[m] = load_ended[m] ? load_ok[m] : path_ok_q[m];
      base_now[m] = mic_active && map.fields.ac.afc_adapt && !ac_ctrl.afc_freeze
          && !ac_ctrl.rcv_mute && path_ok_now[m] && !loading[m] && !new_request[m];
    end
  end

  assign apply = (op_q == OpStart) ? load_ended : '0;
  assign apply_ok = apply & load_ok;
  assign apply_fail = apply & ~load_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      map_seen_q <= 1'b0;
      map_bank_q <= 1'b0;
      restart_pending_q <= 1'b0;
      bulk_q <= 6'd1;
      mu_q <= '0;
      bound_q <= '0;
      hold_q <= '0;
      margin_q <= '0;
      path_ok_q <= '0;
      base_q <= '0;
    end else begin
      if (op_q == OpStart) begin
        restart_pending_q <= 1'b0;
      end else if (ac_ctrl.afc_restart) begin
        restart_pending_q <= 1'b1;
      end
      if (op_q == OpStart) begin
        active_q <= mic_active;
        map_seen_q <= map.valid;
        map_bank_q <= map.bank;
        bulk_q <= bulk_now;
        mu_q <= map.fields.ac.afc_mu;
        bound_q <= map.fields.ac.afc_tap_bound;
        hold_q <= map.fields.ac.afc_guard_hold;
        margin_q <= map.fields.ac.afc_guard_margin;
        path_ok_q <= path_ok_now;
        base_q <= base_now;
      end
    end
  end

  // Loader
  assign load_request = ((op_q == OpStart) ? new_request : '0) | guard_reset;

  blw_afc_load u_load (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .request_i  (load_request),
      .apply_i    (apply),
      .loading_o  (loading),
      .ended_o    (load_ended),
      .ok_o       (load_ok),
      .fail_o     (load_fail),
      .fail_mic_o (load_fail_mic),
      .fit_write_o(fit_write),
      .fit_mic_o  (fit_mic),
      .fit_tap_o  (fit_tap),
      .fit_value_o(fit_value),
      .fit        (fit)
  );

  // History and taps
  assign hist_offset  = RefIdxW'(bulk_q) + RefIdxW'(idx_q);
  assign tap_read_mic = (op_q == OpEst1);

  blw_afc_hist #(
      .Depth(RefDepth)
  ) u_hist (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .push_i  (op_q == OpPush),
      .data_i  (push_sample_q),
      .offset_i(hist_offset),
      .data_o  (hist_data)
  );

  blw_afc_taps #(
      .UpdateW(UpdateW)
  ) u_taps (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_mic_i    (tap_read_mic),
      .read_tap_i    (idx_q),
      .read_value_o  (tap_read),
      .update_valid_i(update_valid_q),
      .update_mic_i  (update_mic_q),
      .update_tap_i  (update_tap_q),
      .update_i      (update_value_q),
      .bound_i       (bound_q),
      .distance_hit_o(distance_hit),
      .distance_mic_o(distance_mic),
      .fit_write_i   (fit_write),
      .fit_mic_i     (fit_mic),
      .fit_tap_i     (fit_tap),
      .fit_value_i   (fit_value),
      .apply_ok_i    (apply_ok),
      .apply_fail_i  (apply_fail),
      .tap_index_i   (ac_ctrl.tap_index),
      .tap_value_o   (ac_ctrl.tap_value)
  );

  // Reciprocal of the reference energy
  blw_nlms_recip #(
      .EnergyW(EnergyW)
  ) u_recip (
      .energy_i(energy_q),
      .msb_o   (energy_msb),
      .recip_o (recip)
  );

  // Margin as a power of two
  // The exp2 runs every cycle on the margin taken at the start, and its three
  // cycles end long before the guard compare of the sequence.
  blw_exp2 u_margin_exp2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .x_i    (LogW'(margin_q[MarginFrac-1:0])),
      .valid_o(margin_valid),
      .mant_o (margin_mant),
      .shift_o(margin_shift)
  );

  // The fraction is never negative and below one, so the shift is always zero
  logic unused_margin;
  assign unused_margin = ^{margin_valid, margin_shift};

  // Operand select
  always_comb begin
    issue_a = '0;
    issue_b = '0;
    unique case (op_q)
      OpGuardPow: begin
        issue_a = idx_q[0] ? MulW'(mic_q[idx_q[1]]) : MulW'(used_estimate_q[idx_q[1]]);
        issue_b = issue_a;
      end
      OpGuardCmp: begin
        issue_a = MulW'(mic_power_q[idx_q[0]] >> GuardPowerShift);
        issue_b = MulW'(margin_mant);
      end
      OpPower: begin
        issue_a = MulW'(hist_data);
        issue_b = MulW'(hist_data);
      end
      OpStep: begin
        issue_a = MulW'(mu_q);
        issue_b = MulW'(recip);
      end
      OpGain: begin
        issue_a = MulW'(step_q);
        issue_b = MulW'(out_q[idx_q[0]]);
      end
      OpUpdate0: begin
        issue_a = MulW'(gain_q[0]);
        issue_b = MulW'(hist_data);
      end
      OpUpdate1: begin
        issue_a = MulW'(gain_q[1]);
        issue_b = MulW'(hist_data);
      end
      OpEst0, OpEst1: begin
        issue_a = MulW'(tap_read);
        issue_b = MulW'(hist_data);
      end
      default: begin
        issue_a = '0;
        issue_b = '0;
      end
    endcase
  end

  // Issue and multiply
  blw_nlms_mac #(
      .OpW (OpW),
      .IdxW(IdxW),
      .AW  (MulW),
      .BW  (MulW)
  ) u_mac (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .product_op_i(product_op),
      .op_i        (op_q),
      .idx_i       (idx_q),
      .last_i      (op_last),
      .a_i         (issue_a),
      .b_i         (issue_b),
      .drain_o     (drain),
      .advance_o   (advance),
      .prod_valid_o(prod_valid),
      .prod_op_o   (prod_op_bits),
      .prod_idx_o  (prod_idx),
      .prod_last_o (prod_last),
      .prod_o      (prod),
      .acc_start_i (acc_start),
      .acc_sum_o   (acc_sum),
      .acc_o       (acc)
  );

  assign prod_op = op_e'(prod_op_bits);

  // Only the reference energy is taken from a sum before it leaves the accumulator
  logic unused_acc_top;
  assign unused_acc_top = ^acc_sum[AccW-1:EnergyW];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gain_shift_q   <= '0;
      update_shift_q <= '0;
    end else if (op_q == OpStep && !drain) begin
      gain_shift_q   <= energy_msb >> 1;
      update_shift_q <= energy_msb - (energy_msb >> 1);
    end
  end

  // Retire
  // Sums start from their offset with the rounding half already in place, so the
  // products are their only addends.
  always_comb begin
    unique case (prod_op)
      OpPower: acc_start = AccW'(1) <<< EnergyEpsShift;
      OpEst0, OpEst1: acc_start = AccW'(1) <<< (EstFrac - 1);
      default: acc_start = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      energy_q <= EnergyW'(1) << EnergyEpsShift;
      step_q   <= '0;
      for (int unsigned m = 0; m < AfcMics; m++) begin
        gain_raw_q[m] <= '0;
        gain_q[m] <= '0;
        estimate_q[m] <= '0;
      end
    end else begin
      if (prod_valid && prod_last) begin
        unique case (prod_op)
          OpPower: energy_q <= EnergyW'(acc_sum);
          default: begin
          end
        endcase
      end
      for (int unsigned m = 0; m < AfcMics; m++) begin
        if (estimate_done_q[m]) begin
          estimate_q[m] <= saturate_sample(acc >>> EstFrac);
        end
      end
      if (prod_valid && prod_op == OpStep) begin
        step_q <= prod[StepW-1:0];
      end
      if (prod_valid && prod_op == OpGain) begin
        gain_raw_q[prod_idx[0]] <= prod >>> (gain_shift_q - 1'b1);
      end
      for (int unsigned m = 0; m < AfcMics; m++) begin
        gain_q[m] <=
            saturate_sample(AccW'(gain_raw_q[m] >>> 1) + AccW'($signed({1'b0, gain_raw_q[m][0]})));
      end
    end
  end

  // An estimate saturates in the cycle after its last product, which is still inside
  // the sequence for both microphones, to keep the accumulator off the saturation path.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      estimate_done_q <= '0;
    end else begin
      estimate_done_q[0] <= prod_valid && prod_last && (prod_op == OpEst0);
      estimate_done_q[1] <= prod_valid && prod_last && (prod_op == OpEst1);
    end
  end

  // Tap updates leave the multiplier pre-shifted for the rounding carry
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
      update_mic_q   <= 1'b0;
      update_tap_q   <= '0;
      update_value_q <= '0;
    end else begin
      update_valid_q <= prod_valid
          && ((prod_op == OpUpdate0 && update_q[0]) || (prod_op == OpUpdate1 && update_q[1]));
      update_mic_q <= (prod_op == OpUpdate1);
      update_tap_q <= prod_idx;
      update_value_q <= UpdateW'(prod >>> (update_shift_q - 1'b1));
    end
  end

  // Power guard
  assign compare_mic = prod_idx[0];
  assign power_hit = (GuardW'(estimate_power_q[compare_mic] >> GuardPowerShift) << MarginMantFrac)
      > (GuardW'(prod) << margin_q[15:MarginFrac]);
  assign power_fire = base_q[compare_mic] && power_hit && (hold_q != '0)
      && (run_q[compare_mic] + 1'b1 >= hold_q);

  always_comb begin
    power_reset = '0;
    if (prod_valid && prod_op == OpGuardCmp && power_fire) begin
      power_reset[compare_mic] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned m = 0; m < AfcMics; m++) begin
        estimate_power_q[m] <= '0;
        mic_power_q[m] <= '0;
        run_q[m] <= '0;
      end
    end else if (prod_valid && prod_op == OpGuardPow) begin
      if (prod_idx[0]) begin
        mic_power_q[prod_idx[1]] <= mic_power_q[prod_idx[1]]
            - (mic_power_q[prod_idx[1]] >> PowerShift) + PowerW'(prod >>> PowerInShift);
      end else begin
        estimate_power_q[prod_idx[1]] <= estimate_power_q[prod_idx[1]]
            - (estimate_power_q[prod_idx[1]] >> PowerShift) + PowerW'(prod >>> PowerInShift);
      end
    end else if (prod_valid && prod_op == OpGuardCmp) begin
      if (power_fire || !base_q[compare_mic] || !power_hit) begin
        run_q[compare_mic] <= '0;
      end else if (run_q[compare_mic] != '1) begin
        run_q[compare_mic] <= run_q[compare_mic] + 1'b1;
      end
      if (power_fire || !base_q[compare_mic]) begin
        estimate_power_q[compare_mic] <= mic_power_q[compare_mic];
      end
    end
  end

  // Tap-distance guard, mic 0 decided at the push and mic 1 at the finish
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      distance_q <= '0;
      update_q   <= '0;
      adapting_q <= '0;
    end else begin
      if (op_q == OpStart) begin
        distance_q <= '0;
        update_q   <= base_now;
      end else begin
        if (distance_hit) begin
          distance_q[distance_mic] <= 1'b1;
        end
        update_q <= update_q & ~power_reset_q;
      end
      if (op_q == OpPush) begin
        adapting_q <= update_q;
      end
    end
  end

  assign tap_reset[0] = (op_q == OpPush) && update_q[0] && distance_q[0];
  assign tap_reset[1] = (op_q == OpFinish) && update_q[1] && distance_q[1];

  // Guard resets leave a register before they reach the loader and the event port, to
  // keep the wide power compare off those paths. Updates start long after.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      power_reset_q <= '0;
      tap_reset_q   <= '0;
    end else begin
      power_reset_q <= power_reset;
      tap_reset_q   <= tap_reset;
    end
  end

  assign guard_reset = power_reset_q | tap_reset_q;

  // Events and status
  blw_afc_events u_events (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .blk_rst_ni   (blk_rst_ni),
      .fault_i      (load_fail),
      .fault_mic_i  (load_fail_mic),
      .guard_i      (guard_reset),
      .guard_power_i(power_reset_q != '0),
      .restart_i    (apply_ok),
      .events       (events)
  );

  assign ac_ctrl.adapting = adapting_q;
  assign ac_ctrl.fault_path = load_fail;
  assign ac_ctrl.guard_reset = (guard_reset != '0);

  // Only the sample tick's stream timing matters here, the strobes are unused
  logic unused_tick;
  assign unused_tick = ^{tick.pdm_clk, tick.pdm_fall_en, tick.pdm_rise_en, tick.slot_tick,
      tick.slot_phase, tick.chip_en, tick.bit_en, tick.bt_sample_en, tick.compute_tick,
      tick.playout_tick, tick.slot_count, tick.frame_count};

endmodule
