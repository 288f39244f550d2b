// Slot-length requests of blw_bin_lock and the count check of a locked follower

module blw_bin_lock_formal_chk
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        stimulating_i,
    input logic                        enable_i,
    input bin_role_e                   role_i,
    input bin_adjust_e                 adjust_o,
    input logic        [ BinStepW-1:0] adjust_cycles_o,
    input bin_state_e                  state_q,
    input logic                        frame_done,
    input logic                        count_valid_q,
    input logic                        learn_pending_q,
    input logic                        far_count_ok_q,
    input logic        [BinCountW-1:0] new_offset_q,
    input logic        [BinCountW-1:0] count_offset_q
);

  logic whole_differs;

  assign whole_differs = frame_done && role_i == BinFollower && state_q == BinLocked &&
      count_valid_q && !learn_pending_q && far_count_ok_q && (new_offset_q != count_offset_q);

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

  // Count check
  lock_count_whole_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_i && whole_differs |=> state_q != BinLocked)
  else $error("%m: locked on a whole far count that differs from the shared count");

  lock_count_restart_16_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      enable_i && whole_differs &&
      new_offset_q[BinCountLowW-1:0] == count_offset_q[BinCountLowW-1:0]);

endmodule

bind blw_bin_lock blw_bin_lock_formal_chk u_bin_lock_formal_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .stimulating_i  (stimulating_i),
    .enable_i       (enable_i),
    .role_i         (role_i),
    .adjust_o       (adjust_o),
    .adjust_cycles_o(adjust_cycles_o),
    .state_q        (state_q),
    .frame_done     (meas_q[3]),
    .count_valid_q  (count_valid_q),
    .learn_pending_q(learn_pending_q),
    .far_count_ok_q (far_count_ok_q),
    .new_offset_q   (new_offset_q),
    .count_offset_q (count_offset_q)
);
