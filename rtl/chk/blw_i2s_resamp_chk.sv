// Buffer, loop and sequencing invariants of the I2S resampler

module blw_i2s_resamp_chk #(
    parameter int unsigned Width  = 24,
    parameter int unsigned CountW = 8,
    parameter int unsigned AddrW  = 6,
    parameter int unsigned StepW  = 24
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     push_i,
    input logic                     read_i,
    input logic                     running_i,
    input logic                     stopped_i,
    input logic                     mac_busy_i,
    input logic                     check_i,
    input logic        [CountW-1:0] fill_i,
    input logic        [CountW-1:0] wr_count_i,
    input logic        [ AddrW-1:0] read_addr_i,
    input logic signed [ StepW-1:0] step_i,
    input logic signed [ StepW-1:0] integ_i,
    input logic signed [ Width-1:0] data_i,
    input logic                     slip_i,
    input logic                     slip_drop_i
);

  localparam int unsigned Taps = 32;
  localparam int unsigned Depth = 2 ** AddrW;
  localparam int unsigned FillMin = Taps / 2 + 1;
  localparam int unsigned FillMax = Depth - Taps / 2 - 2;
  localparam int unsigned StepMax = 2 ** 22;

  // A read never meets a pass in progress
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> !mac_busy_i);

  // The pass never reads the entry being written
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mac_busy_i && push_i |-> read_addr_i != wr_count_i[AddrW-1:0]);

  // Fill within its window unless a slip is reported
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_i && !slip_i |-> (int'(fill_i) >= FillMin) && (int'(fill_i) <= FillMax));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_i && ((int'(fill_i) < FillMin) || (int'(fill_i) > FillMax)) |-> slip_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) slip_drop_i |-> slip_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) slip_i |-> running_i);

  // Ratio within its clamp
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(step_i) <= int'(StepMax)) && (int'(step_i) >= -int'(StepMax)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(integ_i) <= int'(StepMax)) && (int'(integ_i) >= -int'(StepMax)));

  // Silence while stopped
  assert property (@(posedge clk_i) disable iff (!rst_ni) !running_i |=> data_i == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) stopped_i |=> !running_i);

endmodule

bind blw_i2s_resamp blw_i2s_resamp_chk #(
    .Width (Width),
    .CountW(CountW),
    .AddrW (AddrW),
    .StepW (StepW)
) u_blw_i2s_resamp_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (push_i),
    .read_i     (read_i),
    .running_i  (running_q),
    .stopped_i  (stopped),
    .mac_busy_i (mac_busy_q),
    .check_i    (check3_q),
    .fill_i     (fill_q),
    .wr_count_i (wr_count_q),
    .read_addr_i(ram_addr),
    .step_i     (step_q),
    .integ_i    (integ_q),
    .data_i     (data_o),
    .slip_i     (slip_o),
    .slip_drop_i(slip_drop_o)
);
