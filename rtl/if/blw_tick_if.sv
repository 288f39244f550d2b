// Timebase ticks and enables, all one-cycle strobes on clk_i

interface blw_tick_if;
  import blw_pkg::*;

  logic                         pdm_clk;
  logic                         pdm_fall_en;
  logic                         pdm_rise_en;
  logic                         slot_tick;
  logic [SlotPhaseW-1:0]        slot_phase;
  logic                         chip_en;
  logic                         bit_en;
  logic                         bt_sample_en;
  logic                         compute_tick;
  logic                         playout_tick;
  logic [TimestampW-1:0]        slot_count;
  logic [TimestampW-1:0]        frame_count;

  modport src(
      output pdm_clk,
      output pdm_fall_en,
      output pdm_rise_en,
      output slot_tick,
      output slot_phase,
      output chip_en,
      output bit_en,
      output bt_sample_en,
      output compute_tick,
      output playout_tick,
      output slot_count,
      output frame_count
  );

  modport dst(
      input pdm_clk,
      input pdm_fall_en,
      input pdm_rise_en,
      input slot_tick,
      input slot_phase,
      input chip_en,
      input bit_en,
      input bt_sample_en,
      input compute_tick,
      input playout_tick,
      input slot_count,
      input frame_count
  );
endinterface
