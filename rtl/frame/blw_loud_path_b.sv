// Loudness path B: the level function on one shift-and-add multiplier.
// A small sequencer walks the same steps as path A, one multiplier bit per
// cycle, with its own reads of the map view and its own table interpolation.
// done_o rises 51 cycles after start_i.

module blw_loud_path_b
  import blw_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
           blw_map_if.unit              map,
    input  logic                        start_i,
    input  logic           [ ChanW-1:0] chan_i,
    input  logic           [  LogW-1:0] env_i,
    input  logic signed    [  LogW-1:0] gain_i,
    output logic                        busy_o,
    output logic                        done_o,
    output logic           [ ElecW-1:0] electrode_o,
    output logic           [LevelW-1:0] level_o
);

  localparam int unsigned SumW = LogW + 2;
  localparam int unsigned AccW = 38;
  localparam int unsigned MultiplierW = 16;
  localparam int unsigned CountW = 4;
  localparam int unsigned WinShift = 12;
  localparam int unsigned FracW = 11;
  localparam int unsigned IndexW = 6;
  localparam int unsigned UnitW = FracW + IndexW;
  localparam int unsigned UnitOne = 1 << (UnitW - 1);
  localparam int unsigned LevelShift = 15;
  localparam int unsigned RawW = 12;
  localparam int unsigned ChanSpan = 2 ** ChanW;
  localparam int unsigned ElecSpan = 2 ** ElecW;
  localparam int unsigned PointSpan = 2 ** IndexW;

  typedef enum logic [3:0] {
    Idle,
    AddInputs,
    SubtractBase,
    MulWindow,
    ClampWindow,
    ReadLow,
    ReadHigh,
    MulSegment,
    ReadElectrode,
    MulLevel,
    RoundLevel,
    Finish
  } state_e;

  state_e                        state_q;
  state_e                        state_d;

  // Operands
  logic        [      ChanW-1:0] chan_q;
  logic        [       LogW-1:0] env_q;
  logic signed [       LogW-1:0] gain_q;
  logic        [      ElecW-1:0] electrode_q;
  logic signed [       SumW-1:0] sum_q;
  logic        [      UnitW-1:0] unit_q;
  logic        [ LoudPointW-1:0] low_point_q;
  logic        [     LevelW-1:0] t_level_q;
  logic        [     LevelW-1:0] ceiling_q;
  logic                          electrode_ok_q;
  logic        [     LevelW-1:0] level_q;

  // Shift-and-add multiplier
  logic signed [       AccW-1:0] acc_q;
  logic signed [       AccW-1:0] multiplicand_q;
  logic        [MultiplierW-1:0] multiplier_q;
  logic        [     CountW-1:0] count_q;
  logic        [     CountW-1:0] last_bit_q;
  logic                          multiply_done;

  assign multiply_done = (count_q == last_bit_q);

  // Own map reads, through tables padded with zeros
  map_chan_t [ ChanSpan-1:0]                 chan_span;
  map_elec_t [ ElecSpan-1:0]                 elec_span;
  logic      [ ElecSpan-1:0][    LevelW-1:0] charge_span;
  logic      [PointSpan-1:0][LoudPointW-1:0] point_span;
  logic      [    ElecW-1:0]                 chan_electrode;
  logic      [    GainW-1:0]                 chan_offset;
  logic      [   LevelW-1:0]                 t_level;
  logic      [   LevelW-1:0]                 c_level;
  logic      [   IndexW-1:0]                 index;
  logic      [   IndexW-1:0]                 high_index;
  logic      [   LevelW-1:0]                 charge_level;

  assign chan_span = (ChanSpan * $bits(map_chan_t))'(map.fields.chan);
  assign elec_span = (ElecSpan * $bits(map_elec_t))'(map.fields.elec);
  assign charge_span = (ElecSpan * LevelW)'(map.derived.charge_level);
  assign point_span = (PointSpan * LoudPointW)'(map.fields.loud_tab);
  assign chan_electrode = chan_span[chan_q].electrode;
  assign chan_offset = chan_span[chan_q].gain_offset;
  assign t_level = elec_span[electrode_q].t_level;
  assign c_level = elec_span[electrode_q].c_level;
  assign charge_level = charge_span[electrode_q];
  assign index = unit_q[UnitW-1:FracW];
  assign high_index = (index == IndexW'(LoudPoints - 1)) ? index : index + 1'b1;

  // Window fraction
  logic signed [ AccW-1:0] win_scaled;
  logic        [UnitW-1:0] unit_clamped;

  assign win_scaled = acc_q >>> WinShift;

  always_comb begin
    if (win_scaled < 0) begin
      unit_clamped = '0;
    end else if (win_scaled > $signed(AccW'(UnitOne))) begin
      unit_clamped = UnitW'(UnitOne);
    end else begin
      unit_clamped = UnitW'(win_scaled);
    end
  end

  // Interpolated loudness and raw level
  logic        [MultiplierW-1:0] loudness;
  logic signed [       AccW-1:0] level_rounded;
  logic signed [       RawW-1:0] level_raw;

  assign loudness = MultiplierW'((acc_q >>> FracW) + AccW'(low_point_q));
  assign level_rounded = acc_q + AccW'(1 << (LevelShift - 1));
  assign level_raw = RawW'(level_rounded >>> LevelShift) + RawW'($signed({1'b0, t_level_q}));

  // Sequencer
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      Idle: begin
        if (start_i) begin
          state_d = AddInputs;
        end
      end
      AddInputs: state_d = SubtractBase;
      SubtractBase: state_d = MulWindow;
      MulWindow: begin
        if (multiply_done) begin
          state_d = ClampWindow;
        end
      end
      ClampWindow: state_d = ReadLow;
      ReadLow: state_d = ReadHigh;
      ReadHigh: state_d = MulSegment;
      MulSegment: begin
        if (multiply_done) begin
          state_d = ReadElectrode;
        end
      end
      ReadElectrode: state_d = MulLevel;
      MulLevel: begin
        if (multiply_done) begin
          state_d = RoundLevel;
        end
      end
      RoundLevel: state_d = Finish;
      Finish: state_d = Idle;
      default: state_d = Idle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= Idle;
    end else begin
      state_q <= state_d;
    end
  end

  // Datapath
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      Idle: begin
        if (start_i) begin
          chan_q <= chan_i;
          env_q  <= env_i;
          gain_q <= gain_i;
        end
      end

      AddInputs: begin
        electrode_q <= chan_electrode;
        sum_q <= SumW'($signed({1'b0, env_q})) + SumW'(gain_q) + SumW'($signed(chan_offset));
      end

      SubtractBase: begin
        acc_q <= '0;
        multiplicand_q <= AccW'(sum_q) - AccW'($signed(map.fields.win_base));
        multiplier_q <= map.fields.win_recip;
        count_q <= '0;
        last_bit_q <= CountW'(MultiplierW - 1);
      end

      MulWindow, MulSegment, MulLevel: begin
        if (multiplier_q[0]) begin
          acc_q <= acc_q + multiplicand_q;
        end
        multiplicand_q <= multiplicand_q <<< 1;
        multiplier_q <= multiplier_q >> 1;
        count_q <= count_q + 1'b1;
      end

      ClampWindow: begin
        unit_q <= unit_clamped;
      end

      ReadLow: begin
        low_point_q <= point_span[index];
      end

      ReadHigh: begin
        acc_q <= '0;
        multiplicand_q <= AccW'($signed(
            {1'b0, point_span[high_index]}
        )) - AccW'($signed(
            {1'b0, low_point_q}
        ));
        multiplier_q <= MultiplierW'(unit_q[FracW-1:0]);
        count_q <= '0;
        last_bit_q <= CountW'(FracW - 1);
      end

      ReadElectrode: begin
        acc_q <= '0;
        multiplicand_q <= AccW'($signed({1'b0, c_level})) - AccW'($signed({1'b0, t_level}));
        multiplier_q <= loudness;
        count_q <= '0;
        last_bit_q <= CountW'(MultiplierW - 1);
        t_level_q <= t_level;
        ceiling_q <= (charge_level < c_level) ? charge_level : c_level;
        electrode_ok_q <= (electrode_q < ElecW'(NumElectrodes));
      end

      RoundLevel: begin
        if (!electrode_ok_q || level_raw < 0) begin
          level_q <= '0;
        end else if (level_raw > RawW'($signed({1'b0, ceiling_q}))) begin
          level_q <= ceiling_q;
        end else begin
          level_q <= LevelW'(level_raw);
        end
      end

      default: ;
    endcase
  end

  assign busy_o = (state_q != Idle);
  assign done_o = (state_q == Finish);
  assign electrode_o = electrode_q;
  assign level_o = level_q;

endmodule
