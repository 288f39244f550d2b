// History reads of the paired-tap MAC: two distinct words inside the channel's buffer

module blw_fb_mac_formal_chk
  import blw_pkg::*;
  import blw_fb_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      start_i,
    input stream_e [NumChannels-1:0] stream_sel_i,
    input logic                      hist_req_o,
    input logic    [  HistAddrW-1:0] hist_near_addr_o,
    input logic    [  HistAddrW-1:0] hist_far_addr_o
);

  localparam int unsigned ReadW = $clog2(FirTaps / 2);

  // Own count of the reads of a pass, with the streams latched at its start
  logic                      active_q;
  logic    [      ChanW-1:0] chan_q;
  logic    [      ReadW-1:0] reads_q;
  stream_e [NumChannels-1:0] streams_q;
  stream_e                   stream;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      chan_q    <= '0;
      reads_q   <= '0;
      streams_q <= {NumChannels{Stream24k}};
    end else if (start_i) begin
      active_q  <= 1'b1;
      chan_q    <= '0;
      reads_q   <= '0;
      streams_q <= stream_sel_i;
    end else if (hist_req_o) begin
      reads_q <= reads_q + 1'b1;
      if (reads_q == '1) begin
        chan_q <= chan_q + 1'b1;
        if (chan_q == ChanW'(NumChannels - 1)) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  assign stream = (chan_q < ChanW'(NumChannels)) ? streams_q[chan_q] : Stream24k;

  // Buffer of a stream: 24k in words 0 to 255, 12k in 256 to 511, 6k in 512 to 1023
  function automatic logic in_buffer(input stream_e which, input logic [HistAddrW-1:0] address);
    unique case (which)
      Stream12k: in_buffer = address[HistAddrW-1-:2] == Base12k;
      Stream6k:  in_buffer = address[HistAddrW-1] == Base6k;
      default:   in_buffer = address[HistAddrW-1-:2] == Base24k;
    endcase
  endfunction

  mac_read_in_pass_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hist_req_o |-> active_q)
  else $error("%m: history read outside a pass");

  mac_pair_distinct_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_req_o |-> hist_near_addr_o != hist_far_addr_o)
  else $error("%m: both history ports read word %0d", hist_near_addr_o);

  mac_pair_in_buffer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hist_req_o |-> in_buffer(
      stream, hist_near_addr_o
  ) && in_buffer(
      stream, hist_far_addr_o
  ))
  else
    $error(
        "%m: channel %0d reads words %0d and %0d outside its stream %0d",
        chan_q,
        hist_near_addr_o,
        hist_far_addr_o,
        stream
    );

endmodule

bind blw_fb_mac blw_fb_mac_formal_chk u_fb_mac_formal_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_i         (start_i),
    .stream_sel_i    (stream_sel_i),
    .hist_req_o      (hist_req_o),
    .hist_near_addr_o(hist_near_addr_o),
    .hist_far_addr_o (hist_far_addr_o)
);
