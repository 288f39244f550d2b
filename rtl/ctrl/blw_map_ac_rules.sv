// Acoustic rules of the map checker

module blw_map_ac_rules
  import blw_pkg::*;
#(
    localparam int unsigned BandW = $clog2(AcBands)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Only part of the acoustic fields is bounded by rules
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_ac_t             ac_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                mpo_bad_o,
    output logic                gain_bad_o,
    output logic    [BandW-1:0] gain_band_o,
    output logic                delay_bad_o,
    output logic                xover_bad_o
);

  localparam logic [AcMpoW-1:0] MpoCeiling = AcMpoW'(AcMpoCeiling);
  localparam logic signed [GainW-1:0] GainMax = GainW'(AcGainMax);
  localparam logic [AcAlignAddrW-1:0] AlignMax = AcAlignAddrW'(AcAlignMax);

  logic mpo_bad;
  logic gain_bad;
  logic [BandW-1:0] gain_band;
  logic delay_bad;
  logic xover_bad;

  // Gain rule reports the lowest band over the limit
  always_comb begin
    gain_bad  = 1'b0;
    gain_band = '0;
    for (int b = AcBands - 1; b >= 0; b--) begin
      if (ac_i.band[b].gain > GainMax) begin
        gain_bad  = 1'b1;
        gain_band = BandW'(b);
      end
    end
  end

  assign mpo_bad   = (ac_i.mpo == '0) || (ac_i.mpo > MpoCeiling);
  assign delay_bad = (ac_i.afc_bulk == '0) || (ac_i.align_delay > AlignMax);
  assign xover_bad = !((ac_i.xover[0] < ac_i.xover[1]) && (ac_i.xover[1] < ac_i.xover[2]));

  // The staging bank holds still during a check, so one register stage costs nothing
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mpo_bad_o   <= 1'b0;
      gain_bad_o  <= 1'b0;
      gain_band_o <= '0;
      delay_bad_o <= 1'b0;
      xover_bad_o <= 1'b0;
    end else begin
      mpo_bad_o   <= ac_i.enable && mpo_bad;
      gain_bad_o  <= ac_i.enable && gain_bad;
      gain_band_o <= gain_band;
      delay_bad_o <= ac_i.enable && delay_bad;
      xover_bad_o <= ac_i.enable && xover_bad;
    end
  end

endmodule
