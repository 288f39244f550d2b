// Half-band tree that keeps the 24k, 12k and 6k streams in the history RAM
//
// Every 24 kHz input sample is written to the 24k ring, then the tree
// half-band runs over the 24k ring to give one 12k sample, and the same taps
// dilated by two run over the 12k ring to give one 6k sample. Only the
// nonzero taps are read, one per granted cycle, through a multiplier and an
// accumulator. The write index advances once all three words are stored.

module blw_fb_tree
  import blw_pkg::*;
  import blw_fb_pkg::*;
  import blw_coef_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        enable_i,
    input  logic                        sample_valid_i,
    input  logic signed [  SampleW-1:0] sample_i,
    // port a of the history RAM
    output logic                        req_o,
    output logic                        we_o,
    output logic        [HistAddrW-1:0] addr_o,
    output logic        [  SampleW-1:0] wdata_o,
    input  logic                        gnt_i,
    input  logic        [  SampleW-1:0] rdata_i,
    // index of the next sample to be written
    output logic        [RingAddrW-1:0] write_index_o,
    output logic                        busy_o
);

  localparam int unsigned Centre = TreeHbTaps / 2;
  localparam int unsigned ActiveTaps = Centre + 2;
  localparam int unsigned StepW = $clog2(ActiveTaps + 1);
  localparam int unsigned TapIndexW = $clog2(TreeHbTaps);
  localparam logic [StepW-1:0] LastStep = StepW'(ActiveTaps - 1);

  typedef enum logic [2:0] {
    StIdle,
    StWriteInput,
    StRead12k,
    StWrite12k,
    StRead6k,
    StWrite6k
  } state_e;

  state_e                            state_q;
  state_e                            state_d;
  logic signed [        SampleW-1:0] input_q;
  logic        [      RingAddrW-1:0] index_q;
  logic        [          StepW-1:0] step_q;
  logic        [      TapIndexW-1:0] tap;
  logic                              issue;
  logic                              read_q;
  logic                              first_read_q;
  logic                              last_read_q;
  logic        [      TapIndexW-1:0] read_tap_q;
  logic                              product_valid_q;
  logic                              product_first_q;
  logic                              product_last_q;
  logic signed [        SampleW-1:0] sample_q;
  logic signed [        HbCoefW-1:0] coef_q;
  logic                              sample_valid_q;
  logic                              sample_first_q;
  logic                              sample_last_q;
  logic signed [SampleW+HbCoefW-1:0] product_q;
  logic signed [       TreeAccW-1:0] acc_q;
  logic                              acc_done_q;
  logic signed [        SampleW-1:0] result;

  // Tap ROM, zero beyond the last tap so every index is defined
  function automatic logic signed [HbCoefW-1:0] tree_tap(input logic [TapIndexW-1:0] index);
    logic signed [HbCoefW-1:0] value;
    value = '0;
    for (int k = 0; k < TreeHbTaps; k++) begin
      if (index == TapIndexW'(k)) begin
        value = TreeHb[k];
      end
    end
    return value;
  endfunction

  // Tap of this step: the even taps first, then the centre
  assign tap = (step_q == LastStep) ? TapIndexW'(Centre) : TapIndexW'({step_q, 1'b0});

  // Sequencing
  always_comb begin
    state_d = state_q;
    issue   = 1'b0;
    unique case (state_q)
      StIdle: begin
        if (sample_valid_i && enable_i) begin
          state_d = StWriteInput;
        end
      end
      StWriteInput: begin
        if (gnt_i) begin
          state_d = StRead12k;
        end
      end
      StRead12k, StRead6k: begin
        issue = (step_q <= LastStep) && gnt_i;
        if (acc_done_q) begin
          state_d = (state_q == StRead12k) ? StWrite12k : StWrite6k;
        end
      end
      StWrite12k: begin
        if (gnt_i) begin
          state_d = StRead6k;
        end
      end
      StWrite6k: begin
        if (gnt_i) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      input_q <= '0;
      index_q <= '0;
      step_q  <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == StIdle && sample_valid_i) begin
        input_q <= sample_i;
      end
      if (issue) begin
        step_q <= step_q + 1'b1;
      end else if (state_d != state_q) begin
        step_q <= '0;
      end
      if (state_q == StWrite6k && gnt_i) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  // Port a requests
  always_comb begin
    req_o   = 1'b0;
    we_o    = 1'b0;
    addr_o  = '0;
    wdata_o = result;
    unique case (state_q)
      StWriteInput: begin
        req_o   = 1'b1;
        we_o    = 1'b1;
        addr_o  = {Base24k, index_q[ShortRingW-1:0]};
        wdata_o = input_q;
      end
      StRead12k: begin
        req_o  = (step_q <= LastStep);
        addr_o = {Base24k, index_q[ShortRingW-1:0] - ShortRingW'(tap)};
      end
      StWrite12k: begin
        req_o  = 1'b1;
        we_o   = 1'b1;
        addr_o = {Base12k, index_q[ShortRingW-1:0]};
      end
      StRead6k: begin
        req_o  = (step_q <= LastStep);
        addr_o = {Base12k, index_q[ShortRingW-1:0] - ShortRingW'({tap, 1'b0})};
      end
      StWrite6k: begin
        req_o  = 1'b1;
        we_o   = 1'b1;
        addr_o = {Base6k, index_q};
      end
      default: ;
    endcase
  end

  // Read, multiply, accumulate
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q          <= 1'b0;
      first_read_q    <= 1'b0;
      last_read_q     <= 1'b0;
      read_tap_q      <= '0;
      sample_valid_q  <= 1'b0;
      sample_first_q  <= 1'b0;
      sample_last_q   <= 1'b0;
      sample_q        <= '0;
      coef_q          <= '0;
      product_valid_q <= 1'b0;
      product_first_q <= 1'b0;
      product_last_q  <= 1'b0;
      product_q       <= '0;
      acc_q           <= '0;
      acc_done_q      <= 1'b0;
    end else begin
      read_q         <= issue;
      first_read_q   <= issue && (step_q == '0);
      last_read_q    <= issue && (step_q == LastStep);
      read_tap_q     <= tap;

      sample_valid_q <= read_q;
      sample_first_q <= first_read_q;
      sample_last_q  <= last_read_q;
      if (read_q) begin
        sample_q <= rdata_i;
        coef_q   <= tree_tap(read_tap_q);
      end

      product_valid_q <= sample_valid_q;
      product_first_q <= sample_first_q;
      product_last_q  <= sample_last_q;
      if (sample_valid_q) begin
        product_q <= sample_q * coef_q;
      end

      acc_done_q <= product_valid_q && product_last_q;
      if (product_valid_q) begin
        acc_q <= product_first_q ? TreeAccW'(product_q) : acc_q + TreeAccW'(product_q);
      end
    end
  end

  assign result        = tree_round(acc_q);
  assign write_index_o = index_q;
  assign busy_o        = (state_q != StIdle);

endmodule
