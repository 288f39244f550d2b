module blw_mac_reads_formal
  import blw_pkg::*;
  import blw_fb_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      start_i,
    input logic    [  RingAddrW-1:0] newest_i,
    input stream_e [NumChannels-1:0] stream_sel_i,
    input logic                      hold_i,
    input logic    [  CoefDataW-1:0] coef_data_i,
    input logic    [    SampleW-1:0] hist_near_data_i,
    input logic    [    SampleW-1:0] hist_far_data_i,
    input logic                      out_ready_i
);

  localparam int unsigned TapCount = FirTaps / 2;

  logic                          coef_req;
  logic       [CoefRamAddrW-1:0] coef_addr;
  logic                          hist_req;
  logic       [   HistAddrW-1:0] near_addr;
  logic       [   HistAddrW-1:0] far_addr;
  logic                          out_valid;
  logic       [       ChanW-1:0] out_chan;
  logic                          out_last;
  fb_result_t                    out_data;
  logic                          busy;

  blw_fb_mac u_mac (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .newest_i        (newest_i),
      .stream_sel_i    (stream_sel_i),
      .hold_i          (hold_i),
      .coef_req_o      (coef_req),
      .coef_addr_o     (coef_addr),
      .hist_req_o      (hist_req),
      .hist_near_addr_o(near_addr),
      .hist_far_addr_o (far_addr),
      .coef_data_i     (coef_data_i),
      .hist_near_data_i(hist_near_data_i),
      .hist_far_data_i (hist_far_data_i),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready_i),
      .out_chan_o      (out_chan),
      .out_last_o      (out_last),
      .out_data_o      (out_data),
      .busy_o          (busy)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Control refuses the stream code 3
  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      assume (stream_sel_i[chan] != stream_e'(2'd3));
    end
  end

  // Own count of the reads of a pass: 64 per channel, channels in order, streams as
  // latched at the start
  logic                           active_q;
  logic    [           ChanW-1:0] chan_q;
  logic    [$clog2(TapCount)-1:0] reads_q;
  stream_e [     NumChannels-1:0] streams_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      chan_q   <= '0;
      reads_q  <= '0;
    end else if (start_i) begin
      active_q  <= 1'b1;
      chan_q    <= '0;
      reads_q   <= '0;
      streams_q <= stream_sel_i;
    end else if (hist_req) begin
      reads_q <= reads_q + 1'b1;
      if (reads_q == '1) begin
        chan_q <= chan_q + 1'b1;
        if (chan_q == ChanW'(NumChannels - 1)) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // Buffer of a stream: 24k in words 0 to 255, 12k in 256 to 511, 6k in 512 to 1023
  function automatic logic in_buffer(input stream_e which, input logic [HistAddrW-1:0] address);
    unique case (which)
      Stream12k: in_buffer = address[HistAddrW-1-:2] == Base12k;
      Stream6k:  in_buffer = address[HistAddrW-1] == Base6k;
      default:   in_buffer = address[HistAddrW-1-:2] == Base24k;
    endcase
  endfunction

  stream_e stream;

  assign stream = streams_q[chan_q];

  // The count above and the MAC's own sequencer agree in every reachable state. These
  // helper assertions keep the induction away from states that no trace reaches.
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      active_a : assert (u_mac.active_q == active_q);
      chan_range_a : assert (!active_q || chan_q < ChanW'(NumChannels));
      if (active_q) begin
        chan_a : assert (u_mac.chan_q == chan_q);
        tap_a : assert (u_mac.tap_q == reads_q);
        streams_a : assert (u_mac.streams_q == streams_q);
      end
    end
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      read_in_pass_a : assert (!hist_req || active_q);
      pair_distinct_a : assert (!hist_req || near_addr != far_addr);
      near_in_buffer_a : assert (!hist_req || in_buffer(stream, near_addr));
      far_in_buffer_a : assert (!hist_req || in_buffer(stream, far_addr));
    end
  end

  // Reachable cases
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      read_6k_c : cover (hist_req && stream == Stream6k && chan_q == ChanW'(1));
      read_12k_c : cover (hist_req && stream == Stream12k && reads_q == '1);
      hold_c : cover (active_q && hold_i && reads_q == 6'd5 && chan_q == ChanW'(1));
    end
  end

  logic unused;
  assign unused = ^{coef_req, coef_addr, out_valid, out_chan, out_last, out_data, busy};

endmodule
