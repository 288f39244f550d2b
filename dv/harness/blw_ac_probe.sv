// Testbench probes and the receiver-sample force of the acoustic units, bound by module
// name so that they need no instance name of the top

module blw_tb_rcv_probe
  import blw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    blw_sample_if.tx sample
);

  localparam int PointRcvSample = 11;
  localparam int HookRcvSampleForce = 3;
  localparam int HookRcvSampleHigh = 4;
  localparam int RcvSampleHigh = 7549747;

  import "DPI-C" function void blw_probe(
    input int     point,
    input int     chan,
    input longint a,
    input longint b
  );
  import "DPI-C" function int blw_hook();

  always_ff @(posedge clk_i) begin
    if (rst_ni && sample.valid) blw_probe(PointRcvSample, 0, longint'(sample.data), 0);
  end

  int hook_q = 0;

  always_ff @(posedge clk_i) begin
    hook_q <= blw_hook();
  end

  // Only a broken clamp could hand the interpolator a full-scale sample, so the MPO
  // comparator's fault is planted here. The 0.9 of full scale stays under an MPO raised to
  // 65,535 but lies past the modulator's stable range, which plants repeated overloads.
  always @(hook_q[HookRcvSampleForce] or hook_q[HookRcvSampleHigh]) begin
    if (hook_q[HookRcvSampleForce]) begin
      force sample.data = {1'b0, {(SampleW - 1) {1'b1}}};
    end else if (hook_q[HookRcvSampleHigh]) begin
      force sample.data = SampleW'(RcvSampleHigh);
    end else begin
      release sample.data;
    end
  end

endmodule

module blw_tb_afc_probe
  import blw_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      front_valid_i,
    input logic signed [SampleW-1:0] front_data_i,
    input logic                      rear_valid_i,
    input logic signed [SampleW-1:0] rear_data_i
);

  localparam int PointAfcFront = 12;
  localparam int PointAfcRear = 13;

  import "DPI-C" function void blw_probe(
    input int     point,
    input int     chan,
    input longint a,
    input longint b
  );

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (front_valid_i) blw_probe(PointAfcFront, 0, longint'(front_data_i), 0);
      if (rear_valid_i) blw_probe(PointAfcRear, 0, longint'(rear_data_i), 0);
    end
  end

endmodule

bind blw_ac_path blw_tb_rcv_probe u_tb_rcv_probe (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sample(rcv_sample)
);

bind blw_afc blw_tb_afc_probe u_tb_afc_probe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .front_valid_i(front_out.valid),
    .front_data_i (front_out.data),
    .rear_valid_i (rear_out.valid),
    .rear_data_i  (rear_out.data)
);
