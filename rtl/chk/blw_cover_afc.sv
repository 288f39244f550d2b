// Cover points of the feedback cancellers

module blw_cover_afc
  import blw_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      active_i,
    input logic                      front_valid_i,
    input logic signed [SampleW-1:0] front_i,
    input logic signed [SampleW-1:0] estimate_i,
    input logic                      start_i,
    input logic                      idle_i,
    input logic                      restart_i,
    input logic        [AfcMics-1:0] apply_i,
    input logic        [AfcMics-1:0] tap_reset_i,
    input logic        [AfcMics-1:0] power_reset_i,
    input logic                      load_fail_i,
    input logic                      fit_read_i,
    input logic                      rsp_ded_i
);

  localparam int unsigned DiffW = SampleW + 1;

  logic signed [DiffW-1:0] difference;
  logic read_fail_q;

  assign difference = DiffW'(front_i) - DiffW'(estimate_i);

  // A load that read a double-bit error, against one refused at its start
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_fail_q <= 1'b0;
    end else if (load_fail_i) begin
      read_fail_q <= 1'b0;
    end else if (fit_read_i && rsp_ded_i) begin
      read_fail_q <= 1'b1;
    end
  end

  cov_afc_tap_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tap_reset_i != '0);

  cov_afc_power_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) power_reset_i != '0);

  cov_afc_fail_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_fail_i && read_fail_q);

  cov_afc_fail_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_fail_i && !read_fail_q);

  cov_afc_restart_at_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && restart_i);

  cov_afc_apply_both :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_i == '1);

  cov_afc_load_in_sequence :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fit_read_i && !idle_i);

  cov_afc_error_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      front_valid_i && active_i
      && ((difference > DiffW'(2 ** (SampleW - 1) - 1)) || (difference < -DiffW'(2 ** (SampleW - 1)))));

endmodule

bind blw_afc blw_cover_afc u_cover_afc (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .active_i     (mic_active),
    .front_valid_i(front.valid),
    .front_i      (front.data),
    .estimate_i   (estimate_q[0]),
    .start_i      (op_q == OpStart),
    .idle_i       (op_q == OpIdle),
    .restart_i    (ac_ctrl.afc_restart),
    .apply_i      (apply),
    .tap_reset_i  (tap_reset_q),
    .power_reset_i(power_reset_q),
    .load_fail_i  (load_fail),
    .fit_read_i   (fit.rsp_valid),
    .rsp_ded_i    (fit.rsp_ded)
);
