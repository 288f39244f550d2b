// Assertions on one channel stream, instantiated by the unit checkers

module blw_chan_stream_chk
  import blw_pkg::*;
#(
    parameter type   DataT = logic,
    parameter string Label = "input"
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic             ready_i,
    input logic [ChanW-1:0] chan_i,
    input logic             last_i,
    input DataT             data_i
);

  localparam logic [ChanW-1:0] LastChan = ChanW'(NumChannels - 1);

  logic             fire;
  logic [ChanW-1:0] expected_q;

  assign fire = valid_i && ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expected_q <= '0;
    end else if (fire) begin
      expected_q <= last_i ? '0 : chan_i + 1'b1;
    end
  end

  // Handshake
  a_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && !ready_i |=> valid_i && $stable(
      {chan_i, last_i, data_i}
  ))
  else $error("%m: %s record changed or dropped while stalled", Label);

  // Record order
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire |-> chan_i == expected_q && last_i == (chan_i == LastChan))
  else $error("%m: %s channel %0d out of order", Label, chan_i);

endmodule
