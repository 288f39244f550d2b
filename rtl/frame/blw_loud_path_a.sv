// Loudness path A: the level function as a nine-stage pipeline.
// Every multiply is an array multiplier with a register behind it. The window
// fraction picks a segment of the growth table, the segment is interpolated,
// and the loudness scales C - T before the clamps to C and the charge level.

module blw_loud_path_a
  import blw_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
           blw_map_if.unit              map,
    input  logic                        valid_i,
    input  logic           [ ChanW-1:0] chan_i,
    input  logic           [  LogW-1:0] env_i,
    input  logic signed    [  LogW-1:0] gain_i,
    output logic                        valid_o,
    output logic           [ ElecW-1:0] electrode_o,
    output logic           [LevelW-1:0] level_o
);

  localparam int unsigned Stages = 9;
  localparam int unsigned SumW = LogW + 2;
  localparam int unsigned DeltaW = SumW + 1;
  localparam int unsigned RecipW = 16;
  localparam int unsigned WinProductW = DeltaW + RecipW + 1;
  localparam int unsigned WinShift = 12;
  localparam int unsigned FracW = 11;
  localparam int unsigned IndexW = 6;
  localparam int unsigned UnitW = FracW + IndexW;
  localparam int unsigned UnitOne = 1 << (UnitW - 1);
  localparam int unsigned SegDiffW = LoudPointW + 1;
  localparam int unsigned SegProductW = SegDiffW + FracW + 1;
  localparam int unsigned LoudW = LoudPointW + 1;
  localparam int unsigned SpanW = LevelW + 1;
  localparam int unsigned LevelProductW = SpanW + LoudW;
  localparam int unsigned LevelShift = 15;
  localparam int unsigned RawW = LevelProductW - LevelShift + 1;
  localparam int unsigned ChanSpan = 2 ** ChanW;
  localparam int unsigned ElecSpan = 2 ** ElecW;
  localparam int unsigned PointSpan = 2 ** IndexW;

  // Map tables padded with zeros for indexed reads
  map_chan_t [ ChanSpan-1:0]                 chan_span;
  map_elec_t [ ElecSpan-1:0]                 elec_span;
  logic      [ ElecSpan-1:0][    LevelW-1:0] charge_span;
  logic      [PointSpan-1:0][LoudPointW-1:0] point_span;

  assign chan_span   = (ChanSpan * $bits(map_chan_t))'(map.fields.chan);
  assign elec_span   = (ElecSpan * $bits(map_elec_t))'(map.fields.elec);
  assign charge_span = (ElecSpan * LevelW)'(map.derived.charge_level);
  assign point_span  = (PointSpan * LoudPointW)'(map.fields.loud_tab);

  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Stages-1];

  // Electrode and window input
  logic        [ElecW-1:0] electrode_q[Stages];
  logic signed [ SumW-1:0] sum_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      electrode_q[0] <= chan_span[chan_i].electrode;
      sum_q <= SumW'($signed(
          {1'b0, env_i}
      )) + SumW'(gain_i) + SumW'($signed(
          chan_span[chan_i].gain_offset
      ));
    end
    for (int s = 1; s < Stages; s++) begin
      if (valid_q[s-1]) begin
        electrode_q[s] <= electrode_q[s-1];
      end
    end
  end

  // Window offset
  logic signed [DeltaW-1:0] delta_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      delta_q <= DeltaW'(sum_q) - DeltaW'($signed(map.fields.win_base));
    end
  end

  // Window product
  logic signed [WinProductW-1:0] win_product_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      win_product_q <= delta_q * $signed({1'b0, map.fields.win_recip});
    end
  end

  // Window fraction, clamped to 0..1
  logic signed [WinProductW-1:0] win_scaled;
  logic        [      UnitW-1:0] unit_q;

  assign win_scaled = win_product_q >>> WinShift;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      if (win_scaled < 0) begin
        unit_q <= '0;
      end else if (win_scaled > $signed(WinProductW'(UnitOne))) begin
        unit_q <= UnitW'(UnitOne);
      end else begin
        unit_q <= UnitW'(win_scaled);
      end
    end
  end

  // Table segment
  logic [    IndexW-1:0] index;
  logic [LoudPointW-1:0] low_point_q;
  logic [LoudPointW-1:0] high_point_q;
  logic [     FracW-1:0] frac_q;

  assign index = unit_q[UnitW-1:FracW];

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      low_point_q <= point_span[index];
      high_point_q <= (index == IndexW'(LoudPoints - 1)) ? point_span[LoudPoints-1] :
          point_span[index+1'b1];
      frac_q <= unit_q[FracW-1:0];
    end
  end

  // Segment product
  logic signed [SegProductW-1:0] seg_product_q;
  logic        [ LoudPointW-1:0] base_point_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      seg_product_q <= (SegProductW'($signed(
          {1'b0, high_point_q}
      )) - SegProductW'($signed(
          {1'b0, low_point_q}
      ))) * SegProductW'($signed(
          {1'b0, frac_q}
      ));
      base_point_q <= low_point_q;
    end
  end

  // Loudness and electrode limits
  logic signed [ LoudW-1:0] loud_q;
  logic        [LevelW-1:0] t_level_q;
  logic        [LevelW-1:0] c_level_q;
  logic        [LevelW-1:0] charge_level_q;
  logic                     electrode_ok_q;
  logic signed [ LoudW-1:0] seg_step;
  logic        [ ElecW-1:0] electrode_5;

  assign seg_step = LoudW'(seg_product_q >>> FracW);
  assign electrode_5 = electrode_q[5];

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      loud_q <= $signed({1'b0, base_point_q}) + seg_step;
      t_level_q <= elec_span[electrode_5].t_level;
      c_level_q <= elec_span[electrode_5].c_level;
      charge_level_q <= charge_span[electrode_5];
      electrode_ok_q <= (electrode_5 < ElecW'(NumElectrodes));
    end
  end

  // Level product
  logic signed [LevelProductW-1:0] level_product_q;
  logic        [       LevelW-1:0] t_level_7_q;
  logic        [       LevelW-1:0] ceiling_q;
  logic                            electrode_ok_7_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      level_product_q <= (LevelProductW'($signed(
          {1'b0, c_level_q}
      )) - LevelProductW'($signed(
          {1'b0, t_level_q}
      ))) * LevelProductW'(loud_q);
      t_level_7_q <= t_level_q;
      ceiling_q <= (charge_level_q < c_level_q) ? charge_level_q : c_level_q;
      electrode_ok_7_q <= electrode_ok_q;
    end
  end

  // Rounding and clamps
  logic signed [LevelProductW:0] level_rounded;
  logic signed [       RawW-1:0] level_raw;

  assign level_rounded = (LevelProductW + 1)'(level_product_q) + (LevelProductW + 1)'(1 << (LevelShift - 1));
  assign level_raw = RawW'(level_rounded >>> LevelShift) + RawW'($signed({1'b0, t_level_7_q}));

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      if (!electrode_ok_7_q || level_raw < 0) begin
        level_o <= '0;
      end else if (level_raw > RawW'($signed({1'b0, ceiling_q}))) begin
        level_o <= ceiling_q;
      end else begin
        level_o <= LevelW'(level_raw);
      end
    end
  end

  assign electrode_o = electrode_q[Stages-1];

endmodule
