// Testbench probe on what the binaural link gives the AGC
module blw_bin_probe
  import blw_bin_pkg::*;
(
    input logic                 clk_i,
    input logic                 slot_tick_i,
    input logic [BinCountW-1:0] shared_count_i,
    input logic                 count_valid_i,
    input logic                 link_active_i,
    input logic [BinIndexW-1:0] sample_index_i,
    input logic [AgcAttenW-1:0] linked_atten_i,
    input logic [AgcAttenW-1:0] remote_atten_i,
    input logic                 own_valid_i,
    input logic [AgcAttenW-1:0] own_atten_i
);

  import "DPI-C" function void blw_bin_probe(
    input int     kind,
    input longint a,
    input longint b,
    input longint c
  );

  // The link drives the AGC side at the slot tick, so it is read one cycle later
  logic tick_seen;

  always_ff @(posedge clk_i) begin
    tick_seen <= slot_tick_i;
    if (tick_seen) begin
      blw_bin_probe(0, {31'd0, count_valid_i, 32'(shared_count_i)},
                    {23'd0, link_active_i, 4'd0, 4'(sample_index_i), 32'(linked_atten_i)}, 64'(remote_atten_i));
    end
    if (own_valid_i) begin
      blw_bin_probe(1, 64'(own_atten_i), 0, 0);
    end
  end

endmodule

bind blw_bin_link blw_bin_probe u_bin_probe (
    .clk_i         (clk_i),
    .slot_tick_i   (bin.slot_tick),
    .shared_count_i(bin.shared_count),
    .count_valid_i (bin.count_valid),
    .link_active_i (bin.link_active),
    .sample_index_i(bin.sample_index),
    .linked_atten_i(bin.linked_atten),
    .remote_atten_i(bin.remote_atten),
    .own_valid_i   (bin.own_valid),
    .own_atten_i   (bin.own_atten)
);
