// Two-microphone differential beamformer on one serial multiplier. Each sample runs
// a fixed micro-sequence: forward cardioid, backward cardioid, NLMS filter output,
// window energy, normalized tap update and the divergence guard. The mode comes
// from the map unless the health monitor excludes a microphone, in which case we
// pass the other one (or silence) and hold the NLMS taps at zero. Each retire step
// is one wide add: sums start from the rounded offset and add negated products,
// and a tap update takes its shifted step one cycle before it is added.

module blw_beamformer
  import blw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic blk_rst_ni,
    blw_tick_if.dst tick,
    blw_map_if.unit map,
    blw_sample_if.rx front,
    blw_sample_if.rx rear,
    input logic [1:0] mic_excluded_i,
    blw_sample_if.tx out,
    blw_event_if.src events
);

  // Energy, gain and power scales follow the sample width, so the step and the
  // guard act as they did on 18-bit samples of the same signal level
  localparam int unsigned ExtraBits = SampleW - 18;
  localparam int unsigned MulAW = 26;
  localparam int unsigned MulBW = SampleW;
  localparam int unsigned ProdW = MulAW + MulBW;
  localparam int unsigned AccW = ProdW + 6;
  localparam int unsigned NlmsTapW = 24;
  localparam int unsigned TapFrac = 22;
  localparam int unsigned FirFrac = 15;
  localparam int unsigned EnergyW = 2 * SampleW + 4;
  localparam logic [EnergyW-1:0] EnergyEps = EnergyW'(1) << (16 + 2 * ExtraBits);
  localparam int unsigned EnergyMsbW = $clog2(EnergyW);
  localparam int unsigned GainShift = 16 + ExtraBits;
  localparam int unsigned UpdateBias = FirFrac + ExtraBits;
  localparam int unsigned PowerW = 25 + ExtraBits;
  localparam int unsigned PowerShift = 6;
  localparam int unsigned PowerInShift = 16 + ExtraBits;
  localparam int unsigned MarginFrac = 12;
  localparam int unsigned MarginMantW = 16;
  localparam int unsigned MarginMantFrac = 15;
  localparam int unsigned BoundShift = TapFrac - 15;
  localparam int unsigned CountW = 16;
  localparam int unsigned GuardW = ProdW + 16;
  localparam int unsigned IdxW = $clog2(BfFirTaps);
  localparam int unsigned OpW = 4;

  typedef enum logic [OpW-1:0] {
    OpIdle,
    OpFwd,
    OpBwd,
    OpFilter,
    OpEnergy,
    OpStep,
    OpGain,
    OpUpdate,
    OpOutPower,
    OpFwdPower,
    OpGuard,
    OpFinish
  } op_e;

  typedef logic signed [SampleW-1:0] sample_t;
  typedef logic signed [NlmsTapW-1:0] tap_t;

  op_e op_q;
  logic [IdxW-1:0] idx_q;

  sample_t front_hist_q[BfFirTaps];
  sample_t rear_hist_q[BfFirTaps];
  sample_t bwd_hist_q[BfFirTaps];
  tap_t taps_q[NlmsTaps];
  bf_mode_e mode_q;
  logic [1:0] excluded_q;

  sample_t fwd_q;
  sample_t filtered_q;
  logic [EnergyW-1:0] energy_q;
  logic [EnergyMsbW-1:0] update_shift_q;
  logic [MulAW-1:0] step_q;
  logic signed [MulAW-1:0] gain_q;
  logic [PowerW-1:0] out_power_q;
  logic [PowerW-1:0] fwd_power_q;
  logic guard_hit_q;
  logic [MarginMantW-1:0] margin_mant;
  logic margin_valid;
  logic signed [LogW-LogFrac-1:0] margin_shift;
  logic [CountW-1:0] div_run_q;

  logic product_op;
  logic drain;
  logic advance;
  logic [OpW-1:0] prod_op_bits;
  logic prod_valid;
  op_e prod_op;
  logic [IdxW-1:0] prod_idx;
  logic prod_last;
  logic signed [ProdW-1:0] prod;

  logic out_valid_q;
  sample_t out_q;
  logic both_out_q;
  logic reset_pending;
  logic [EventArgW-1:0] reset_arg;
  logic both_pending;
  logic both_raise;
  logic evt_valid_q;
  event_t evt_q;

  bf_mode_e mode_now;
  logic adaptive;
  logic op_last;
  logic signed [MulAW-1:0] issue_a;
  logic signed [MulBW-1:0] issue_b;
  logic signed [AccW-1:0] acc_start;
  logic signed [AccW-1:0] acc_sum;
  logic signed [AccW-1:0] acc;
  logic [EnergyMsbW-1:0] energy_msb;
  logic [NlmsRecipW-1:0] recip;
  logic signed [ProdW-1:0] update_scaled;
  logic update_valid_q;
  logic [IdxW-1:0] update_idx_q;
  logic signed [ProdW-1:0] update_q;
  logic signed [ProdW-1:0] update_round;
  logic signed [ProdW-1:0] update_sum;
  logic [BfFirTaps-1:0] over_bound;
  logic divergence;
  logic tap_diverged;
  logic signed [NlmsTapW:0] tap_limit;
  logic power_diverged;
  logic taps_clear;
  sample_t omni_sample;
  sample_t result;

  function automatic logic signed [AccW-1:0] round_shift(input logic signed [AccW-1:0] value,
                                                         input int unsigned shift);
    return (value + (AccW'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic sample_t saturate_sample(input logic signed [AccW-1:0] value);
    if (value > AccW'(2 ** (SampleW - 1) - 1)) begin
      return {1'b0, {(SampleW - 1) {1'b1}}};
    end else if (value < -AccW'(2 ** (SampleW - 1))) begin
      return {1'b1, {(SampleW - 1) {1'b0}}};
    end
    return value[SampleW-1:0];
  endfunction

  function automatic tap_t saturate_tap(input logic signed [ProdW-1:0] value);
    if (value > ProdW'(2 ** (NlmsTapW - 1) - 1)) begin
      return {1'b0, {(NlmsTapW - 1) {1'b1}}};
    end else if (value < -ProdW'(2 ** (NlmsTapW - 1))) begin
      return {1'b1, {(NlmsTapW - 1) {1'b0}}};
    end
    return value[NlmsTapW-1:0];
  endfunction

  // Effective mode
  always_comb begin
    if (mic_excluded_i != 2'b00) begin
      mode_now = BfOmni;
    end else if (map.fields.bf_mode == BfFixed || map.fields.bf_mode == BfAdaptive) begin
      mode_now = map.fields.bf_mode;
    end else begin
      mode_now = BfOmni;
    end
  end

  assign adaptive = (mode_q == BfAdaptive);

  // Sequencer
  assign op_last = (op_q == OpFwd || op_q == OpBwd || op_q == OpFilter || op_q == OpEnergy
      || op_q == OpUpdate) ? (idx_q == IdxW'(BfFirTaps - 1)) : 1'b1;

  assign product_op = (op_q != OpIdle) && (op_q != OpFinish);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      op_q  <= OpIdle;
      idx_q <= '0;
    end else if (op_q == OpIdle) begin
      if (front.valid) begin
        op_q  <= OpFwd;
        idx_q <= '0;
      end
    end else if (op_q == OpFinish) begin
      op_q <= OpIdle;
    end else if (advance) begin
      idx_q <= '0;
      op_q  <= op_e'(op_q + 1'b1);
    end else if (!drain && !op_last) begin
      idx_q <= idx_q + 1'b1;
    end
  end

  // Histories and mode, taken with the sample
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q <= BfOmni;
      excluded_q <= '0;
      for (int unsigned k = 0; k < BfFirTaps; k++) begin
        front_hist_q[k] <= '0;
        rear_hist_q[k]  <= '0;
      end
    end else if (op_q == OpIdle && front.valid) begin
      mode_q <= mode_now;
      excluded_q <= mic_excluded_i;
      front_hist_q[0] <= front.data;
      rear_hist_q[0] <= rear.data;
      for (int unsigned k = 1; k < BfFirTaps; k++) begin
        front_hist_q[k] <= front_hist_q[k-1];
        rear_hist_q[k]  <= rear_hist_q[k-1];
      end
    end
  end

  // Reciprocal of the window energy
  blw_nlms_recip #(
      .EnergyW(EnergyW)
  ) u_recip (
      .energy_i(energy_q),
      .msb_o   (energy_msb),
      .recip_o (recip)
  );

  // Operand select
  always_comb begin
    issue_a = '0;
    issue_b = '0;
    unique case (op_q)
      OpFwd: begin
        issue_a = -MulAW'($signed(map.fields.bf_fir[idx_q]));
        issue_b = rear_hist_q[idx_q];
      end
      OpBwd: begin
        issue_a = -MulAW'($signed(map.fields.bf_fir[idx_q]));
        issue_b = front_hist_q[idx_q];
      end
      OpFilter: begin
        issue_a = -MulAW'(taps_q[idx_q]);
        issue_b = bwd_hist_q[idx_q];
      end
      OpEnergy: begin
        issue_a = MulAW'(bwd_hist_q[idx_q]);
        issue_b = bwd_hist_q[idx_q];
      end
      OpStep: begin
        issue_a = MulAW'(recip);
        issue_b = MulBW'(map.fields.bf_mu);
      end
      OpGain: begin
        issue_a = step_q;
        issue_b = filtered_q;
      end
      OpUpdate: begin
        issue_a = gain_q;
        issue_b = bwd_hist_q[idx_q];
      end
      OpOutPower: begin
        issue_a = MulAW'(filtered_q);
        issue_b = filtered_q;
      end
      OpFwdPower: begin
        issue_a = MulAW'(fwd_q);
        issue_b = fwd_q;
      end
      OpGuard: begin
        issue_a = MulAW'(fwd_power_q >> PowerShift);
        issue_b = MulBW'(margin_mant);
      end
      default: begin
        issue_a = '0;
        issue_b = '0;
      end
    endcase
  end

  // Margin as a power of two
  // The fraction of bf_div_margin goes through the shared exp2 every cycle. The
  // map view changes only at a compute tick, long after the guard step of the
  // sample, so the three-cycle latency never mixes two maps.
  blw_exp2 u_margin_exp2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .x_i    (LogW'(map.fields.bf_div_margin[MarginFrac-1:0])),
      .valid_o(margin_valid),
      .mant_o (margin_mant),
      .shift_o(margin_shift)
  );

  // The fraction is never negative and below one, so the shift is always zero
  logic unused_margin;
  assign unused_margin = ^{margin_valid, margin_shift};

  // Issue and multiply
  blw_nlms_mac #(
      .OpW (OpW),
      .IdxW(IdxW),
      .AW  (MulAW),
      .BW  (MulBW)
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

  // Every sum is taken as it completes, so the accumulator itself is never read
  logic unused_acc;
  assign unused_acc = ^acc;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      update_shift_q <= '0;
    end else if (op_q == OpStep && !drain) begin
      update_shift_q <= energy_msb - EnergyMsbW'(UpdateBias);
    end
  end

  // Retire
  // A sum starts from its own offset with the rounding half already set, so the
  // products, negated at issue, are its only addends.
  always_comb begin
    unique case (prod_op)
      OpFwd:    acc_start = AccW'($signed({front_hist_q[0], 1'b1, (FirFrac - 1)'(0)}));
      OpBwd:    acc_start = AccW'($signed({rear_hist_q[0], 1'b1, (FirFrac - 1)'(0)}));
      OpFilter: acc_start = AccW'($signed({fwd_q, 1'b1, (TapFrac - 1)'(0)}));
      OpEnergy: acc_start = AccW'($signed({1'b0, EnergyEps}));
      default:  acc_start = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fwd_q <= '0;
      filtered_q <= '0;
      energy_q <= '0;
      step_q <= '0;
      gain_q <= '0;
      out_power_q <= '0;
      fwd_power_q <= '0;
      guard_hit_q <= 1'b0;
      for (int unsigned k = 0; k < BfFirTaps; k++) begin
        bwd_hist_q[k] <= '0;
      end
    end else begin
      if (prod_valid && prod_last) begin
        unique case (prod_op)
          OpFwd: begin
            fwd_q <= saturate_sample(acc_sum >>> FirFrac);
          end
          OpBwd: begin
            bwd_hist_q[0] <= saturate_sample(acc_sum >>> FirFrac);
            for (int unsigned k = 1; k < BfFirTaps; k++) begin
              bwd_hist_q[k] <= bwd_hist_q[k-1];
            end
          end
          OpFilter: begin
            filtered_q <= saturate_sample(acc_sum >>> TapFrac);
          end
          OpEnergy: begin
            energy_q <= EnergyW'(acc_sum);
          end
          OpStep: begin
            step_q <= prod[MulAW-1:0];
          end
          OpGain: begin
            gain_q <= MulAW'(round_shift(AccW'(prod), GainShift));
          end
          OpOutPower: begin
            out_power_q <= out_power_q - (out_power_q >> PowerShift)
                + PowerW'(prod >>> PowerInShift);
          end
          OpFwdPower: begin
            fwd_power_q <= fwd_power_q - (fwd_power_q >> PowerShift)
                + PowerW'(prod >>> PowerInShift);
          end
          OpGuard: begin
            guard_hit_q <= (GuardW'(out_power_q >> PowerShift) << MarginMantFrac)
                > (GuardW'(prod) << map.fields.bf_div_margin[CoefW-1:MarginFrac]);
          end
          default: begin
          end
        endcase
      end

      // The output estimate restarts from the forward one with the taps. Left
      // alone it would keep the diverged level for about a hundred samples and
      // fire the guard again at every hold time although the cleared taps behave.
      // Zeroing both instead would let the first few samples decide the guard.
      if (taps_clear) begin
        out_power_q <= fwd_power_q;
      end
    end
  end

  // Tap update, bound and divergence
  // Rounding half up by 2^s equals shifting by s - 1 and then adding the lowest
  // remaining bit to the value shifted once more, which rides on the tap adder as
  // its carry in.
  assign update_scaled = prod >>> (update_shift_q - 1'b1);
  assign update_round = ProdW'($signed({1'b0, update_q[0]}));
  assign update_sum = ProdW'(taps_q[update_idx_q]) + (update_q >>> 1) + update_round;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
      update_idx_q <= '0;
      update_q <= '0;
    end else begin
      update_valid_q <= prod_valid && (prod_op == OpUpdate) && adaptive;
      update_idx_q <= prod_idx;
      update_q <= update_scaled;
    end
  end

  assign tap_limit = {2'b00, map.fields.bf_tap_bound, {BoundShift{1'b0}}};

  always_comb begin
    for (int unsigned k = 0; k < NlmsTaps; k++) begin
      over_bound[k] = ((NlmsTapW + 1)'(taps_q[k]) > tap_limit)
          || ((NlmsTapW + 1)'(taps_q[k]) < -tap_limit);
    end
  end

  assign tap_diverged = (map.fields.bf_tap_bound != '0) && (over_bound != '0);
  assign power_diverged = adaptive && guard_hit_q && (map.fields.bf_div_hold != '0)
      && (div_run_q + 1'b1 >= map.fields.bf_div_hold);
  assign divergence = adaptive && (tap_diverged || power_diverged);
  assign taps_clear = (op_q == OpFinish) && (!adaptive || divergence);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      div_run_q <= '0;
      for (int unsigned k = 0; k < NlmsTaps; k++) begin
        taps_q[k] <= '0;
      end
    end else begin
      if (update_valid_q) begin
        taps_q[update_idx_q] <= saturate_tap(update_sum);
      end
      if (taps_clear) begin
        for (int unsigned k = 0; k < NlmsTaps; k++) begin
          taps_q[k] <= '0;
        end
      end
      if (op_q == OpFinish) begin
        if (!adaptive || divergence || !guard_hit_q) begin
          div_run_q <= '0;
        end else if (div_run_q != '1) begin
          div_run_q <= div_run_q + 1'b1;
        end
      end
    end
  end

  // Output
  always_comb begin
    unique case (excluded_q)
      2'b01:   omni_sample = rear_hist_q[0];
      2'b11:   omni_sample = '0;
      default: omni_sample = front_hist_q[0];
    endcase
    unique case (mode_q)
      BfFixed:    result = fwd_q;
      BfAdaptive: result = filtered_q;
      default:    result = omni_sample;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else begin
      out_valid_q <= (op_q == OpFinish);
      if (op_q == OpFinish) begin
        out_q <= result;
      end
    end
  end

  assign out.valid = out_valid_q;
  assign out.data  = out_q;

  // Events
  logic reset_raise;
  logic reset_move;
  logic reset_lost;
  logic both_move;
  logic both_lost;
  logic unused_both_arg;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      both_out_q <= 1'b0;
    end else if (op_q == OpFinish) begin
      both_out_q <= (excluded_q == 2'b11);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q <= '{code: EvBfReset, arg: '0};
    end else begin
      if (evt_valid_q && events.ready) begin
        evt_valid_q <= 1'b0;
      end else if (both_move) begin
        evt_valid_q <= 1'b1;
        evt_q <= '{code: EvMicsBothOut, arg: '0};
      end else if (reset_move) begin
        evt_valid_q <= 1'b1;
        evt_q <= '{code: EvBfReset, arg: reset_arg};
      end
    end
  end

  // Pending events leave only outside OpFinish, so one that waits there is still
  // pending when the next of its kind arrives.
  assign both_raise  = rst_ni && (op_q == OpFinish) && (excluded_q == 2'b11) && !both_out_q;
  assign reset_raise = rst_ni && (op_q == OpFinish) && divergence;
  assign both_move   = !evt_valid_q && (op_q != OpFinish) && both_pending;
  assign reset_move  = !evt_valid_q && (op_q != OpFinish) && !both_pending && reset_pending;

  blw_event_hold #(
      .ArgW  (1),
      .CountW(1)
  ) u_both_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(both_raise),
      .arg_i        (1'b0),
      .take_i       (both_move),
      .held_o       (both_pending),
      .arg_o        (unused_both_arg),
      .lost_o       (both_lost)
  );

  blw_event_hold #(
      .ArgW  (EventArgW),
      .CountW(1)
  ) u_reset_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(reset_raise),
      .arg_i        (EventArgW'({power_diverged, tap_diverged})),
      .take_i       (reset_move),
      .held_o       (reset_pending),
      .arg_o        (reset_arg),
      .lost_o       (reset_lost)
  );

  assign events.valid = evt_valid_q;
  assign events.evt   = evt_q;
  assign events.lost  = EventLostW'(both_lost) + EventLostW'(reset_lost);

endmodule
