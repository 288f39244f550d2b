// Microphone flags, exclusions and change events

module blw_mic_health_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [5:0] flags_i,
    input logic [1:0] excluded_o,
    input logic       event_valid_o
);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    excluded_o[0] == (flags_i[0] || flags_i[1] || (flags_i[4] && !flags_i[5])));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    excluded_o[1] == (flags_i[2] || flags_i[3] || (flags_i[4] && flags_i[5])));
  assert property (@(posedge clk_i) disable iff (!rst_ni) flags_i[5] |-> flags_i[4]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && (flags_i != $past(
      flags_i
  )) |=> event_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_valid_o |-> $past(
      flags_i
  ) != $past(
      flags_i, 2
  ));

endmodule

bind blw_mic_health blw_mic_health_chk u_blw_mic_health_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flags_i      (flags),
    .excluded_o   (excluded_o),
    .event_valid_o(event_valid_o)
);
