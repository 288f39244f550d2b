// One LinkLost record for each loss of the lock

module blw_link_loss_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic locked_i,
    input logic super_raise_i,
    input logic control_raise_i
);

  logic locked_q;
  logic super_raise_q;
  logic lock_fell;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      super_raise_q <= 1'b0;
    end else begin
      locked_q <= locked_i;
      super_raise_q <= super_raise_i;
    end
  end

  assign lock_fell = locked_q && !locked_i;

  // The supervisor raises in the cycle before the drop shows, control in the cycle
  // it shows. Exactly one of the two raises for each drop.
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_fell |-> super_raise_q != control_raise_i);

  // Neither raises without a drop
  assert property (@(posedge clk_i) disable iff (!rst_ni) control_raise_i |-> lock_fell);

  assert property (@(posedge clk_i) disable iff (!rst_ni) super_raise_i |=> lock_fell);

endmodule

bind blw_top blw_link_loss_chk u_link_loss_chk (
    .clk_i          (clk_i),
    .rst_ni         (blk_rst_n),
    .locked_i       (link_ctrl.locked),
    .super_raise_i  (u_link_super.lost_raise),
    .control_raise_i(u_control.reset_link_lost)
);
