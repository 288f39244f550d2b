// Assertions on blw_envelope

module blw_envelope_chk
  import blw_pkg::*;
#(
    parameter int unsigned CreditW = 5,
    parameter int unsigned BufferDepth = 16
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      in_valid_i,
    input logic                      in_ready_i,
    input logic        [  ChanW-1:0] in_chan_i,
    input logic                      in_last_i,
    input fb_result_t                in_data_i,
    input logic                      out_valid_i,
    input logic                      out_ready_i,
    input logic        [  ChanW-1:0] out_chan_i,
    input logic                      out_last_i,
    input env_result_t               out_data_i,
    input logic        [CreditW-1:0] credit_i,
    input logic                      tag_push_i,
    input logic                      tag_full_i,
    input logic                      tag_pop_i,
    input logic                      tag_empty_i,
    input logic                      record_push_i,
    input logic                      record_full_i
);

  // Half the log2 of 2 * (2^(FbOutW-1))^2 less the fraction offset, from a saturated result
  localparam logic [LogW-1:0] EnvMax =
      LogW'(((FbOutW - FbOutFrac) << LogFrac) - (1 << (LogFrac - 1)));

  // Channel streams
  blw_chan_stream_chk #(
      .DataT(fb_result_t),
      .Label("input")
  ) u_in_stream_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_i),
      .ready_i(in_ready_i),
      .chan_i (in_chan_i),
      .last_i (in_last_i),
      .data_i (in_data_i)
  );

  blw_chan_stream_chk #(
      .DataT(env_result_t),
      .Label("output")
  ) u_out_stream_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(out_valid_i),
      .ready_i(out_ready_i),
      .chan_i (out_chan_i),
      .last_i (out_last_i),
      .data_i (out_data_i)
  );

  // Buffers
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_i <= CreditW'(BufferDepth))
  else $error("%m: credit count above buffer depth");

  a_tag_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_push_i |-> !tag_full_i)
  else $error("%m: tag FIFO overflow");

  a_tag_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_pop_i |-> !tag_empty_i)
  else $error("%m: log2 result without a tag");

  a_record_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_push_i |-> !record_full_i)
  else $error("%m: output FIFO overflow");

  a_env_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i |-> out_data_i.env <= EnvMax)
  else $error("%m: envelope above %0d", EnvMax);

endmodule

bind blw_envelope blw_envelope_chk #(
    .CreditW(CreditW),
    .BufferDepth(BufferDepth)
) u_envelope_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_valid_i   (in.valid),
    .in_ready_i   (in.ready),
    .in_chan_i    (in.chan),
    .in_last_i    (in.last),
    .in_data_i    (in.data),
    .out_valid_i  (out.valid),
    .out_ready_i  (out.ready),
    .out_chan_i   (out.chan),
    .out_last_i   (out.last),
    .out_data_i   (out.data),
    .credit_i     (credit_q),
    .tag_push_i   (square_valid_q),
    .tag_full_i   (tag_full),
    .tag_pop_i    (log_valid),
    .tag_empty_i  (tag_empty),
    .record_push_i(product_valid_q),
    .record_full_i(record_full)
);
