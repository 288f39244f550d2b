// Back-telemetry receiver
//
// We sample the synchronized line on every bt_sample_en (16 samples per chip) and
// leave chip recovery, the sync search, the Manchester pairs and the CRC-16 over the
// 24 head bits to the shared chip decoder. A one-sample glitch never moves the chip
// phase and costs at most one vote. Every frame ends in one valid or one error strobe.

module blw_bt_rx
  import blw_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     sample_en_i,
    input  logic     rx_i,
    output logic     frame_valid_o,
    output logic     frame_error_o,
    output bt_head_t head_o
);

  localparam int unsigned SampleCycles = 10;
  localparam int unsigned SamplesPerChip = BtChipCycles / SampleCycles;
  localparam int unsigned HeadBits = $bits(bt_head_t);

  logic     frame_end;
  logic     frame_valid;
  logic     frame_error;
  bt_head_t head;
  logic     unused_sync;

  logic     frame_valid_q;
  logic     frame_error_q;
  bt_head_t head_q;

  blw_chip_decoder #(
      .SamplesPerChip(SamplesPerChip),
      .PayloadBits   (HeadBits),
      .SyncInFrame   (1'b0)
  ) u_decoder (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sample_en_i  (sample_en_i),
      .enable_i     (1'b1),
      .rx_i         (rx_i),
      .sync_o       (unused_sync),
      .frame_end_o  (frame_end),
      .frame_valid_o(frame_valid),
      .frame_error_o(frame_error),
      .payload_o    (head)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frame_valid_q <= 1'b0;
      frame_error_q <= 1'b0;
      head_q <= '0;
    end else begin
      frame_valid_q <= frame_valid;
      frame_error_q <= frame_error;
      if (frame_end) begin
        head_q <= head;
      end
    end
  end

  assign frame_valid_o = frame_valid_q;
  assign frame_error_o = frame_error_q;
  assign head_o = head_q;

endmodule
