// Fourth-order one-bit sigma-delta modulator of the receiver, one update per PDM rise
// enable. A counter measures each bit in cycles, and the input and every feedback term
// are weighted by that length, so a follower's 19 and 21-cycle periods are shaped like
// quantization noise. Each update runs as a five-cycle pipeline of single adds, and an
// update that would carry an integrator past its limit is reported as an overload.

module blw_rcv_sdm
  import blw_pkg::*;
  import blw_rcv_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      mute_i,
    input  logic                      rise_en_i,
    input  logic                      sample_valid_i,
    input  logic signed [SampleW-1:0] sample_i,
    output logic signed [SampleW-1:0] input_o,
    output logic                      bit_o,
    output logic                      overload_o
);

  localparam int unsigned LengthNominal = PdmDiv;
  localparam int unsigned LengthShort = PdmDiv - 1;
  localparam int unsigned LengthLong = PdmDiv + 1;
  localparam int unsigned LengthW = $clog2(LengthLong + 1);
  localparam int unsigned SumW = RcvSdmW + 2;
  localparam int unsigned UpdateStages = 5;

  typedef enum logic [1:0] {
    WeightShort   = 2'd0,
    WeightNominal = 2'd1,
    WeightLong    = 2'd2
  } weight_e;

  logic signed [SampleW-1:0] input_q;
  logic [LengthW-1:0] length_q;
  logic [UpdateStages-1:0] stage_q;

  logic signed [SampleW-1:0] take_input_q;
  weight_e take_weight_q;
  logic take_bit_q;
  logic signed [RcvSdmW-1:0] times20_q;
  logic signed [RcvSdmW-1:0] weighted_q;
  logic signed [RcvSdmW-1:0] delta_q[RcvSdmOrder];
  logic signed [RcvSdmW-1:0] state_q[RcvSdmOrder];
  logic bit_q;
  logic overload_q;

  weight_e weight;
  logic signed [SumW-1:0] sum[RcvSdmOrder];
  logic [RcvSdmOrder-1:0] over_high;
  logic [RcvSdmOrder-1:0] over_low;
  logic overload;

  // Input register
  // A mute clears it in the next cycle, whatever the interpolator holds.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || mute_i) begin
      input_q <= '0;
    end else if (sample_valid_i) begin
      input_q <= sample_i;
    end
  end

  // Bit length in cycles
  // Every length from 21 up weighs the same, so the count stops there.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      length_q <= LengthW'(LengthNominal);
    end else if (rise_en_i) begin
      length_q <= LengthW'(1);
    end else if (length_q != LengthW'(LengthLong)) begin
      length_q <= length_q + 1'b1;
    end
  end

  always_comb begin
    if (length_q <= LengthW'(LengthShort)) begin
      weight = WeightShort;
    end else if (length_q >= LengthW'(LengthLong)) begin
      weight = WeightLong;
    end else begin
      weight = WeightNominal;
    end
  end

  // Update pipeline
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[UpdateStages-2:0], rise_en_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      take_input_q  <= '0;
      take_weight_q <= WeightNominal;
      take_bit_q    <= 1'b0;
    end else if (rise_en_i) begin
      take_input_q  <= input_q;
      take_weight_q <= weight;
      take_bit_q    <= bit_q;
    end
  end

  // The feedback sign is that of the bit being closed: a 1 subtracts. The table has three
  // columns, so the unused weight code reads the nominal one rather than past the end.
  function automatic logic signed [RcvSdmW-1:0] feedback(input logic [1:0] stage, input weight_e w,
                                                         input logic b);
    logic signed [RcvSdmW-1:0] value;
    unique case (w)
      WeightShort: value = RcvSdmFeedback[stage][WeightShort];
      WeightLong:  value = RcvSdmFeedback[stage][WeightLong];
      default:     value = RcvSdmFeedback[stage][WeightNominal];
    endcase
    return b ? -value : value;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      times20_q  <= '0;
      weighted_q <= '0;
      for (int j = 0; j < RcvSdmOrder; j++) begin
        delta_q[j] <= '0;
      end
    end else begin
      if (stage_q[0]) begin
        times20_q <= (RcvSdmW'(take_input_q) <<< 4) + (RcvSdmW'(take_input_q) <<< 2);
        for (int j = 1; j < RcvSdmOrder; j++) begin
          delta_q[j] <= (state_q[j-1] >>> RcvSdmShift[j-1]) +
              feedback(2'(j), take_weight_q, take_bit_q);
        end
      end
      if (stage_q[1]) begin
        unique case (take_weight_q)
          WeightShort: weighted_q <= times20_q - RcvSdmW'(take_input_q);
          WeightLong:  weighted_q <= times20_q + RcvSdmW'(take_input_q);
          default:     weighted_q <= times20_q;
        endcase
      end
      if (stage_q[2]) begin
        delta_q[0] <= weighted_q + feedback(2'd0, take_weight_q, take_bit_q);
      end
    end
  end

  // Integrators
  always_comb begin
    for (int j = 0; j < RcvSdmOrder; j++) begin
      sum[j] = SumW'(state_q[j]) + SumW'(delta_q[j]);
      over_high[j] = sum[j] > SumW'(RcvSdmLimit[j]);
      over_low[j] = sum[j] < -SumW'(RcvSdmLimit[j]);
    end
  end

  // A fourth-order loop pushed to its limits settles into a limit cycle of its own (with
  // plain clamps it stayed there for about 150 slots with zero input), so an update
  // that would pass any limit clears all four integrators instead.
  assign overload = (over_high | over_low) != '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      for (int j = 0; j < RcvSdmOrder; j++) begin
        state_q[j] <= '0;
      end
      overload_q <= 1'b0;
    end else begin
      overload_q <= stage_q[3] && overload;
      if (stage_q[3]) begin
        for (int j = 0; j < RcvSdmOrder; j++) begin
          state_q[j] <= overload ? '0 : RcvSdmW'(sum[j]);
        end
      end
    end
  end

  // Quantizer
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      bit_q <= 1'b0;
    end else if (stage_q[4]) begin
      bit_q <= !state_q[RcvSdmOrder-1][RcvSdmW-1];
    end
  end

  assign input_o    = input_q;
  assign bit_o      = bit_q;
  assign overload_o = overload_q;

endmodule
