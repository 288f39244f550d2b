// RAM scrubber: walks the coefficient RAM and then the history RAM through the scrub port.
// Each word is read after a programmable gap. The responder writes a corrected word
// back by itself in the answer cycle, unless the word changed since the read, so the
// scrubber only counts the correction and moves on. A double error is reported as a
// fault with its RAM and address, except in a fitted-path word, where the responder
// marks the word bad and the electric path must not see a fault.

module blw_scrubber
  import blw_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    enable_i,
    input  logic    [         15:0] gap_i,
    input  logic                    abort_i,
    output logic                    req_o,
    input  logic                    gnt_i,
    output logic                    we_o,
    output ram_id_e                 ram_o,
    output logic    [CoefAddrW-1:0] addr_o,
    output logic    [CoefDataW-1:0] wdata_o,
    input  logic                    rvalid_i,
    input  logic    [CoefDataW-1:0] rdata_i,
    input  logic                    corrected_i,
    input  logic                    uncorrectable_i,
    output logic    [         15:0] corrected_count_o,
    output logic    [         15:0] sweep_count_o,
    output logic                    corrected_o,
    output logic                    double_o,
    output logic    [EventArgW-1:0] location_o
);

  localparam logic [CoefAddrW-1:0] CoefLast = CoefAddrW'(FitPathBase + FitPathWords - 1);
  localparam logic [CoefAddrW-1:0] FitPathFirst = CoefAddrW'(FitPathBase);
  localparam logic [CoefAddrW-1:0] HistLast = CoefAddrW'(HistDepth - 1);

  typedef enum logic [2:0] {
    StGap,
    StRead,
    StWait,
    StNext
  } state_e;

  state_e state_q;
  logic [15:0] gap_q;
  ram_id_e ram_q;
  logic [CoefAddrW-1:0] addr_q;
  logic [15:0] corrected_count_q;
  logic [15:0] sweep_count_q;
  logic corrected_q;
  logic double_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q           <= StGap;
      gap_q             <= '0;
      ram_q             <= RamCoef;
      addr_q            <= '0;
      corrected_count_q <= '0;
      sweep_count_q     <= '0;
      corrected_q       <= 1'b0;
      double_q          <= 1'b0;
    end else begin
      corrected_q <= 1'b0;
      double_q    <= 1'b0;
      if (abort_i) begin
        // The responder is in reset, so the word is read again afterwards
        state_q <= StGap;
        gap_q   <= '0;
      end else begin
        case (state_q)
          StGap: begin
            if (enable_i) begin
              if (gap_q >= gap_i) begin
                state_q <= StRead;
              end else begin
                gap_q <= gap_q + 1'b1;
              end
            end
          end

          StRead: begin
            if (gnt_i) begin
              state_q <= StWait;
            end
          end

          StWait: begin
            if (rvalid_i) begin
              state_q <= StNext;
              if (uncorrectable_i) begin
                double_q <= !((ram_q == RamCoef) && (addr_q >= FitPathFirst));
              end else if (corrected_i) begin
                corrected_q <= 1'b1;
                if (corrected_count_q != '1) begin
                  corrected_count_q <= corrected_count_q + 1'b1;
                end
              end
            end
          end

          StNext: begin
            state_q <= StGap;
            gap_q   <= '0;
            if ((ram_q == RamCoef) && (addr_q == CoefLast)) begin
              ram_q  <= RamHist;
              addr_q <= '0;
            end else if ((ram_q == RamHist) && (addr_q == HistLast)) begin
              ram_q         <= RamCoef;
              addr_q        <= '0;
              sweep_count_q <= sweep_count_q + 1'b1;
            end else begin
              addr_q <= addr_q + 1'b1;
            end
          end

          default: state_q <= StGap;
        endcase
      end
    end
  end

  // Reads only; the write-back belongs to the responder
  assign req_o             = (state_q == StRead);
  assign we_o              = 1'b0;
  assign ram_o             = ram_q;
  assign addr_o            = addr_q;
  assign wdata_o           = '0;
  assign corrected_count_o = corrected_count_q;
  assign sweep_count_o     = sweep_count_q;
  assign corrected_o       = corrected_q;
  assign double_o          = double_q;
  assign location_o        = {ram_q, {(EventArgW - CoefAddrW - 2) {1'b0}}, addr_q};

  logic unused_rdata;
  assign unused_rdata = ^rdata_i;

endmodule
