// Assertions on blw_noise_red

module blw_noise_red_chk
  import blw_pkg::*;
#(
    parameter int unsigned CreditW = 5,
    parameter int unsigned BufferDepth = 8
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      in_valid_i,
    input logic                      in_ready_i,
    input logic        [  ChanW-1:0] in_chan_i,
    input logic                      in_last_i,
    input env_result_t               in_data_i,
    input logic                      out_valid_i,
    input logic                      out_ready_i,
    input logic        [  ChanW-1:0] out_chan_i,
    input logic                      out_last_i,
    input nr_result_t                out_data_i,
    input logic        [CreditW-1:0] credit_i,
    input logic                      record_push_i,
    input logic                      record_full_i
);

  logic in_fire;
  logic out_fire;

  assign in_fire  = in_valid_i && in_ready_i;
  assign out_fire = out_valid_i && out_ready_i;

  // Channel streams
  blw_chan_stream_chk #(
      .DataT(env_result_t),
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
      .DataT(nr_result_t),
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

  a_record_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_push_i |-> !record_full_i)
  else $error("%m: output FIFO overflow");

  // Gain
  a_gain_not_positive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i |-> $signed(
      out_data_i.gain
  ) <= 0)
  else $error("%m: positive noise-reduction gain");

  // Envelope passes unchanged
  logic [LogW-1:0] env_queue[$];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      env_queue.delete();
    end else begin
      if (out_fire) begin
        a_env_passed :
        assert (env_queue.size() > 0 && out_data_i.env == env_queue[0])
        else $error("%m: envelope changed on its way through");
        if (env_queue.size() > 0) begin
          void'(env_queue.pop_front());
        end
      end
      if (in_fire) begin
        env_queue.push_back(in_data_i.env);
      end
    end
  end

endmodule

bind blw_noise_red blw_noise_red_chk #(
    .CreditW(CreditW),
    .BufferDepth(BufferDepth)
) u_noise_red_chk (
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
    .record_push_i(target_valid_q),
    .record_full_i(record_full)
);
