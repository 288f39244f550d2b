// Zero-codeword sweep of the history and coefficient RAMs after reset

module blw_fb_init
  import blw_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 blk_rst_ni,
    output logic                 hist_clear_o,
    output logic [HistAddrW-1:0] hist_addr_o,
    output logic                 coef_clear_o,
    output logic [CoefAddrW-1:0] coef_addr_o,
    output logic                 busy_o
);

  localparam logic [HistAddrW-1:0] HistLast = HistAddrW'(HistDepth - 1);
  localparam logic [CoefAddrW-1:0] CoefLast = CoefAddrW'(CoefDepth - 1);

  logic                 hist_active_q;
  logic [HistAddrW-1:0] hist_addr_q;
  logic                 coef_active_q;
  logic [CoefAddrW-1:0] coef_addr_q;

  // History sweep, restarted by either reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hist_active_q <= 1'b1;
      hist_addr_q   <= '0;
    end else if (hist_active_q) begin
      hist_addr_q <= hist_addr_q + 1'b1;
      if (hist_addr_q == HistLast) begin
        hist_active_q <= 1'b0;
      end
    end
  end

  // Coefficient sweep, block reset only so a soft reset keeps the taps
  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      coef_active_q <= 1'b1;
      coef_addr_q   <= '0;
    end else if (coef_active_q) begin
      coef_addr_q <= coef_addr_q + 1'b1;
      if (coef_addr_q == CoefLast) begin
        coef_active_q <= 1'b0;
      end
    end
  end

  assign hist_clear_o = hist_active_q;
  assign hist_addr_o  = hist_addr_q;
  assign coef_clear_o = coef_active_q;
  assign coef_addr_o  = coef_addr_q;
  assign busy_o       = hist_active_q || coef_active_q;

endmodule
