// Unit event port across a soft reset

module blw_event_reset_chk
  import blw_pkg::*;
#(
    parameter int unsigned              Raises           = 1,
    parameter bit                       StablePort       = 1'b1,
    parameter logic        [Raises-1:0] FirstCycleRaises = '0
) (
    input logic                    clk_i,
    input logic                    blk_rst_ni,
    input logic                    rst_ni,
    input logic   [    Raises-1:0] raise_i,
    input logic   [EventLostW-1:0] lost_i,
    input logic                    valid_i,
    input logic                    ready_i,
    input event_t                  evt_i
);

  // Nothing raised or counted in reset. The registered strobes named in
  // FirstCycleRaises are the exception in the first reset cycle, where they still carry
  // a cause found before the reset.
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      !rst_ni |-> (raise_i & ~FirstCycleRaises) == '0);

  assert property (@(posedge clk_i) disable iff (!blk_rst_ni) !rst_ni && !$past(
      rst_ni
  ) |-> (raise_i == '0) && (lost_i == '0));

  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      !rst_ni && (raise_i == '0) |-> (lost_i == '0));

  // An offered event stays offered until taken, soft reset or not
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni) valid_i && !ready_i |=> valid_i);

  // A registered port keeps its event unchanged. A port that is read straight from
  // the places can switch to a fault that arrives while a lower event waits.
  if (StablePort) begin : g_stable
    assert property (@(posedge clk_i) disable iff (!blk_rst_ni) valid_i && !ready_i |=> $stable(
        evt_i
    ));
  end

endmodule
