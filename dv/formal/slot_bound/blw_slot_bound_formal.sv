module blw_slot_bound_formal
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          stimulating_i,
    input bin_adjust_e                   adjust_i,
    input logic        [   BinStepW-1:0] adjust_cycles_i,
    input logic                          map_valid_i,
    input logic        [FrameSlotsW-1:0] frame_slots_i
);

  localparam int unsigned CountW = 13;
  localparam logic [SlotPhaseW-1:0] LastPhase = SlotPhaseW'(SlotCycles - 1);

  blw_tick_if tick ();
  blw_map_if map ();
  blw_bin_if bin ();

  always_comb begin
    map.valid = map_valid_i;
    map.bank = 1'b0;
    map.fields = '0;
    map.fields.frame_slots = frame_slots_i;
    map.derived = '0;
    map.elec_disable = '0;
  end

  assign bin.adjust = adjust_i;
  assign bin.adjust_cycles = adjust_cycles_i;

  blw_timebase u_timebase (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stimulating_i(stimulating_i),
      .tick         (tick),
      .map          (map),
      .bin          (bin)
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

  // Phase steps
  logic [SlotPhaseW-1:0] phase;
  logic [SlotPhaseW-1:0] last_phase_q;
  logic                  last_valid_q;
  logic                  last_stimulating_q;
  logic                  last_repeated_q;
  logic                  repeated;
  logic                  advanced;
  logic                  skipped;

  assign phase = tick.slot_phase;

  always_ff @(posedge clk_i) begin
    last_phase_q       <= phase;
    last_valid_q       <= rst_ni;
    last_stimulating_q <= stimulating_i;
    last_repeated_q    <= rst_ni && repeated;
  end

  assign repeated = last_valid_q && phase == last_phase_q;
  assign advanced = !last_valid_q || phase == last_phase_q + 1'b1
      || (last_phase_q == LastPhase && phase == '0);
  assign skipped = last_valid_q && phase == last_phase_q + SlotPhaseW'(2);

  // Slot record
  // The request is the one taken in the slot tick cycle that starts the slot.
  logic        [  CountW-1:0] cycles_q;
  bin_adjust_e                request_q;
  logic        [BinStepW-1:0] request_cycles_q;
  logic                       tick_stimulating_q;
  logic        [  CountW-1:0] step_held_q;
  logic        [         1:0] extend_held_q;
  logic                       skip_seen_q;
  logic                       step_cut_q;
  logic                       seen_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycles_q           <= '0;
      request_q          <= AdjNone;
      request_cycles_q   <= '0;
      tick_stimulating_q <= 1'b0;
      step_held_q        <= '0;
      extend_held_q      <= '0;
      skip_seen_q        <= 1'b0;
      step_cut_q         <= 1'b0;
      seen_slot_q        <= 1'b0;
    end else if (tick.slot_tick) begin
      cycles_q           <= CountW'(1);
      request_q          <= adjust_i;
      request_cycles_q   <= adjust_cycles_i;
      tick_stimulating_q <= stimulating_i;
      step_held_q        <= '0;
      extend_held_q      <= '0;
      skip_seen_q        <= 1'b0;
      step_cut_q         <= 1'b0;
      seen_slot_q        <= 1'b1;
    end else begin
      cycles_q <= cycles_q + 1'b1;
      if (repeated && phase == LastPhase) begin
        step_held_q <= step_held_q + 1'b1;
      end
      if (repeated && phase != LastPhase) begin
        extend_held_q <= extend_held_q + 1'b1;
      end
      if (skipped) begin
        skip_seen_q <= 1'b1;
      end
      if (phase == LastPhase && stimulating_i) begin
        step_cut_q <= 1'b1;
      end
    end
  end

  // Slot length
  logic [CountW-1:0] expected_cycles;
  logic [CountW-1:0] step_request;

  assign expected_cycles = CountW'(SlotCycles) + CountW'(extend_held_q) + step_held_q
      - CountW'(skip_seen_q);
  assign step_request = (request_q == AdjStep && !tick_stimulating_q) ?
      CountW'(request_cycles_q) : '0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q && tick.slot_tick && seen_slot_q) begin
      length_min_a : assert (cycles_q >= CountW'(SlotCyclesMin));
      length_stimulating_a : assert (!tick_stimulating_q || cycles_q <= CountW'(SlotCyclesMax));
      length_plain_a : assert (request_q != AdjNone || cycles_q == CountW'(SlotCycles));
      length_sum_a : assert (cycles_q == expected_cycles);
      extend_a :
      assert (extend_held_q == ((request_q == AdjExtend) ? request_cycles_q[1:0] : 2'd0));
      shorten_a : assert (skip_seen_q == (request_q == AdjShorten));
      step_bound_a : assert (step_held_q <= step_request);
      step_whole_a : assert (step_cut_q || step_held_q == step_request);
    end
  end

  // Slot phase
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      phase_range_a : assert (phase <= LastPhase);
      phase_order_a :
      assert (advanced || (repeated && (phase == BinExtendPhase0 || phase == BinExtendPhase1 ||
          phase == BinExtendPhase2 || phase == LastPhase)) ||
          (skipped && phase == BinShortenPhase + 1'b1));
      extend_once_a : assert (!(last_repeated_q && repeated) || phase == LastPhase);
      extend_request_a : assert (!repeated || phase == LastPhase || request_q == AdjExtend);
      step_request_a :
      assert (!repeated || phase != LastPhase || (request_q == AdjStep && !last_stimulating_q));
      skip_request_a : assert (!skipped || request_q == AdjShorten);
    end
  end

  // Ticks and enables
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      slot_tick_a : assert (tick.slot_tick == (phase == '0 && !repeated));
      pdm_clk_a : assert (tick.pdm_clk == (phase % PdmDiv < PdmDiv / 2));
      pdm_fall_a : assert (tick.pdm_fall_en == (phase % PdmDiv == PdmDiv / 2 - 1 && !repeated));
      pdm_rise_a : assert (tick.pdm_rise_en == (phase % PdmDiv == PdmDiv - 1 && !repeated));
      chip_a :
      assert (tick.chip_en == (phase % LinkChipCycles == FrameStartPhase % LinkChipCycles &&
          !repeated));
      bit_a :
      assert (tick.bit_en == (phase % LinkBitCycles == FrameStartPhase % LinkBitCycles &&
          !repeated));
      compute_a : assert (!tick.compute_tick || (phase == ComputePhase && !repeated));
      playout_a : assert (!tick.playout_tick || tick.slot_tick);
    end
  end

  // Last PDM bit to frame start
  // Counted from the edge that ends phase L to the edge that ends phase 8 of the next
  // slot. Only a step's hold of the last phase lies between them.
  logic [CountW-1:0] delay_q;
  logic [CountW-1:0] delay_held_q;
  logic              delay_run_q;
  logic              delay_stimulating_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      delay_q             <= '0;
      delay_held_q        <= '0;
      delay_run_q         <= 1'b0;
      delay_stimulating_q <= 1'b0;
    end else if (phase == SlotPhaseW'(LastBitPhase)) begin
      delay_q             <= CountW'(1);
      delay_held_q        <= '0;
      delay_run_q         <= 1'b1;
      delay_stimulating_q <= tick_stimulating_q;
    end else if (delay_run_q) begin
      delay_q <= delay_q + 1'b1;
      if (repeated) begin
        delay_held_q <= delay_held_q + 1'b1;
      end
      if (phase == SlotPhaseW'(FrameStartPhase)) begin
        delay_run_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q && delay_run_q && phase == SlotPhaseW'(FrameStartPhase)) begin
      delay_a : assert (delay_q == CountW'(BitToFrameCycles) + delay_held_q);
      delay_stimulating_a : assert (!delay_stimulating_q || delay_q == CountW'(BitToFrameCycles));
    end
  end

  // Helpers
  // They tie the harness's records to the timebase's own counters, so the induction
  // starts from reachable states only.
  logic [1:0] extend_passed;
  logic [CountW-1:0] step_left;

  always_comb begin
    extend_passed = '0;
    if (request_q == AdjExtend) begin
      if (request_cycles_q[1:0] >= 2'd1 && phase > BinExtendPhase0) begin
        extend_passed = extend_passed + 2'd1;
      end
      if (request_cycles_q[1:0] >= 2'd2 && phase > BinExtendPhase1) begin
        extend_passed = extend_passed + 2'd1;
      end
      if (request_cycles_q[1:0] == 2'd3 && phase > BinExtendPhase2) begin
        extend_passed = extend_passed + 2'd1;
      end
    end
  end

  logic [CountW-1:0] held_now;

  assign step_left = CountW'(u_timebase.step_left_q);
  assign held_now  = CountW'(repeated);

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      pdm_phase_h : assert (u_timebase.pdm_phase_q == phase % PdmDiv);
      bit_phase_h : assert (u_timebase.bit_phase_q == phase % LinkBitCycles);
      repeat_h : assert (u_timebase.repeat_q == repeated);
      request_h :
      assert (u_timebase.adjust_q == request_q && u_timebase.extend_q == request_cycles_q[1:0]);
      seen_h : assert (!last_valid_q || seen_slot_q);
      step_sum_h :
      assert (step_left + step_held_q + ((phase == LastPhase) ? held_now : '0) == step_request);
      step_left_h : assert (step_left <= step_request);
      step_phase_h : assert (tick.slot_tick || phase == LastPhase || step_held_q == '0);
      step_cut_h : assert (!step_cut_q || tick.slot_tick);
      delay_run_h : assert (phase <= SlotPhaseW'(LastBitPhase) || delay_run_q);
      delay_window_h :
      assert (!delay_run_q || phase > SlotPhaseW'(LastBitPhase) || phase <= SlotPhaseW'(FrameStartPhase));
      delay_stimulating_h : assert (!delay_run_q || !delay_stimulating_q || delay_held_q == '0);
      if (!tick.slot_tick) begin
        cycles_h :
        assert (cycles_q == CountW'(phase) + CountW'(extend_held_q) + step_held_q + held_now
            - CountW'(skip_seen_q || skipped));
        extend_h : assert (extend_held_q == extend_passed);
        skip_h :
        assert ((skip_seen_q || skipped) == (request_q == AdjShorten && phase > BinShortenPhase));
        skip_phase_h : assert (request_q != AdjShorten || phase != BinShortenPhase);
      end
      if (delay_run_q && phase > SlotPhaseW'(LastBitPhase)) begin
        delay_late_h :
        assert (delay_q == CountW'(phase) - CountW'(LastBitPhase) + delay_held_q + held_now);
        delay_held_h : assert (delay_held_q == step_held_q);
        delay_tick_h : assert (delay_stimulating_q == tick_stimulating_q);
      end
      if (delay_run_q && phase <= SlotPhaseW'(FrameStartPhase)) begin
        delay_early_h :
        assert (delay_q == CountW'(SlotCycles - LastBitPhase) + CountW'(phase) + delay_held_q);
      end
    end
  end

  // Cover
  // A whole slot is more than 2,560 steps from the reset, beyond the cover depth, so
  // these stop in the middle of the first slot.
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q && !tick.slot_tick) begin
      pull_in_c : cover (phase == BinExtendPhase2 + 1'b1 && extend_held_q == 2'd3 && stimulating_i);
      shorten_c : cover (phase == BinShortenPhase + 1'b1 && skipped);
    end
  end

endmodule
