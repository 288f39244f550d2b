// No write reaches a map bank in use

module blw_map_banks_formal_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic staging_bank_i,
    input logic compute_bank_i,
    input logic playout_bank_i,
    input logic compute_valid_i,
    input logic playout_valid_i,
    input logic write_i,
    input logic derived_write_i
);

  banks_write_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i || derived_write_i |->
      (!compute_valid_i || staging_bank_i != compute_bank_i) &&
      (!playout_valid_i || staging_bank_i != playout_bank_i))
  else $error("%m: write into a bank in use");

endmodule

bind blw_map_banks blw_map_banks_formal_chk u_map_banks_formal_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .staging_bank_i (staging_bank_i),
    .compute_bank_i (compute_bank_i),
    .playout_bank_i (playout_bank_i),
    .compute_valid_i(compute_valid_i),
    .playout_valid_i(playout_valid_i),
    .write_i        (write_i),
    .derived_write_i(derived_write_i)
);
