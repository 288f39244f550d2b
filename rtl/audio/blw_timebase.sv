// Slot timebase: one phase counter of 2,560 cycles drives every tick and enable.
// The PDM clock, link chips and link bits are decoded from two small sub-counters
// that stay aligned to the slot because 2,560 is a multiple of 40. A follower on the
// binaural link can hold a phase for an extra cycle or skip one, which moves all
// three counters together, so every tick keeps its slot phase. The compute tick
// falls at ComputePhase every F slots, and the playout tick is the first slot tick
// after each compute tick.

module blw_timebase
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic stimulating_i,
    blw_tick_if.src tick,
    blw_map_if.unit map,
    blw_bin_if.timebase bin
);

  localparam int unsigned BitPhaseW = $clog2(LinkBitCycles);
  localparam int unsigned PdmPhaseW = $clog2(PdmDiv);
  localparam int unsigned PdmFallPhase = PdmDiv / 2 - 1;
  localparam int unsigned PdmRisePhase = PdmDiv - 1;
  localparam int unsigned ChipPhase = FrameStartPhase % LinkChipCycles;
  localparam int unsigned BitPhase = FrameStartPhase % LinkBitCycles;
  localparam int unsigned BtSampleCycles = 10;
  localparam int unsigned BtPhaseW = $clog2(BtSampleCycles);
  localparam int unsigned SkipPhase = int'(BinShortenPhase);

  logic [SlotPhaseW-1:0] slot_phase_q;
  logic [PdmPhaseW-1:0] pdm_phase_q;
  logic [BitPhaseW-1:0] bit_phase_q;
  logic [FrameSlotsW-1:0] slots_left_q;
  logic playout_wait_q;
  logic load_slots_q;
  logic [TimestampW-1:0] slot_count_q;
  logic [TimestampW-1:0] frame_count_q;
  logic [BtPhaseW-1:0] bt_phase_q;

  // Slot-length requests, taken at the slot tick
  bin_adjust_e adjust_q;
  logic [BinExtendW-1:0] extend_q;
  logic [BinStepW-1:0] step_left_q;
  logic hold;
  logic skip;
  logic repeat_q;

  if (LinkChipCycles != PdmDiv) begin : gen_chip_check
    $error("chip enables are decoded from the PDM sub-counter");
  end

  logic slot_tick;
  logic compute_tick;
  logic playout_tick;
  logic [FrameSlotsW-1:0] frame_slots;

  // Slot-length requests
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      adjust_q <= AdjNone;
      extend_q <= '0;
    end else if (slot_tick) begin
      adjust_q <= bin.adjust;
      extend_q <= BinExtendW'(bin.adjust_cycles);
    end
  end

  // A step is refused while the side stimulates, because it stops the PDM clock and
  // the link chips for up to a slot. Stimulation that starts during the slot cuts
  // the hold short.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_left_q <= '0;
    end else if (slot_tick) begin
      step_left_q <= (bin.adjust == AdjStep && !stimulating_i) ? bin.adjust_cycles : '0;
    end else if (hold && step_left_q != '0) begin
      step_left_q <= step_left_q - 1'b1;
    end
  end

  always_comb begin
    hold = 1'b0;
    unique case (adjust_q)
      AdjExtend: begin
        if (!repeat_q) begin
          hold = (slot_phase_q == BinExtendPhase0 && extend_q >= 2'd1)
              || (slot_phase_q == BinExtendPhase1 && extend_q >= 2'd2)
              || (slot_phase_q == BinExtendPhase2 && extend_q == 2'd3);
        end
      end
      AdjStep: hold = (slot_phase_q == BinStepPhase) && (step_left_q != '0) && !stimulating_i;
      default: hold = 1'b0;
    endcase
  end

  assign skip = (adjust_q == AdjShorten) && (slot_phase_q == BinShortenPhase - 1'b1);

  if (SkipPhase % PdmDiv == PdmFallPhase || SkipPhase % PdmDiv == PdmRisePhase
      || SkipPhase % PdmDiv == ChipPhase || SkipPhase % LinkBitCycles == BitPhase
      || SkipPhase <= FrameStartPhase || SkipPhase >= LastBitPhase) begin : gen_skip_check
    $error("the skipped phase must not carry an enable");
  end

  // Phase counters
  // A held cycle repeats all three counters, and a skip advances them by two.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_phase_q <= '0;
      pdm_phase_q  <= '0;
      bit_phase_q  <= '0;
      repeat_q     <= 1'b0;
    end else begin
      repeat_q <= hold;
      if (hold) begin
        slot_phase_q <= slot_phase_q;
      end else if (slot_phase_q == SlotPhaseW'(SlotCycles - 1)) begin
        slot_phase_q <= '0;
      end else if (skip) begin
        slot_phase_q <= slot_phase_q + SlotPhaseW'(2);
      end else begin
        slot_phase_q <= slot_phase_q + 1'b1;
      end
      if (hold) begin
        pdm_phase_q <= pdm_phase_q;
      end else if (skip) begin
        pdm_phase_q <= (pdm_phase_q >= PdmPhaseW'(PdmDiv - 2)) ? pdm_phase_q - PdmPhaseW'(PdmDiv - 2)
            : pdm_phase_q + PdmPhaseW'(2);
      end else if (pdm_phase_q == PdmPhaseW'(PdmDiv - 1)) begin
        pdm_phase_q <= '0;
      end else begin
        pdm_phase_q <= pdm_phase_q + 1'b1;
      end
      if (hold) begin
        bit_phase_q <= bit_phase_q;
      end else if (skip) begin
        bit_phase_q <= (bit_phase_q >= BitPhaseW'(LinkBitCycles - 2))
            ? bit_phase_q - BitPhaseW'(LinkBitCycles - 2) : bit_phase_q + BitPhaseW'(2);
      end else if (bit_phase_q == BitPhaseW'(LinkBitCycles - 1)) begin
        bit_phase_q <= '0;
      end else begin
        bit_phase_q <= bit_phase_q + 1'b1;
      end
    end
  end

  // Back-telemetry samples
  // These stay on a free-running count, so a held or skipped phase never changes
  // the sampling of the implant's stream.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bt_phase_q <= '0;
    end else if (bt_phase_q == BtPhaseW'(BtSampleCycles - 1)) begin
      bt_phase_q <= '0;
    end else begin
      bt_phase_q <= bt_phase_q + 1'b1;
    end
  end

  assign slot_tick = (slot_phase_q == '0) && !repeat_q;

  // Frame length
  // A committed map never has F below FrameSlotsMin, but a corrupted view must not
  // stall the compute tick, so we clamp it.
  always_comb begin
    if (!map.valid) begin
      frame_slots = FrameSlotsW'(NoMapFrameSlots);
    end else if (map.fields.frame_slots < FrameSlotsW'(FrameSlotsMin)) begin
      frame_slots = FrameSlotsW'(FrameSlotsMin);
    end else begin
      frame_slots = map.fields.frame_slots;
    end
  end

  // Compute and playout ticks
  assign compute_tick = (slot_phase_q == SlotPhaseW'(ComputePhase)) && (slots_left_q == '0)
      && !repeat_q;
  assign playout_tick = slot_tick && playout_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slots_left_q   <= '0;
      load_slots_q   <= 1'b0;
      playout_wait_q <= 1'b0;
    end else begin
      load_slots_q <= compute_tick;
      if (load_slots_q) begin
        slots_left_q <= frame_slots;
      end else if (slot_tick && slots_left_q != '0) begin
        slots_left_q <= slots_left_q - 1'b1;
      end
      if (compute_tick) begin
        playout_wait_q <= 1'b1;
      end else if (slot_tick) begin
        playout_wait_q <= 1'b0;
      end
    end
  end

  // Timestamps
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_count_q  <= '0;
      frame_count_q <= '0;
    end else begin
      if (slot_tick) begin
        slot_count_q <= slot_count_q + 1'b1;
      end
      if (compute_tick) begin
        frame_count_q <= frame_count_q + 1'b1;
      end
    end
  end

  // Outputs
  // Strobes fire only in the first cycle of a held phase.
  assign tick.slot_tick = slot_tick;
  assign tick.slot_phase = slot_phase_q;
  assign tick.pdm_clk = (pdm_phase_q <= PdmPhaseW'(PdmFallPhase));
  assign tick.pdm_fall_en = (pdm_phase_q == PdmPhaseW'(PdmFallPhase)) && !repeat_q;
  assign tick.pdm_rise_en = (pdm_phase_q == PdmPhaseW'(PdmRisePhase)) && !repeat_q;
  assign tick.chip_en = (pdm_phase_q == PdmPhaseW'(ChipPhase)) && !repeat_q;
  assign tick.bit_en = (bit_phase_q == BitPhaseW'(BitPhase)) && !repeat_q;
  assign tick.bt_sample_en = (bt_phase_q == '0);
  assign tick.compute_tick = compute_tick;
  assign tick.playout_tick = playout_tick;
  assign tick.slot_count = slot_count_q;
  assign tick.frame_count = frame_count_q;

  assign bin.slot_tick = slot_tick;
  assign bin.slot_phase = slot_phase_q;
  assign bin.slot_count = slot_count_q;
  assign bin.stimulating = stimulating_i;

endmodule
