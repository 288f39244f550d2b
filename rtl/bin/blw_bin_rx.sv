// Binaural link receiver
//
// The shared chip decoder samples the line on every cycle, 20 samples to a nominal
// chip, and its phase wraps by itself, so chips of 19 to 21 cycles are followed
// through the three-chip runs of the sync word. After the sync word the 56 Manchester
// bits are decoded and the CRC-16 over the first 40 is checked. Every frame ends in one
// valid or one error strobe, and the slot phase and slot count of the sync decision go
// out with a good frame, so the lock logic can place the frame on the local grid.

module blw_bin_rx
  import blw_pkg::*;
#(
    parameter int unsigned PayloadW = 40,
    parameter int unsigned CountW   = 16
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  enable_i,
    input  logic                  rx_i,
    input  logic [SlotPhaseW-1:0] slot_phase_i,
    input  logic [    CountW-1:0] slot_count_i,
    output logic                  sync_o,
    output logic                  frame_valid_o,
    output logic                  frame_error_o,
    output logic [  PayloadW-1:0] payload_o,
    output logic [SlotPhaseW-1:0] arrival_phase_o,
    output logic [    CountW-1:0] arrival_count_o
);

  logic                  sync_found;
  logic                  frame_end;
  logic                  frame_valid;
  logic                  frame_error;
  logic [  PayloadW-1:0] payload;
  logic [SlotPhaseW-1:0] sync_phase_q;
  logic [    CountW-1:0] sync_count_q;

  logic                  frame_valid_q;
  logic                  frame_error_q;
  logic [  PayloadW-1:0] payload_q;
  logic [SlotPhaseW-1:0] arrival_phase_q;
  logic [    CountW-1:0] arrival_count_q;

  // A far side that was reset starts its next sync inside the frame it broke, so the
  // sync search runs on through frames
  blw_chip_decoder #(
      .SamplesPerChip(LinkChipCycles),
      .PayloadBits   (PayloadW),
      .SyncInFrame   (1'b1)
  ) u_decoder (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sample_en_i  (1'b1),
      .enable_i     (enable_i),
      .rx_i         (rx_i),
      .sync_o       (sync_found),
      .frame_end_o  (frame_end),
      .frame_valid_o(frame_valid),
      .frame_error_o(frame_error),
      .payload_o    (payload)
  );

  // Results and the slot position of the sync
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sync_phase_q <= '0;
      sync_count_q <= '0;
      frame_valid_q <= 1'b0;
      frame_error_q <= 1'b0;
      payload_q <= '0;
      arrival_phase_q <= '0;
      arrival_count_q <= '0;
    end else begin
      frame_valid_q <= frame_valid;
      frame_error_q <= frame_error;
      if (sync_found) begin
        sync_phase_q <= slot_phase_i;
        sync_count_q <= slot_count_i;
      end
      if (frame_end) begin
        payload_q <= payload;
        arrival_phase_q <= sync_phase_q;
        arrival_count_q <= sync_count_q;
      end
    end
  end

  assign sync_o = sync_found;
  assign frame_valid_o = frame_valid_q;
  assign frame_error_o = frame_error_q;
  assign payload_o = payload_q;
  assign arrival_phase_o = arrival_phase_q;
  assign arrival_count_o = arrival_count_q;

endmodule
