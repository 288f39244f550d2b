// AGC sample handshake and fixed latency

module blw_agc_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic mic_valid_i,
    input logic out_valid_i
);

  localparam int unsigned Latency = 12;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mic_valid_i |=> !mic_valid_i [* Latency - 1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) mic_valid_i |-> ##Latency out_valid_i);
  logic [Latency-1:0] mic_history;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mic_history <= '0;
    end else begin
      mic_history <= {mic_history[Latency-2:0], mic_valid_i};
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i |-> mic_history[Latency-1]);

endmodule

bind blw_agc blw_agc_chk u_blw_agc_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .mic_valid_i(mic.valid),
    .out_valid_i(out.valid)
);
