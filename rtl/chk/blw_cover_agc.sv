// Cover points of the linked AGC's hold

module blw_cover_agc (
    input logic clk_i,
    input logic rst_ni,
    input logic hold_active_i,
    input logic agc_link_i,
    input logic link_active_i
);

  // The hold ends with agc_link still set and no new pairing, so it ran out
  cov_agc_hold_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (hold_active_i && agc_link_i && !link_active_i) ##1 (!hold_active_i && !link_active_i));

endmodule

bind blw_agc blw_cover_agc u_cover_agc (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .hold_active_i(hold_active_q),
    .agc_link_i   (map.fields.agc_link),
    .link_active_i(bin.link_active)
);
