// Binaural link transmitter
//
// While enabled we start a frame on the chip enable at phase 8 of every slot: the 16
// raw sync chips with their Manchester violations, then the payload and its CRC-16 as
// Manchester pairs, most significant bit first. The CRC takes each payload bit on its
// first chip and replaces the payload in the shift register once the payload is out.
// A frame that has started always runs to its end, and the line is low when idle.

module blw_bin_tx
  import blw_pkg::*;
#(
    parameter int unsigned PayloadW = 40
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  enable_i,
    input  logic                  chip_en_i,
    input  logic [SlotPhaseW-1:0] slot_phase_i,
    input  logic [  PayloadW-1:0] payload_i,
    output logic                  frame_start_o,
    output logic                  frame_end_o,
    output logic                  tx_o
);

  localparam int unsigned SyncLen = 16;
  localparam int unsigned CrcBits = 16;
  localparam int unsigned DataBits = PayloadW + CrcBits;
  localparam int unsigned FrameChips = SyncLen + 2 * DataBits;
  localparam int unsigned ChipIndexW = $clog2(FrameChips + 1);
  localparam logic [ChipIndexW-1:0] LastPayloadChip = ChipIndexW'(SyncLen + 2 * PayloadW - 1);
  localparam logic [ChipIndexW-1:0] LastChip = ChipIndexW'(FrameChips - 1);

  logic                  frame_start;
  logic                  frame_active_q;
  logic [ChipIndexW-1:0] chip_index_q;
  logic [  DataBits-1:0] shift_q;
  logic                  tx_q;
  logic                  crc_en;
  logic [   CrcBits-1:0] crc;
  logic                  frame_end;

  assign frame_start = enable_i && chip_en_i && (slot_phase_i == SlotPhaseW'(FrameStartPhase));

  // The index counts the chip now on the line, so the frame ends on the enable that
  // would start chip FrameChips. In a run of frames that is also the next frame start.
  assign frame_end = chip_en_i && frame_active_q && (chip_index_q == LastChip);

  // The CRC takes a payload bit on the enable that puts its first chip on the line
  assign crc_en = chip_en_i && frame_active_q && !frame_start &&
      (chip_index_q >= ChipIndexW'(SyncLen - 1)) && (chip_index_q < LastPayloadChip) &&
      chip_index_q[0];

  blw_crc16 #(
      .DataW(1)
  ) u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(frame_start),
      .en_i   (crc_en),
      .data_i (shift_q[DataBits-1]),
      .crc_o  (crc)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frame_active_q <= 1'b0;
      chip_index_q <= '0;
      shift_q <= '0;
      tx_q <= 1'b0;
    end else begin
      if (frame_start) begin
        frame_active_q <= 1'b1;
        chip_index_q <= '0;
        shift_q <= {payload_i, CrcBits'(0)};
        tx_q <= SyncChips[SyncLen-1];
      end else if (frame_end) begin
        frame_active_q <= 1'b0;
        chip_index_q <= '0;
        tx_q <= 1'b0;
      end else if (chip_en_i && frame_active_q) begin
        chip_index_q <= chip_index_q + 1'b1;

        // Chip index + 1 goes on the line now
        if (chip_index_q < ChipIndexW'(SyncLen - 1)) begin
          tx_q <= SyncChips[4'(SyncLen-2-chip_index_q)];
        end else if (chip_index_q[0]) begin
          tx_q <= shift_q[DataBits-1];
        end else begin
          tx_q <= !shift_q[DataBits-1];
          if (chip_index_q == LastPayloadChip - 1'b1) begin
            shift_q <= {crc, PayloadW'(0)};
          end else begin
            shift_q <= {shift_q[DataBits-2:0], 1'b0};
          end
        end
      end
    end
  end

  assign frame_start_o = frame_start;
  assign frame_end_o = frame_end;
  assign tx_o = tx_q;

endmodule
