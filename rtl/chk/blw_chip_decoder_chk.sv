// Frame strobes of the chip decoder

module blw_chip_decoder_chk #(
    parameter int unsigned PayloadBits = 24,
    parameter bit          SyncInFrame = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic chip_take,
    input logic sync_o,
    input logic frame_end_o,
    input logic frame_valid_o,
    input logic frame_error_o
);

  localparam int unsigned DataChips = 2 * (PayloadBits + 16);
  localparam int unsigned ChipCountW = $clog2(DataChips + 1);

  // Frame model
  logic                  in_frame_q;
  logic [ChipCountW-1:0] chips_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !enable_i) begin
      in_frame_q <= 1'b0;
      chips_q <= '0;
    end else if (sync_o) begin
      in_frame_q <= 1'b1;
      chips_q <= '0;
    end else if (frame_valid_o || frame_error_o) begin
      in_frame_q <= 1'b0;
    end else if (in_frame_q && chip_take && (int'(chips_q) < DataChips)) begin
      chips_q <= chips_q + 1'b1;
    end
  end

  // Strobes
  a_strobes_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(frame_valid_o && frame_error_o))
  else $error("%m: valid and error strobes together");

  a_end_one_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_end_o |-> frame_valid_o || frame_error_o)
  else $error("%m: frame end without a result strobe");

  a_valid_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_valid_o |-> frame_end_o)
  else $error("%m: valid strobe before the last pair");

  a_strobe_on_chip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_o || frame_end_o || frame_error_o |-> chip_take)
  else $error("%m: strobe in a cycle that decides no chip");

  a_disabled_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !enable_i |-> !(sync_o || frame_end_o || frame_error_o))
  else $error("%m: strobe while disabled");

  // Frames
  a_result_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_valid_o || frame_error_o |-> in_frame_q)
  else $error("%m: result strobe outside a frame");

  a_frame_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_end_o |-> int'(chips_q) == DataChips - 1)
  else $error("%m: frame ended after %0d chips", chips_q + 1);

  if (SyncInFrame) begin : g_restart
    a_restart_error :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sync_o && in_frame_q |-> frame_error_o)
    else $error("%m: sync inside a frame without an error strobe");
  end else begin : g_no_restart
    a_no_sync_in_frame :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(sync_o && in_frame_q))
    else $error("%m: sync found inside a frame");
  end

  c_valid_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) frame_valid_o);

  c_error_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) frame_error_o);

endmodule

bind blw_chip_decoder blw_chip_decoder_chk #(
    .PayloadBits(PayloadBits),
    .SyncInFrame(SyncInFrame)
) u_blw_chip_decoder_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable_i     (enable_i),
    .chip_take    (chip_take),
    .sync_o       (sync_o),
    .frame_end_o  (frame_end_o),
    .frame_valid_o(frame_valid_o),
    .frame_error_o(frame_error_o)
);
