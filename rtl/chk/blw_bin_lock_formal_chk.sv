// Slot-length requests of blw_bin_lock: follower only, and never more than the
// timebase takes

module blw_bin_lock_formal_chk
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       stimulating_i,
    input logic                       enable_i,
    input bin_role_e                  role_i,
    input bin_adjust_e                adjust_o,
    input logic        [BinStepW-1:0] adjust_cycles_o
);

  lock_request_follower_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adjust_o != AdjNone |-> enable_i && role_i == BinFollower)
  else $error("%m: slot-length request from a leader or a disabled link");

  lock_request_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adjust_o == AdjStep |-> !stimulating_i)
  else $error("%m: step asked while stimulating");

  lock_request_extend_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adjust_o == AdjExtend |-> adjust_cycles_o <= BinStepW'(BinExtendMax))
  else $error("%m: pull-in of %0d cycles", adjust_cycles_o);

  lock_request_shorten_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adjust_o == AdjShorten |-> adjust_cycles_o == BinStepW'(1))
  else $error("%m: shortened by %0d cycles", adjust_cycles_o);

endmodule

bind blw_bin_lock blw_bin_lock_formal_chk u_bin_lock_formal_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .stimulating_i  (stimulating_i),
    .enable_i       (enable_i),
    .role_i         (role_i),
    .adjust_o       (adjust_o),
    .adjust_cycles_o(adjust_cycles_o)
);
