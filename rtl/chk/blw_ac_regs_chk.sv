// Acoustic fault bits, receiver mute and the lines to the acoustic units

module blw_ac_regs_chk
  import blw_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      write_ok_i,
    input logic                      hit_fault,
    input logic                      hit_tap_addr,
    input logic                      hit_tap_data,
    input logic                      read_ok_i,
    input logic                      run_i,
    input logic                      dp_rst_ni,
    input logic                      map_crc_fault_i,
    input logic                      watchdog_fault_i,
    input logic               [ 3:0] fault_set,
    input logic               [ 3:0] fault_q,
    input logic                      mute_q,
    input logic                      afc_restart_q,
    input logic               [15:0] overload_count_q,
    input logic               [15:0] guard_count_q,
    input logic               [ 6:0] tap_index_q,
          blw_ac_ctrl_if.ctrl        ac_ctrl
);

  // A fault strobe leaves its bit set, whatever the host writes in the same cycle
  for (genvar f = 0; f < 4; f++) begin : g_fault
    assert property (@(posedge clk_i) disable iff (!rst_ni) fault_set[f] |=> fault_q[f]);

    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
        fault_q[f]
    ) |-> $past(
        write_ok_i && hit_fault && !fault_set[f]
    ));
  end

  // The receiver is muted two cycles after a fault strobe and while any mute term holds
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fault_set != '0) |-> ##2 mute_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !run_i || !dp_rst_ni || map_crc_fault_i || watchdog_fault_i || (fault_q != '0) ||
      ac_ctrl.align_init |=> mute_q);

  assert property (@(posedge clk_i) !rst_ni |=> mute_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) ac_ctrl.rcv_mute == mute_q);

  // Restart is a one-cycle pulse, the volume never exceeds unity
  assert property (@(posedge clk_i) disable iff (!rst_ni) afc_restart_q |=> !afc_restart_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) ac_ctrl.volume <= AcVolW'(AcVolOne));

  // Counts only grow, by one at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) overload_count_q != $past(
      overload_count_q
  ) |-> overload_count_q == $past(
      overload_count_q
  ) + 1'b1);

  assert property (@(posedge clk_i) disable iff (!rst_ni) guard_count_q != $past(
      guard_count_q
  ) |-> guard_count_q == $past(
      guard_count_q
  ) + 1'b1);

  // The tap index moves only on its own write or on a tap read
  assert property (@(posedge clk_i) disable iff (!rst_ni) tap_index_q != $past(
      tap_index_q
  ) |-> $past(
      write_ok_i && hit_tap_addr
  ) || $past(
      read_ok_i && hit_tap_data
  ));

  // Fault split and release
  cov_ctrl_rcv_crc_mute :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !mute_q && map_crc_fault_i);

  cov_ctrl_rcv_wdog_mute :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !mute_q && watchdog_fault_i);

  cov_ctrl_ac_clear_unmute :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_ok_i && hit_fault && (fault_q != '0) ##2 !mute_q);

endmodule

bind blw_ac_regs blw_ac_regs_chk u_blw_ac_regs_chk (.*);
