// Map checker, started by a commit and run once over the staging bank.
// We feed words 0..126 through the CRC-32 and compare with word 127, then walk the
// channels, the loudness table and the electrodes a couple of cycles per item, and
// finish with the charge search per electrode. The acoustic rules are judged with the
// global ones, so they add no cycle. Every rule remembers the index of its
// first failure, and the highest-priority failing rule is reported at the end.

module blw_map_checker
  import blw_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  map_image_t         image_i,
    output logic               busy_o,
    output logic               done_o,
    output logic               accepted_o,
    output reject_e            reason_o,
    output logic         [7:0] index_o,
    output logic               electric_accepted_o,
    output map_derived_t       derived_o
);

  localparam int unsigned SlotRate = 24000;
  localparam int unsigned DivLcm = 8;
  localparam int unsigned DivShiftMax = 3;

  // Widths of the rule arithmetic, each wide enough for its largest operands
  localparam int unsigned CrcW = 32;
  localparam int unsigned IndexW = 8;
  localparam int unsigned WindowFieldW = 16;
  localparam int unsigned WindowProductW = 2 * WindowFieldW;
  localparam int unsigned WindowSumW = WindowProductW + 1;
  localparam int unsigned RateFieldW = 16;
  localparam int unsigned RateFrameW = RateFieldW + FrameSlotsW;
  localparam int unsigned ScaledRateW = RateFrameW + DivShiftMax;
  localparam int unsigned PeriodW = FrameSlotsW + DivShiftMax;
  localparam int unsigned IntervalW = PeriodW + 1;
  localparam int unsigned PhaseFieldW = 8;
  localparam int unsigned NrSlopeW = 9;
  localparam int unsigned PulseChipsW = PhaseFieldW + 2;
  localparam int unsigned AggSumW = 24;
  localparam int unsigned SlopeLeftW = LevelW + LoudPointW;
  localparam int unsigned SlopeRightW = 32;

  localparam logic [WindowSumW-1:0] WindowOne = WindowSumW'(1) << 28;
  localparam int unsigned MaxPulseChips = LinkChipsPerSlot;
  localparam int unsigned ItemW = MapAddrW;
  localparam int unsigned BitW = 3;
  localparam int unsigned FloorW = CurrentW + 8;
  localparam logic [CurrentW-1:0] LevelZeroCurrent = blw_current_pkg::blw_current('0);
  // An ack can take 31 slots with a full reply queue in the implant
  localparam logic [7:0] CmdTimeoutMin = 8'd32;

  // 20 log10(2) is taken as 3083 / 512, just above the true value, so a map exactly at
  // the bound passes. The factor 4 * 512 on the left comes from the table and window scaling.
  localparam int unsigned DbPerOctaveNum = 3083;
  localparam int unsigned SlopeLeftShift = 11;
  localparam logic [SlopeRightW-1:0] SlopeRightScale =
      SlopeRightW'(SlopeBoundStepsPerDb * DbPerOctaveNum);
  localparam int unsigned SlopeScaledW = SlopeLeftW + SlopeLeftShift + 1;

  typedef enum logic [3:0] {
    StIdle,
    StCrcFeed,
    StCrcWait,
    StCrcCheck,
    StScalar,
    StGlobal,
    StGlobalCheck,
    StChan,
    StAgg,
    StTable,
    StElec,
    StCharge,
    StDone
  } state_e;

  // Rules in reporting priority
  localparam int unsigned RuleCrc = 0;
  localparam int unsigned RuleChanCount = 1;
  localparam int unsigned RuleElectrode = 2;
  localparam int unsigned RuleNRange = 3;
  localparam int unsigned RuleOrder = 4;
  localparam int unsigned RuleDivPhase = 5;
  localparam int unsigned RuleFrameLen = 6;
  localparam int unsigned RulePulseWidth = 7;
  localparam int unsigned RuleElecRate = 8;
  localparam int unsigned RuleInterval = 9;
  localparam int unsigned RuleAggRate = 10;
  localparam int unsigned RuleWindow = 11;
  localparam int unsigned RuleNrSlope = 12;
  localparam int unsigned RuleLoudTable = 13;
  localparam int unsigned RuleTAboveC = 14;
  localparam int unsigned RuleSlope = 15;
  localparam int unsigned RuleChargeFloor = 16;
  localparam int unsigned RuleCmdTimeout = 17;
  localparam int unsigned RuleAcMpo = 18;
  localparam int unsigned RuleAcGain = 19;
  localparam int unsigned RuleAcDelay = 20;
  localparam int unsigned RuleAcXover = 21;
  localparam int unsigned NumRules = 22;
  localparam int unsigned NumElectricRules = RuleAcMpo;

  localparam reject_e RuleReason[NumRules] = '{
      RejCrc,
      RejChanCount,
      RejElectrode,
      RejNRange,
      RejOrder,
      RejDivPhase,
      RejFrameLen,
      RejPulseWidth,
      RejElecRate,
      RejInterval,
      RejAggRate,
      RejWindow,
      RejNrSlope,
      RejLoudTable,
      RejTAboveC,
      RejSlope,
      RejChargeFloor,
      RejCmdTimeout,
      RejAcMpo,
      RejAcGain,
      RejAcDelay,
      RejAcXover
  };

  state_e state_q, state_d;
  logic [ItemW-1:0] item_q, item_d;
  logic sub_q, sub_d;
  logic [BitW-1:0] bit_q, bit_d;

  // Only part of the decoded map is checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  map_fields_t fields;
  /* verilator lint_on UNUSEDSIGNAL */
  assign fields = blw_map_decode(image_i);

  // CRC engine
  logic crc_clear;
  logic crc_en;
  logic [CrcW-1:0] crc_data;
  logic [CrcW-1:0] crc_value;

  blw_crc32 #(
      .DataW(32)
  ) u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(crc_clear),
      .en_i   (crc_en),
      .data_i (crc_data),
      .crc_o  (crc_value)
  );

  assign crc_clear = (state_q == StIdle) && start_i;
  assign crc_en = (state_q == StCrcFeed);
  assign crc_data = image_i[item_q[MapAddrW-1:0]];

  // Acoustic rules, already gated by ac.enable
  localparam int unsigned BandW = $clog2(AcBands);

  logic ac_mpo_bad;
  logic ac_gain_bad;
  logic [BandW-1:0] ac_gain_band;
  logic ac_delay_bad;
  logic ac_xover_bad;

  blw_map_ac_rules u_ac_rules (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ac_i       (fields.ac),
      .mpo_bad_o  (ac_mpo_bad),
      .gain_bad_o (ac_gain_bad),
      .gain_band_o(ac_gain_band),
      .delay_bad_o(ac_delay_bad),
      .xover_bad_o(ac_xover_bad)
  );

  // Scalars
  logic [ChanW:0] chan_count_q;
  logic [FrameSlotsW-1:0] pulses_q;
  logic [WindowProductW-1:0] window_product_q;
  logic [RateFrameW-1:0] agg_frame_q;
  logic [RateFrameW-1:0] pulse_rate_q;
  logic [ChanW:0] enabled_count;

  always_comb begin
    enabled_count = '0;
    for (int c = 0; c < NumChannels; c++) begin
      enabled_count = enabled_count + (ChanW + 1)'(fields.chan[c].enable);
    end
  end

  // Channel loop
  /* verilator lint_off UNUSEDSIGNAL */
  map_chan_t chan_q;
  map_elec_t chan_elec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic chan_elec_known_q;
  logic chan_elec_known;
  map_elec_t chan_elec;
  map_chan_t item_chan;
  /* verilator lint_off UNUSEDSIGNAL */
  map_elec_t item_elec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RateFrameW-1:0] rate_frame_q;
  logic [PeriodW-1:0] period_q;
  logic [NumElectrodes-1:0] elec_used_q;
  logic [NumChannels-1:0] order_used_q;
  logic [AggSumW-1:0] agg_sum_q;
  logic [NumChannels-1:0][ChanW-1:0] order_chan_q;

  // Loudness table
  logic [LoudPointW-1:0] prev_point_q;
  logic [LoudPointW-1:0] max_step_q;
  logic [LoudPointW-1:0] point;
  logic used_electrode;
  logic used_order;

  // Electrode loop
  logic [LevelW-1:0] level_span;
  logic [LevelW-1:0] elec_t_q;
  logic [LevelW-1:0] elec_c_q;
  logic elec_enable_q;
  logic elec_used_item;
  logic elec_used_item_q;
  logic [ChargeW-1:0] elec_charge_q;
  logic [FloorW-1:0] floor_charge_q;
  logic [SlopeLeftW-1:0] slope_left_q;
  logic [SlopeRightW-1:0] slope_right_q;

  // Charge search
  logic [LevelW-1:0] level_q;
  logic [LevelW-1:0] try_level;
  logic [CurrentW-1:0] current_q;
  logic [CurrentW+7:0] charge;
  logic [LevelW-1:0] level_next;
  logic [NumElectrodes-1:0][LevelW-1:0] charge_level_q;

  // Rule results
  logic [NumRules-1:0] fail_q;
  logic [NumRules-1:0][IndexW-1:0] fail_index_q;
  logic [NumRules-1:0] bad;
  logic [IndexW-1:0] bad_index;

  logic accepted_q;
  logic electric_accepted_q;
  reject_e reason_q;
  logic [IndexW-1:0] index_q;
  logic done_q;

  logic [WindowSumW-1:0] window_high;
  logic [WindowSumW-1:0] window_low;
  logic [PulseChipsW-1:0] pulse_chips;
  logic [ScaledRateW-1:0] rate_scaled;
  logic [IntervalW-1:0] interval_left;
  logic [IntervalW-1:0] interval_right;
  logic [SlopeScaledW-1:0] slope_left_scaled;

  always_comb begin
    point = '0;
    used_electrode = 1'b0;
    used_order = 1'b0;
    for (int i = 0; i < LoudPoints; i++) begin
      if (item_q == ItemW'(i)) point = fields.loud_tab[i];
    end
    for (int i = 0; i < NumChannels; i++) begin
      if (chan_q.electrode == ElecW'(i)) used_electrode = elec_used_q[i];
      if (chan_q.order == ChanW'(i)) used_order = order_used_q[i];
    end
  end
  // Item selects, zero past the last channel or electrode
  always_comb begin
    item_chan = '0;
    item_elec = '0;
    chan_elec = '0;
    elec_used_item = 1'b0;
    for (int i = 0; i < NumChannels; i++) begin
      if (item_q == ItemW'(i)) item_chan = fields.chan[i];
    end
    for (int i = 0; i < NumElectrodes; i++) begin
      if (item_q == ItemW'(i)) item_elec = fields.elec[i];
      if (item_q == ItemW'(i)) elec_used_item = elec_used_q[i];
      if (item_chan.electrode == ElecW'(i)) chan_elec = fields.elec[i];
    end
  end

  assign chan_elec_known = item_chan.electrode < ElecW'(NumElectrodes);
  assign level_span = item_elec.c_level - item_elec.t_level;
  assign try_level = level_q | (LevelW'(1) << bit_q);
  assign charge = current_q * fields.phase_width;
  assign level_next = (ChargeW'(charge) <= item_elec.charge_limit) ? try_level : level_q;
  assign window_high = WindowOne + WindowSumW'(fields.win_width);
  assign window_low = WindowSumW'(window_product_q) + WindowSumW'(fields.win_width);
  assign pulse_chips = PulseChipsW'(fields.phase_width) * PulseChipsW'(2) +
      PulseChipsW'(fields.phase_gap) + PulseChipsW'(GuardChips);
  assign rate_scaled = ScaledRateW'(rate_frame_q) << chan_q.div_code;
  assign slope_left_scaled = SlopeScaledW'(slope_left_q) << SlopeLeftShift;

  always_comb begin
    if (fields.strategy == StratCis) begin
      interval_left  = IntervalW'(period_q);
      interval_right = IntervalW'(fields.min_interval);
    end else begin
      interval_left  = IntervalW'(period_q) + IntervalW'(1);
      interval_right = IntervalW'(fields.min_interval) + IntervalW'(pulses_q);
    end
  end

  // Rule evaluation
  always_comb begin
    bad = '0;
    bad_index = IndexW'(item_q);
    case (state_q)
      StCrcCheck: begin
        bad[RuleCrc] = (crc_value != image_i[MapWCrc]);
        bad_index = '0;
      end
      StGlobalCheck: begin
        bad_index = '0;
        bad[RuleChanCount] = (chan_count_q < (ChanW + 1)'(ChanCountMin)) ||
            (chan_count_q > (ChanW + 1)'(NumChannels));
        bad[RuleNRange] = (fields.strategy == StratNofM) &&
            ((fields.n_select == '0) || ((ChanW + 1)'(fields.n_select) > chan_count_q));
        bad[RuleFrameLen] = (fields.frame_slots < FrameSlotsW'(FrameSlotsMin)) ||
            (fields.frame_slots > FrameSlotsW'(FrameSlotsMax)) ||
            (fields.frame_slots < pulses_q);
        bad[RulePulseWidth] = pulse_chips > PulseChipsW'(MaxPulseChips);
        bad[RuleWindow] = (fields.win_width < WindowFieldW'(WinWidthMin)) ||
            (WindowSumW'(window_product_q) > window_high) || (window_low < WindowOne);
        bad[RuleNrSlope] = fields.nr_slope > NrSlopeW'(NrSlopeMax);
        bad[RuleAggRate] = (fields.strategy == StratNofM) && (pulse_rate_q > agg_frame_q);
        bad[RuleCmdTimeout] = fields.cmd_timeout < CmdTimeoutMin;
        bad[RuleAcMpo] = ac_mpo_bad;
        bad[RuleAcGain] = ac_gain_bad;
        bad[RuleAcDelay] = ac_delay_bad;
        bad[RuleAcXover] = ac_xover_bad;
      end
      StChan: begin
        if (sub_q && chan_q.enable) begin
          bad[RuleElectrode] = !chan_elec_known_q || !chan_elec_q.enable || used_electrode;
          bad[RuleOrder] = ((ChanW + 1)'(chan_q.order) >= chan_count_q) || used_order;
          bad[RuleDivPhase] = (chan_q.div_phase >> chan_q.div_code) != '0;
          bad[RuleElecRate] = rate_scaled < ScaledRateW'(SlotRate);
          bad[RuleInterval] = interval_left < interval_right;
        end
      end
      StAgg: begin
        bad_index = '0;
        bad[RuleAggRate] = (fields.strategy == StratCis) &&
            (ScaledRateW'(agg_sum_q) > (ScaledRateW'(agg_frame_q) * ScaledRateW'(DivLcm)));
      end
      StTable: begin
        bad[RuleLoudTable] = (point > LoudPointW'(LoudOne)) ||
            ((item_q != '0) && (point < prev_point_q));
      end
      StElec: begin
        if (sub_q && elec_enable_q) begin
          bad[RuleTAboveC] = elec_t_q > elec_c_q;
          bad[RuleSlope] = (elec_t_q <= elec_c_q) &&
              (slope_left_scaled > SlopeScaledW'(slope_right_q));
          bad[RuleChargeFloor] = elec_used_item_q && (elec_charge_q < ChargeW'(floor_charge_q));
        end
      end
      default: ;
    endcase
  end

  // Sequencing
  always_comb begin
    state_d = state_q;
    item_d  = item_q;
    sub_d   = sub_q;
    bit_d   = bit_q;
    case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d = StCrcFeed;
          item_d  = '0;
        end
      end
      StCrcFeed: begin
        item_d = item_q + 1'b1;
        if (item_q == ItemW'(MapWCrc - 1)) begin
          state_d = StCrcWait;
          item_d  = '0;
        end
      end
      StCrcWait: state_d = StCrcCheck;
      StCrcCheck: state_d = StScalar;
      StScalar: state_d = StGlobal;
      StGlobal: state_d = StGlobalCheck;
      StGlobalCheck: begin
        state_d = StChan;
        item_d  = '0;
        sub_d   = 1'b0;
      end
      StChan: begin
        sub_d = !sub_q;
        if (sub_q) begin
          item_d = item_q + 1'b1;
          if (item_q == ItemW'(NumChannels - 1)) begin
            state_d = StAgg;
            item_d  = '0;
          end
        end
      end
      StAgg: begin
        state_d = StTable;
        item_d  = '0;
      end
      StTable: begin
        item_d = item_q + 1'b1;
        if (item_q == ItemW'(LoudPoints - 1)) begin
          state_d = StElec;
          item_d  = '0;
          sub_d   = 1'b0;
        end
      end
      StElec: begin
        sub_d = !sub_q;
        if (sub_q) begin
          item_d = item_q + 1'b1;
          if (item_q == ItemW'(NumElectrodes - 1)) begin
            state_d = StCharge;
            item_d  = '0;
            bit_d   = BitW'(LevelW - 1);
          end
        end
      end
      StCharge: begin
        sub_d = !sub_q;
        if (sub_q) begin
          bit_d = bit_q - 1'b1;
          if (bit_q == '0) begin
            bit_d  = BitW'(LevelW - 1);
            item_d = item_q + 1'b1;
            if (item_q == ItemW'(NumElectrodes - 1)) begin
              state_d = StDone;
            end
          end
        end
      end
      StDone: state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      item_q  <= '0;
      sub_q   <= 1'b0;
      bit_q   <= '0;
    end else begin
      state_q <= state_d;
      item_q  <= item_d;
      sub_q   <= sub_d;
      bit_q   <= bit_d;
    end
  end

  // Rule bookkeeping
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fail_q       <= '0;
      fail_index_q <= '0;
    end else if ((state_q == StIdle) && start_i) begin
      fail_q       <= '0;
      fail_index_q <= '0;
    end else begin
      for (int r = 0; r < NumRules; r++) begin
        if (bad[r] && !fail_q[r]) begin
          fail_q[r]       <= 1'b1;
          fail_index_q[r] <= (r == RuleAcGain) ? IndexW'(ac_gain_band) : bad_index;
        end
      end
    end
  end

  // Working registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      chan_count_q      <= '0;
      pulses_q          <= '0;
      window_product_q  <= '0;
      agg_frame_q       <= '0;
      pulse_rate_q      <= '0;
      chan_q            <= '0;
      chan_elec_q       <= '0;
      chan_elec_known_q <= 1'b0;
      rate_frame_q      <= '0;
      period_q          <= '0;
      elec_used_q       <= '0;
      order_used_q      <= '0;
      agg_sum_q         <= '0;
      order_chan_q      <= '0;
      prev_point_q      <= '0;
      max_step_q        <= '0;
      elec_t_q          <= '0;
      elec_c_q          <= '0;
      elec_enable_q     <= 1'b0;
      elec_used_item_q  <= 1'b0;
      elec_charge_q     <= '0;
      floor_charge_q    <= '0;
      slope_left_q      <= '0;
      slope_right_q     <= '0;
      level_q           <= '0;
      current_q         <= '0;
      charge_level_q    <= '0;
    end else begin
      case (state_q)
        StIdle: begin
          if (start_i) begin
            elec_used_q    <= '0;
            order_used_q   <= '0;
            agg_sum_q      <= '0;
            order_chan_q   <= '0;
            max_step_q     <= '0;
            level_q        <= '0;
            charge_level_q <= '0;
          end
        end

        StScalar: begin
          chan_count_q <= enabled_count;
          if (fields.strategy == StratNofM) begin
            pulses_q <= FrameSlotsW'(fields.n_select);
          end else begin
            pulses_q <= FrameSlotsW'(enabled_count);
          end
        end

        StGlobal: begin
          window_product_q <= fields.win_width * fields.win_recip;
          agg_frame_q      <= RateFrameW'(fields.agg_rate_limit) * RateFrameW'(fields.frame_slots);
          pulse_rate_q     <= RateFrameW'(pulses_q) * RateFrameW'(SlotRate);
          floor_charge_q   <= FloorW'(LevelZeroCurrent) * FloorW'(fields.phase_width);
        end

        StChan: begin
          if (!sub_q) begin
            chan_q <= item_chan;
            chan_elec_known_q <= chan_elec_known;
            chan_elec_q <= chan_elec;
            rate_frame_q <= RateFrameW'(chan_elec.rate_limit) * RateFrameW'(fields.frame_slots);
            period_q <= PeriodW'(fields.frame_slots) << item_chan.div_code;
          end else if (chan_q.enable) begin
            if (chan_elec_known_q) begin
              elec_used_q[chan_q.electrode] <= 1'b1;
            end
            if ((ChanW + 1)'(chan_q.order) < (ChanW + 1)'(NumChannels)) begin
              order_used_q[chan_q.order] <= 1'b1;
              order_chan_q[chan_q.order] <= ChanW'(item_q);
            end
            agg_sum_q <= agg_sum_q + (AggSumW'(SlotRate * DivLcm) >> chan_q.div_code);
          end
        end

        StTable: begin
          prev_point_q <= point;
          if ((item_q != '0) && (point >= prev_point_q) &&
              ((point - prev_point_q) > max_step_q)) begin
            max_step_q <= point - prev_point_q;
          end
        end

        StElec: begin
          if (!sub_q) begin
            elec_t_q         <= item_elec.t_level;
            elec_c_q         <= item_elec.c_level;
            elec_enable_q    <= item_elec.enable;
            elec_used_item_q <= elec_used_item;
            elec_charge_q    <= item_elec.charge_limit;
            slope_left_q     <= SlopeLeftW'(level_span) * SlopeLeftW'(max_step_q);
            slope_right_q    <= SlopeRightW'(fields.win_width) * SlopeRightScale;
          end
        end

        StCharge: begin
          if (!sub_q) begin
            current_q <= blw_current_pkg::blw_current(try_level);
          end else if (bit_q == '0) begin
            charge_level_q[item_q] <= level_next;
            level_q <= '0;
          end else begin
            level_q <= level_next;
          end
        end

        default: ;
      endcase
    end
  end

  // Verdict
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q              <= 1'b0;
      accepted_q          <= 1'b0;
      electric_accepted_q <= 1'b0;
      reason_q            <= RejNone;
      index_q             <= '0;
    end else begin
      done_q <= (state_q == StDone);
      if (state_q == StDone) begin
        accepted_q <= (fail_q == '0);
        electric_accepted_q <= (fail_q[NumElectricRules-1:0] == '0);
        reason_q   <= RejNone;
        index_q    <= '0;
        for (int r = NumRules - 1; r >= 0; r--) begin
          if (fail_q[r]) begin
            reason_q <= RuleReason[r];
            index_q  <= fail_index_q[r];
          end
        end
      end
    end
  end

  assign busy_o = (state_q != StIdle) || done_q;
  assign done_o = done_q;
  assign accepted_o = accepted_q;
  assign electric_accepted_o = electric_accepted_q;
  assign reason_o = reason_q;
  assign index_o = index_q;
  assign derived_o.chan_count = chan_count_q;
  assign derived_o.pulses_per_frame = pulses_q;
  assign derived_o.order_chan = order_chan_q;
  assign derived_o.charge_level = charge_level_q;

endmodule
