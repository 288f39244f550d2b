// I2S word assembly

module blw_i2s_rx_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       valid_i,
    input logic       collecting_i,
    input logic [4:0] bit_count_i,
    input logic [8:0] idle_count_i,
    input logic       wait_fall_i,
    input logic       sck_rise_i
);

  localparam int unsigned WordW = 24;
  localparam int unsigned IdleCycles = 256;

  // A word ends on its 24th collected edge
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> collecting_i && (int'(bit_count_i) == WordW - 1) && sck_rise_i && !wait_fall_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |=> !collecting_i && !valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) collecting_i |-> int'(bit_count_i) < WordW);

  // Idle count saturates, and no edge counts before the first fall after idle
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(idle_count_i) <= IdleCycles);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_fall_i && sck_rise_i |=> $stable(
      bit_count_i
  ) && $stable(
      collecting_i
  ));

endmodule

bind blw_i2s_rx blw_i2s_rx_chk u_blw_i2s_rx_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (valid_o),
    .collecting_i(collecting_q),
    .bit_count_i (bit_count_q),
    .idle_count_i(idle_count_q),
    .wait_fall_i (wait_fall_q),
    .sck_rise_i  (sck_rise)
);
