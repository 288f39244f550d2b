// Cover points of the I2S resampler

module blw_cover_resamp #(
    parameter int unsigned PeriodCycles = 2560
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic running_i,
    input logic slip_i,
    input logic slip_drop_i
);

  // Rate window. We time a run of codec words against the read period, long enough that
  // 100 ppm is at least 13 cycles, far above the one cycle of timing noise on a push.
  localparam int unsigned RateSpan = 1 << 17;
  localparam int unsigned RateWords = (RateSpan + PeriodCycles - 1) / PeriodCycles;
  localparam int unsigned RateCycles = RateWords * PeriodCycles;
  localparam int unsigned RateTolerance = RateCycles / 10_000;
  localparam int unsigned RateWordsW = $clog2(RateWords + 1);
  localparam int unsigned RateCyclesW = $clog2(RateCycles) + 2;

  logic [RateWordsW-1:0] words_q;
  logic [RateCyclesW-1:0] cycles_q;
  logic clean_q;
  logic window_end;
  logic off_rate;

  assign window_end = push_i && running_i && (words_q == RateWordsW'(RateWords));
  assign off_rate = (cycles_q > RateCyclesW'(RateCycles + RateTolerance)) ||
      (cycles_q < RateCyclesW'(RateCycles - RateTolerance));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      words_q  <= '0;
      cycles_q <= '0;
      clean_q  <= 1'b0;
    end else if (!running_i) begin
      words_q <= '0;
      clean_q <= 1'b0;
    end else if (push_i && ((words_q == '0) || window_end)) begin
      words_q  <= RateWordsW'(1);
      cycles_q <= RateCyclesW'(1);
      clean_q  <= 1'b1;
    end else begin
      if (push_i) begin
        words_q <= words_q + 1'b1;
      end
      if (cycles_q != '1) begin
        cycles_q <= cycles_q + 1'b1;
      end
      if (slip_i || slip_drop_i) begin
        clean_q <= 1'b0;
      end
    end
  end

  cov_resamp_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !running_i ##1 running_i);

  cov_resamp_off_rate :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_end && off_rate && clean_q && !slip_i && !slip_drop_i);

endmodule

bind blw_i2s_resamp blw_cover_resamp #(
    .PeriodCycles(PeriodCycles)
) u_cover_resamp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (push_i),
    .running_i  (running_q),
    .slip_i     (slip_o),
    .slip_drop_i(slip_drop_o)
);
