// Cover points of the timed commit

module blw_cover_timed (
    input logic clk_i,
    input logic rst_ni,
    input logic done_i,
    input logic compute_switch_i,
    input logic late_i,
    input logic late_event_i,
    input logic cancel_event_i
);

  cov_timed_at_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_i && compute_switch_i && !late_i && !late_event_i);

  cov_timed_late :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_event_i);

  cov_timed_cancel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cancel_event_i);

endmodule

bind blw_timed_commit blw_cover_timed u_cover_timed (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .done_i          (done_o),
    .compute_switch_i(compute_switch_i),
    .late_i          (late_o),
    .late_event_i    (late_event_o),
    .cancel_event_i  (cancel_event_o)
);
