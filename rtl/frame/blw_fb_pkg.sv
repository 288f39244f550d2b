// Filterbank internal types and widths

package blw_fb_pkg;

  import blw_pkg::*;

  // Who issued a RAM read, carried with the read to its decode
  typedef enum logic [2:0] {
    ReadMac   = 3'd0,
    ReadHost  = 3'd1,
    ReadScrub = 3'd2,
    ReadTree  = 3'd3,
    ReadFit   = 3'd4
  } read_source_e;

  // Coefficient RAM words: the filter taps, then the fitted feedback paths
  localparam int unsigned CoefWords = FitPathBase + FitPathWords;
  localparam int unsigned FitIndexW = $clog2(FitPathWords);

  function automatic logic is_fit_word(input logic [CoefAddrW-1:0] addr);
    return addr >= CoefAddrW'(FitPathBase);
  endfunction

  function automatic logic [CoefAddrW-1:0] fit_word(input logic [FitIndexW-1:0] index);
    return CoefAddrW'(FitPathBase) + CoefAddrW'(index);
  endfunction

  function automatic logic [FitIndexW-1:0] fit_index(input logic [CoefAddrW-1:0] addr);
    return FitIndexW'(addr - CoefAddrW'(FitPathBase));
  endfunction

  // History buffer bases and address arithmetic
  localparam int unsigned RingAddrW = 9;
  localparam int unsigned ShortRingW = 8;
  localparam logic [1:0] Base24k = 2'b00;
  localparam logic [1:0] Base12k = 2'b01;
  localparam logic Base6k = 1'b1;

  // MAC pre-add, products and output scaling. A full-scale band-centre tone sums
  // to 2^(SampleW + 15) with the committed filters, and the shift leaves it at
  // 2^(23 + FbOutFrac) whatever the sample width.
  localparam int unsigned PreAddW = SampleW + 1;
  localparam int unsigned ProductW = CoefW + PreAddW;
  localparam int unsigned MacShift = SampleW - 8 - FbOutFrac;

  // Tree scaling, Q1.17 taps
  localparam int unsigned TreeShift = 17;
  localparam int unsigned TreeAccW = SampleW + 24;

  // Event argument: RAM in [23:22], word address in [11:0]
  function automatic logic [EventArgW-1:0] ram_event_arg(input ram_id_e ram,
                                                         input logic [CoefAddrW-1:0] addr);
    logic [EventArgW-1:0] arg;
    arg = '0;
    arg[EventArgW-1-:2] = ram;
    arg[CoefAddrW-1:0] = addr;
    return arg;
  endfunction

  // Arithmetic shift right with round half up, then saturate
  function automatic logic signed [FbOutW-1:0] mac_round(input logic signed [MacAccW-1:0] acc);
    logic signed [MacAccW-1:0] shifted;
    logic signed [ FbOutW-1:0] result;
    shifted = (acc + (MacAccW'(1) << (MacShift - 1))) >>> MacShift;
    if (shifted > MacAccW'(2 ** (FbOutW - 1) - 1)) begin
      result = {1'b0, {(FbOutW - 1) {1'b1}}};
    end else if (shifted < -MacAccW'(2 ** (FbOutW - 1))) begin
      result = {1'b1, {(FbOutW - 1) {1'b0}}};
    end else begin
      result = shifted[FbOutW-1:0];
    end
    return result;
  endfunction

  function automatic logic signed [SampleW-1:0] tree_round(input logic signed [TreeAccW-1:0] acc);
    logic signed [TreeAccW-1:0] shifted;
    logic signed [ SampleW-1:0] result;
    shifted = (acc + (TreeAccW'(1) << (TreeShift - 1))) >>> TreeShift;
    if (shifted > TreeAccW'(2 ** (SampleW - 1) - 1)) begin
      result = {1'b0, {(SampleW - 1) {1'b1}}};
    end else if (shifted < -TreeAccW'(2 ** (SampleW - 1))) begin
      result = {1'b1, {(SampleW - 1) {1'b0}}};
    end else begin
      result = shifted[SampleW-1:0];
    end
    return result;
  endfunction

endpackage
