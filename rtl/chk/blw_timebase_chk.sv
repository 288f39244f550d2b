// Tick phases, slot lengths and enable spacing of the timebase

module blw_timebase_chk
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic pdm_clk_i,
    input logic pdm_fall_en_i,
    input logic pdm_rise_en_i,
    input logic slot_tick_i,
    input logic [SlotPhaseW-1:0] slot_phase_i,
    input logic chip_en_i,
    input logic bit_en_i,
    input logic bt_sample_en_i,
    input logic compute_tick_i,
    input logic playout_tick_i,
    input logic [TimestampW-1:0] slot_count_i,
    input logic [TimestampW-1:0] frame_count_i,
    input logic map_valid_i,
    input logic [FrameSlotsW-1:0] map_frame_slots_i,
    input logic stimulating_i,
    input bin_adjust_e adjust_i,
    input logic [BinStepW-1:0] adjust_cycles_i
);

  localparam int unsigned PdmPerSlot = SlotCycles / PdmDiv;
  localparam int unsigned BitsPerSlot = SlotCycles / LinkBitCycles;

  // Shadow counters
  int unsigned bt_count;
  int unsigned slots_since_compute;
  int unsigned expected_slots;
  logic seen_compute;
  logic after_compute;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bt_count <= 0;
      slots_since_compute <= 0;
      expected_slots <= 0;
      seen_compute <= 1'b0;
      after_compute <= 1'b0;
    end else begin
      bt_count <= (bt_count == 9) ? 0 : bt_count + 1;
      after_compute <= compute_tick_i;
      if (compute_tick_i) begin
        seen_compute <= 1'b1;
        slots_since_compute <= 0;
      end else if (slot_tick_i) begin
        slots_since_compute <= slots_since_compute + 1;
      end
      if (after_compute) begin
        if (!map_valid_i) begin
          expected_slots <= NoMapFrameSlots;
        end else if (int'(map_frame_slots_i) < FrameSlotsMin) begin
          expected_slots <= FrameSlotsMin;
        end else begin
          expected_slots <= int'(map_frame_slots_i);
        end
      end
    end
  end

  // Slot length from the request taken at each slot tick
  int unsigned slot_cycles;
  int unsigned slot_expected;
  int unsigned step_request;
  logic slot_stepped;
  logic seen_slot;
  logic step_between_pdm;
  logic step_between_chip;
  int unsigned since_rise;
  int unsigned since_chip;
  int unsigned rise_count;
  int unsigned fall_count;
  int unsigned chip_count;
  int unsigned bit_count;
  logic repeated;
  int unsigned step_held;
  logic step_cut;
  logic last_stimulating;
  logic [SlotPhaseW-1:0] last_phase;
  logic last_valid;
  logic seen_rise;
  logic seen_chip;

  // Slot length before any step
  function automatic int unsigned request_cycles(input bin_adjust_e adjust,
                                                 input int unsigned cycles);
    unique case (adjust)
      AdjExtend: return SlotCycles + (cycles % 4);
      AdjShorten: return SlotCycles - 1;
      default: return SlotCycles;
    endcase
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_cycles <= 0;
      slot_expected <= SlotCycles;
      step_request <= 0;
      slot_stepped <= 1'b0;
      step_held <= 0;
      step_cut <= 1'b0;
      seen_slot <= 1'b0;
      since_rise <= 0;
      since_chip <= 0;
      step_between_pdm <= 1'b0;
      step_between_chip <= 1'b0;
      rise_count <= 0;
      fall_count <= 0;
      chip_count <= 0;
      bit_count <= 0;
    end else begin
      if (slot_tick_i) begin
        seen_slot <= 1'b1;
        slot_cycles <= 1;
        slot_expected <= request_cycles(adjust_i, int'(adjust_cycles_i));
        step_request <= int'(adjust_cycles_i);
        slot_stepped <= (adjust_i == AdjStep) && !stimulating_i && (adjust_cycles_i != '0);
        step_held <= 0;
        step_cut <= 1'b0;
        rise_count <= int'(pdm_rise_en_i);
        fall_count <= int'(pdm_fall_en_i);
        chip_count <= int'(chip_en_i);
        bit_count <= int'(bit_en_i);
      end else begin
        slot_cycles <= slot_cycles + 1;
        if (slot_phase_i == BinStepPhase && stimulating_i) begin
          step_cut <= 1'b1;
        end
        if (repeated && slot_phase_i == BinStepPhase) begin
          step_held <= step_held + 1;
        end
        rise_count <= rise_count + int'(pdm_rise_en_i);
        fall_count <= fall_count + int'(pdm_fall_en_i);
        chip_count <= chip_count + int'(chip_en_i);
        bit_count  <= bit_count + int'(bit_en_i);
      end
      since_rise <= pdm_rise_en_i ? 1 : since_rise + 1;
      since_chip <= chip_en_i ? 1 : since_chip + 1;
      if (pdm_rise_en_i) begin
        step_between_pdm <= 1'b0;
      end else if (slot_stepped && repeated) begin
        step_between_pdm <= 1'b1;
      end
      if (chip_en_i) begin
        step_between_chip <= 1'b0;
      end else if (slot_stepped && repeated) begin
        step_between_chip <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_phase <= '0;
      last_valid <= 1'b0;
      last_stimulating <= 1'b0;
      seen_rise <= 1'b0;
      seen_chip <= 1'b0;
    end else begin
      last_phase <= slot_phase_i;
      last_valid <= 1'b1;
      last_stimulating <= stimulating_i;
      seen_rise <= seen_rise || pdm_rise_en_i;
      seen_chip <= seen_chip || chip_en_i;
    end
  end

  assign repeated = last_valid && (slot_phase_i == last_phase);

  // Slot length and enables per slot
  // A step holds phase 2,559 for the requested cycles, less any that would fall
  // while the side stimulates
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_tick_i && seen_slot |-> (slot_cycles == slot_expected + step_held));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_tick_i && seen_slot |-> (slot_stepped ? (step_held <= step_request) : (step_held == 0)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_tick_i && seen_slot && slot_stepped && !step_cut |-> (step_held == step_request));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    repeated && (slot_phase_i == BinStepPhase) |-> !last_stimulating);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_tick_i && seen_slot && !slot_stepped |->
        (slot_cycles >= SlotCyclesMin) && (slot_cycles <= SlotCyclesMax));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_tick_i && seen_slot |->
        (rise_count == PdmPerSlot) && (fall_count == PdmPerSlot)
        && (chip_count == LinkChipsPerSlot) && (bit_count == BitsPerSlot));

  // Spacing of the PDM and chip enables
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pdm_rise_en_i && seen_rise && !step_between_pdm |->
        (since_rise >= PdmDiv - 1) && (since_rise <= PdmDiv + 1));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chip_en_i && seen_chip && !step_between_chip |->
        (since_chip >= ChipCyclesMin) && (since_chip <= ChipCyclesMax));

  // Slot phase: a phase repeats only where a request holds it, and only the
  // shortened slot skips one
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(slot_phase_i) < SlotCycles);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_tick_i == ((slot_phase_i == 0) && !repeated));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    last_valid |->
        (slot_phase_i == last_phase + 1'b1)
        || ((int'(last_phase) == SlotCycles - 1) && (slot_phase_i == 0))
        || (repeated && ((slot_phase_i == BinExtendPhase0) || (slot_phase_i == BinExtendPhase1)
            || (slot_phase_i == BinExtendPhase2) || (slot_phase_i == BinStepPhase)))
        || ((slot_phase_i == BinShortenPhase + 1'b1) && (slot_expected == SlotCycles - 1)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    repeated && (slot_phase_i != BinStepPhase) |=> !repeated);

  // PDM clock and enables follow the slot phase
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pdm_clk_i == (int'(slot_phase_i) % PdmDiv < PdmDiv / 2));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pdm_fall_en_i == ((int'(slot_phase_i) % PdmDiv == PdmDiv / 2 - 1) && !repeated));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pdm_rise_en_i == ((int'(slot_phase_i) % PdmDiv == PdmDiv - 1) && !repeated));

  // Link and telemetry enables
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chip_en_i == ((int'(slot_phase_i) % LinkChipCycles == FrameStartPhase % LinkChipCycles)
        && !repeated));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bit_en_i == ((int'(slot_phase_i) % LinkBitCycles == FrameStartPhase % LinkBitCycles)
        && !repeated));
  assert property (@(posedge clk_i) disable iff (!rst_ni) bt_sample_en_i == (bt_count == 0));

  // Compute tick phase and spacing
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    compute_tick_i |-> (int'(slot_phase_i) == ComputePhase) && !repeated);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    compute_tick_i && seen_compute |-> (slots_since_compute == expected_slots));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seen_compute && !after_compute && (int'(slot_phase_i) == ComputePhase) && !repeated
        && (slots_since_compute == expected_slots) |-> compute_tick_i);

  // Playout tick at the first slot tick after the compute tick
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    playout_tick_i == (slot_tick_i && seen_compute && (slots_since_compute == 0)));

  // Phase order within the slot
  if (!(LastBitPhase % PdmDiv == PdmDiv - 1)) begin : gen_last_bit_check
    $error("the last bit of a sample must be a rear bit");
  end
  if (!(SamplePhase > SampleDumpPhase && ComputePhase > SamplePhase
        && ComputePhase < SlotCycles)) begin : gen_order_check
    $error("sample, compute and playout phases out of order");
  end
  if (BitToFrameCycles > 2400) begin : gen_latency_check
    $error("last PDM bit to first frame exceeds 2,400 cycles");
  end
  if (!(int'(BinExtendPhase0) > FrameStartPhase && int'(BinExtendPhase2) < LastBitPhase
        && int'(BinExtendPhase1) - int'(BinExtendPhase0) >= LinkBitCycles
        && int'(BinExtendPhase2) - int'(BinExtendPhase1) >= LinkBitCycles)) begin : gen_extend_check
    $error("extra cycles must lie on separate PDM periods and chips between phase 8 and L");
  end

  // Counters
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && slot_tick_i |=> (slot_count_i == $past(
      slot_count_i
  ) + 1));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && !slot_tick_i |=> $stable(
      slot_count_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && compute_tick_i |=> (frame_count_i == $past(
      frame_count_i
  ) + 1));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && !compute_tick_i |=> $stable(
      frame_count_i
  ));

endmodule

bind blw_timebase blw_timebase_chk u_blw_timebase_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .pdm_clk_i(tick.pdm_clk),
    .pdm_fall_en_i(tick.pdm_fall_en),
    .pdm_rise_en_i(tick.pdm_rise_en),
    .slot_tick_i(tick.slot_tick),
    .slot_phase_i(tick.slot_phase),
    .chip_en_i(tick.chip_en),
    .bit_en_i(tick.bit_en),
    .bt_sample_en_i(tick.bt_sample_en),
    .compute_tick_i(tick.compute_tick),
    .playout_tick_i(tick.playout_tick),
    .slot_count_i(tick.slot_count),
    .frame_count_i(tick.frame_count),
    .map_valid_i(map.valid),
    .map_frame_slots_i(map.fields.frame_slots),
    .stimulating_i(stimulating_i),
    .adjust_i(bin.adjust),
    .adjust_cycles_i(bin.adjust_cycles)
);
