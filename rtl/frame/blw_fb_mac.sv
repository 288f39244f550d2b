// Shared complex MAC that walks all 24 channels once per pass
//
// The filters are linear phase, so tap 127 - j is the conjugate of tap j and
// only taps 0 to 63 are stored. Each cycle we read one stored tap and the two
// history samples that share it, one on each port of the history RAM, pre-add
// them (sum for the real part, difference for the imaginary part) and feed the
// two multipliers. A channel therefore takes 64 cycles. Each channel's sum is
// rounded into a small output FIFO, and a channel starts only when the FIFO
// has room reserved for its result, so backpressure never stalls the pipeline.

module blw_fb_mac
  import blw_pkg::*;
  import blw_fb_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  logic       [   RingAddrW-1:0] newest_i,
    input  stream_e    [ NumChannels-1:0] stream_sel_i,
    input  logic                          hold_i,
    // reads
    output logic                          coef_req_o,
    output logic       [CoefRamAddrW-1:0] coef_addr_o,
    output logic                          hist_req_o,
    output logic       [   HistAddrW-1:0] hist_near_addr_o,
    output logic       [   HistAddrW-1:0] hist_far_addr_o,
    input  logic       [   CoefDataW-1:0] coef_data_i,
    input  logic       [     SampleW-1:0] hist_near_data_i,
    input  logic       [     SampleW-1:0] hist_far_data_i,
    // results
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    output logic       [       ChanW-1:0] out_chan_o,
    output logic                          out_last_o,
    output fb_result_t                    out_data_o,
    output logic                          busy_o
);

  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutW = ChanW + 2 * FbOutW;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  localparam logic [ChanW-1:0] LastChan = ChanW'(NumChannels - 1);
  localparam logic [CoefTapW-1:0] LastTap = CoefTapW'(CoefTaps - 1);

  logic                                 active_q;
  logic        [             ChanW-1:0] chan_q;
  logic        [          CoefTapW-1:0] tap_q;
  logic        [         RingAddrW-1:0] newest_q;
  stream_e     [       NumChannels-1:0] streams_q;
  logic        [           CreditW-1:0] credit_q;
  stream_e                              stream;
  logic        [              TapW-1:0] near_tap;
  logic        [              TapW-1:0] far_tap;
  logic                                 issue;
  logic                                 out_take;
  logic                                 read_valid_q;
  logic                                 read_first_q;
  logic                                 read_last_q;
  logic        [             ChanW-1:0] read_chan_q;
  logic                                 data_valid_q;
  logic                                 data_first_q;
  logic                                 data_last_q;
  logic        [             ChanW-1:0] data_chan_q;
  logic signed [             CoefW-1:0] coef_re_q;
  logic signed [             CoefW-1:0] coef_im_q;
  logic signed [           SampleW-1:0] near_q;
  logic signed [           SampleW-1:0] far_q;
  logic                                 sum_valid_q;
  logic                                 sum_first_q;
  logic                                 sum_last_q;
  logic        [             ChanW-1:0] sum_chan_q;
  logic signed [             CoefW-1:0] sum_coef_re_q;
  logic signed [             CoefW-1:0] sum_coef_im_q;
  logic signed [           PreAddW-1:0] sum_q;
  logic signed [           PreAddW-1:0] diff_q;
  logic                                 product_valid_q;
  logic                                 product_first_q;
  logic                                 product_last_q;
  logic        [             ChanW-1:0] product_chan_q;
  logic signed [          ProductW-1:0] product_re_q;
  logic signed [          ProductW-1:0] product_im_q;
  logic signed [           MacAccW-1:0] acc_re_q;
  logic signed [           MacAccW-1:0] acc_im_q;
  logic                                 acc_done_q;
  logic        [             ChanW-1:0] acc_chan_q;
  logic                                 fifo_full;
  logic                                 fifo_empty;
  logic        [$clog2(OutDepth+1)-1:0] fifo_level;
  logic        [              OutW-1:0] fifo_wdata;
  logic        [              OutW-1:0] fifo_rdata;

  // History word of tap j of a 128-tap filter: newest - stride * j in the stream's ring
  function automatic logic [HistAddrW-1:0] hist_address(
      input stream_e which, input logic [RingAddrW-1:0] newest, input logic [TapW-1:0] tap);
    logic [ShortRingW-1:0] ring_short;
    logic [ RingAddrW-1:0] ring_long;
    logic [ HistAddrW-1:0] address;
    unique case (which)
      Stream12k: begin
        ring_short = newest[ShortRingW-1:0] - {tap, 1'b0};
        address    = {Base12k, ring_short};
      end
      Stream6k: begin
        ring_long = newest - {tap, 2'b00};
        address   = {Base6k, ring_long};
      end
      default: begin
        ring_short = newest[ShortRingW-1:0] - {1'b0, tap};
        address    = {Base24k, ring_short};
      end
    endcase
    return address;
  endfunction

  // Sequencer, gated at each channel's first tap by a reserved output slot
  assign issue = active_q && !hold_i && ((tap_q != '0) || (credit_q != '0));
  assign out_take = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      chan_q    <= '0;
      tap_q     <= '0;
      newest_q  <= '0;
      streams_q <= {NumChannels{Stream24k}};
      credit_q  <= CreditW'(OutDepth);
    end else begin
      if (start_i) begin
        active_q  <= 1'b1;
        chan_q    <= '0;
        tap_q     <= '0;
        newest_q  <= newest_i;
        streams_q <= stream_sel_i;
      end else if (issue) begin
        tap_q <= tap_q + 1'b1;
        if (tap_q == LastTap) begin
          if (chan_q == LastChan) begin
            active_q <= 1'b0;
          end else begin
            chan_q <= chan_q + 1'b1;
          end
        end
      end
      credit_q <= credit_q - CreditW'(issue && tap_q == '0) + CreditW'(out_take);
    end
  end

  // Read addresses. The far tap 127 - j is the bitwise complement of j in 7 bits.
  always_comb begin
    stream = Stream24k;
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (chan_q == ChanW'(chan)) begin
        stream = streams_q[chan];
      end
    end
  end

  assign near_tap         = {1'b0, tap_q};
  assign far_tap          = ~near_tap;
  assign coef_req_o       = issue;
  assign coef_addr_o      = {chan_q, tap_q};
  assign hist_req_o       = issue;
  assign hist_near_addr_o = hist_address(stream, newest_q, near_tap);
  assign hist_far_addr_o  = hist_address(stream, newest_q, far_tap);

  // Pipeline control
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_valid_q    <= 1'b0;
      read_first_q    <= 1'b0;
      read_last_q     <= 1'b0;
      read_chan_q     <= '0;
      data_valid_q    <= 1'b0;
      data_first_q    <= 1'b0;
      data_last_q     <= 1'b0;
      data_chan_q     <= '0;
      sum_valid_q     <= 1'b0;
      sum_first_q     <= 1'b0;
      sum_last_q      <= 1'b0;
      sum_chan_q      <= '0;
      product_valid_q <= 1'b0;
      product_first_q <= 1'b0;
      product_last_q  <= 1'b0;
      product_chan_q  <= '0;
      acc_done_q      <= 1'b0;
      acc_chan_q      <= '0;
    end else begin
      read_valid_q    <= issue;
      read_first_q    <= (tap_q == '0);
      read_last_q     <= (tap_q == LastTap);
      read_chan_q     <= chan_q;
      data_valid_q    <= read_valid_q;
      data_first_q    <= read_first_q;
      data_last_q     <= read_last_q;
      data_chan_q     <= read_chan_q;
      sum_valid_q     <= data_valid_q;
      sum_first_q     <= data_first_q;
      sum_last_q      <= data_last_q;
      sum_chan_q      <= data_chan_q;
      product_valid_q <= sum_valid_q;
      product_first_q <= sum_first_q;
      product_last_q  <= sum_last_q;
      product_chan_q  <= sum_chan_q;
      acc_done_q      <= product_valid_q && product_last_q;
      if (product_valid_q && product_last_q) begin
        acc_chan_q <= product_chan_q;
      end
    end
  end

  // Datapath registers, qualified by the valids above: decoded read, pre-add,
  // multiply, accumulate
  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      coef_re_q <= coef_data_i[CoefW-1:0];
      coef_im_q <= coef_data_i[CoefDataW-1:CoefW];
      near_q    <= hist_near_data_i;
      far_q     <= hist_far_data_i;
    end
    if (data_valid_q) begin
      sum_coef_re_q <= coef_re_q;
      sum_coef_im_q <= coef_im_q;
      sum_q         <= PreAddW'(near_q) + PreAddW'(far_q);
      diff_q        <= PreAddW'(near_q) - PreAddW'(far_q);
    end
    if (sum_valid_q) begin
      product_re_q <= sum_coef_re_q * sum_q;
      product_im_q <= sum_coef_im_q * diff_q;
    end
    if (product_valid_q) begin
      acc_re_q <= product_first_q ? MacAccW'(product_re_q) : acc_re_q + MacAccW'(product_re_q);
      acc_im_q <= product_first_q ? MacAccW'(product_im_q) : acc_im_q + MacAccW'(product_im_q);
    end
  end

  // Output FIFO
  assign fifo_wdata = {acc_chan_q, mac_round(acc_re_q), mac_round(acc_im_q)};

  blw_fifo #(
      .Width(OutW),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (acc_done_q),
      .wdata_i(fifo_wdata),
      .full_o (fifo_full),
      .pop_i  (out_take),
      .rdata_o(fifo_rdata),
      .empty_o(fifo_empty),
      .level_o(fifo_level)
  );

  assign out_valid_o = !fifo_empty;
  assign out_chan_o  = fifo_rdata[OutW-1-:ChanW];
  assign out_last_o  = (out_chan_o == LastChan);
  assign out_data_o  = fb_result_t'(fifo_rdata[2*FbOutW-1:0]);

  // Full and level are covered by the credit count
  logic unused_fifo;
  assign unused_fifo = ^{fifo_full, fifo_level};

  assign busy_o = active_q || read_valid_q || data_valid_q || sum_valid_q || product_valid_q
      || acc_done_q || !fifo_empty;

endmodule
