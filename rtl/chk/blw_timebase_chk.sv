// Tick phases and spacing of the timebase

module blw_timebase_chk
  import blw_pkg::*;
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
    input logic [FrameSlotsW-1:0] map_frame_slots_i
);

  // Shadow counters
  int unsigned pdm_count;
  int unsigned bit_count;
  int unsigned bt_count;
  int unsigned slots_since_compute;
  int unsigned expected_slots;
  logic seen_compute;
  logic after_compute;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pdm_count <= 0;
      bit_count <= 0;
      bt_count <= 0;
      slots_since_compute <= 0;
      expected_slots <= 0;
      seen_compute <= 1'b0;
      after_compute <= 1'b0;
    end else begin
      pdm_count <= (pdm_count == PdmDiv - 1) ? 0 : pdm_count + 1;
      bit_count <= (bit_count == LinkBitCycles - 1) ? 0 : bit_count + 1;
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

  // Slot phase
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(slot_phase_i) < SlotCycles);
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_tick_i == (slot_phase_i == 0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && (int'(slot_phase_i) != SlotCycles - 1) |=> (slot_phase_i == $past(
      slot_phase_i
  ) + 1));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && (int'(slot_phase_i) == SlotCycles - 1) |=> (slot_phase_i == 0));

  // PDM clock and enables
  assert property (@(posedge clk_i) disable iff (!rst_ni) pdm_clk_i == (pdm_count < PdmDiv / 2));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pdm_fall_en_i == (pdm_count == PdmDiv / 2 - 1));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pdm_rise_en_i == (pdm_count == PdmDiv - 1));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_tick_i |-> (pdm_count == 0) && (bit_count == 0));

  // Link and telemetry enables
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chip_en_i == (pdm_count == FrameStartPhase % LinkChipCycles));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bit_en_i == (bit_count == FrameStartPhase % LinkBitCycles));
  assert property (@(posedge clk_i) disable iff (!rst_ni) bt_sample_en_i == (bt_count == 0));

  // Compute tick phase and spacing
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    compute_tick_i |-> (int'(slot_phase_i) == ComputePhase));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    compute_tick_i && seen_compute |-> (slots_since_compute == expected_slots));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seen_compute && !after_compute && (int'(slot_phase_i) == ComputePhase)
        && (slots_since_compute == expected_slots) |-> compute_tick_i);

  // Playout tick at the first slot tick after the compute tick
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    playout_tick_i == (slot_tick_i && seen_compute && (slots_since_compute == 0)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    compute_tick_i |-> ##(SlotCycles - ComputePhase) playout_tick_i);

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
    .map_frame_slots_i(map.fields.frame_slots)
);
