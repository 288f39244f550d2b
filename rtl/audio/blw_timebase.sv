// Slot timebase: one phase counter of 2,560 cycles drives every tick and enable.
// The PDM clock, link chips and telemetry samples are decoded from two small
// sub-counters that stay aligned to the slot because 2,560 is a multiple of 40.
// The compute tick falls at ComputePhase every F slots, F taken from the
// compute-side map view in the cycle after the tick, and the playout tick is
// the first slot tick after each compute tick.

module blw_timebase
  import blw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    blw_tick_if.src tick,
    blw_map_if.unit map
);

  localparam int unsigned BitPhaseW = $clog2(LinkBitCycles);
  localparam int unsigned PdmPhaseW = $clog2(PdmDiv);
  localparam int unsigned PdmFallPhase = PdmDiv / 2 - 1;
  localparam int unsigned PdmRisePhase = PdmDiv - 1;
  localparam int unsigned ChipPhase = FrameStartPhase % LinkChipCycles;
  localparam int unsigned BitPhase = FrameStartPhase % LinkBitCycles;
  localparam int unsigned BtSampleCycles = 10;

  logic [SlotPhaseW-1:0] slot_phase_q;
  logic [PdmPhaseW-1:0] pdm_phase_q;
  logic [BitPhaseW-1:0] bit_phase_q;
  logic [FrameSlotsW-1:0] slots_left_q;
  logic playout_wait_q;
  logic load_slots_q;
  logic [TimestampW-1:0] slot_count_q;
  logic [TimestampW-1:0] frame_count_q;

  if (LinkChipCycles != PdmDiv) begin : gen_chip_check
    $error("chip enables are decoded from the PDM sub-counter");
  end

  logic slot_tick;
  logic compute_tick;
  logic playout_tick;
  logic [FrameSlotsW-1:0] frame_slots;

  // Phase counters
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_phase_q <= '0;
      pdm_phase_q  <= '0;
      bit_phase_q  <= '0;
    end else begin
      if (slot_phase_q == SlotPhaseW'(SlotCycles - 1)) begin
        slot_phase_q <= '0;
      end else begin
        slot_phase_q <= slot_phase_q + 1'b1;
      end
      if (pdm_phase_q == PdmPhaseW'(PdmDiv - 1)) begin
        pdm_phase_q <= '0;
      end else begin
        pdm_phase_q <= pdm_phase_q + 1'b1;
      end
      if (bit_phase_q == BitPhaseW'(LinkBitCycles - 1)) begin
        bit_phase_q <= '0;
      end else begin
        bit_phase_q <= bit_phase_q + 1'b1;
      end
    end
  end

  assign slot_tick = (slot_phase_q == '0);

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
  assign compute_tick = (slot_phase_q == SlotPhaseW'(ComputePhase)) && (slots_left_q == '0);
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
  assign tick.slot_tick = slot_tick;
  assign tick.slot_phase = slot_phase_q;
  assign tick.pdm_clk = (pdm_phase_q <= PdmPhaseW'(PdmFallPhase));
  assign tick.pdm_fall_en = (pdm_phase_q == PdmPhaseW'(PdmFallPhase));
  assign tick.pdm_rise_en = (pdm_phase_q == PdmPhaseW'(PdmRisePhase));
  assign tick.chip_en = (pdm_phase_q == PdmPhaseW'(ChipPhase));
  assign tick.bit_en = (bit_phase_q == BitPhaseW'(BitPhase));
  assign tick.bt_sample_en = (pdm_phase_q == '0) || (pdm_phase_q == PdmPhaseW'(BtSampleCycles));
  assign tick.compute_tick = compute_tick;
  assign tick.playout_tick = playout_tick;
  assign tick.slot_count = slot_count_q;
  assign tick.frame_count = frame_count_q;

endmodule
