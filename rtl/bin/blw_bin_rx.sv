// Binaural link receiver
//
// We sample the synchronized line on every cycle, 20 samples to a nominal chip. The
// chip phase restarts on every edge of the median of the last three samples and
// otherwise wraps by itself, so chips of 19 to 21 cycles are followed through the
// three-chip runs of the sync word. A chip is the majority of the ten samples of its
// middle half. After the sync word the 56 Manchester bits are decoded, the CRC-16 over
// the first 40 is compared with the last 16, and every frame ends in one valid or one
// error strobe. The sync search runs on through frames, because a far side that was
// reset starts its next sync inside the frame it broke. The slot phase and slot count
// of the sync decision go out with a good frame, so the lock logic can place the frame
// on the local grid.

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

  localparam int unsigned SyncLen = 16;
  localparam int unsigned CrcBits = 16;
  localparam int unsigned DataBits = PayloadW + CrcBits;
  localparam int unsigned DataChips = 2 * DataBits;
  localparam int unsigned ChipPhaseW = $clog2(LinkChipCycles);
  localparam int unsigned ChipCountW = $clog2(DataChips);
  localparam int unsigned BitCountW = $clog2(DataBits);
  // Phase 0 is the second sample after a line edge, so samples 5 to 14 are phases 4 to 13
  localparam logic [ChipPhaseW-1:0] WindowFirst = ChipPhaseW'(LinkChipCycles / 4 - 1);
  localparam logic [ChipPhaseW-1:0] WindowLast = ChipPhaseW'(3 * LinkChipCycles / 4 - 2);
  localparam logic [ChipPhaseW-1:0] ChipPhaseLast = ChipPhaseW'(LinkChipCycles - 1);
  localparam int unsigned VoteW = $clog2(LinkChipCycles / 2 + 1);
  localparam logic [VoteW-1:0] VoteHalf = VoteW'(LinkChipCycles / 4);
  localparam logic [ChipCountW-1:0] LastChip = ChipCountW'(DataChips - 1);

  typedef enum logic {
    RxSearch,
    RxData
  } rx_state_e;

  // Chip recovery
  logic                       rx_sync;
  logic                       sample_q;
  logic                       sample_old_q;
  logic                       median;
  logic                       median_q;
  logic      [ChipPhaseW-1:0] chip_phase_q;
  logic      [ChipPhaseW-1:0] chip_phase_d;
  logic      [     VoteW-1:0] votes_q;
  logic      [     VoteW-1:0] votes_d;
  logic                       chip_take;
  logic                       chip;

  // Deframing
  rx_state_e                  state_q;
  logic      [   SyncLen-2:0] window_q;
  logic      [   SyncLen-1:0] window_d;
  logic                       sync_found;
  logic      [ChipCountW-1:0] chip_count_q;
  logic                       first_chip_q;
  logic                       pair_done;
  logic                       pair_bad;
  logic      [ BitCountW-1:0] bit_index;
  logic      [  DataBits-2:0] data_q;
  logic      [  DataBits-1:0] data_d;
  logic                       frame_end;
  logic                       crc_en;
  logic      [   CrcBits-1:0] crc;
  logic      [SlotPhaseW-1:0] sync_phase_q;
  logic      [    CountW-1:0] sync_count_q;

  // Results
  logic                       frame_valid_q;
  logic                       frame_error_q;
  logic      [  PayloadW-1:0] payload_q;
  logic      [SlotPhaseW-1:0] arrival_phase_q;
  logic      [    CountW-1:0] arrival_count_q;

  blw_sync #(
      .Width (1),
      .Stages(2)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (rx_i),
      .q_o   (rx_sync)
  );

  // Chip phase and votes
  assign median = (rx_sync && sample_q) || (rx_sync && sample_old_q) || (sample_q && sample_old_q);

  always_comb begin
    if (median != median_q) begin
      chip_phase_d = '0;
    end else if (chip_phase_q == ChipPhaseLast) begin
      chip_phase_d = '0;
    end else begin
      chip_phase_d = chip_phase_q + 1'b1;
    end
  end

  assign votes_d = ((chip_phase_d == WindowFirst) ? '0 : votes_q) + VoteW'(rx_sync);
  assign chip_take = (chip_phase_d == WindowLast);
  assign chip = (votes_d > VoteHalf);

  // Sync search and Manchester pairs
  assign window_d = {window_q, chip};
  // The sync pattern never occurs in Manchester data, so it restarts a frame in any state
  assign sync_found = enable_i && chip_take && (window_d == SyncChips);
  assign pair_done = chip_take && (state_q == RxData) && chip_count_q[0] && !sync_found;
  assign pair_bad = pair_done && (chip == first_chip_q);
  assign bit_index = BitCountW'(chip_count_q >> 1);
  assign data_d = {data_q, first_chip_q};
  assign frame_end = pair_done && !pair_bad && (chip_count_q == LastChip);
  assign crc_en = pair_done && !pair_bad && (bit_index < BitCountW'(PayloadW));

  blw_crc16 #(
      .DataW(1)
  ) u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(sync_found),
      .en_i   (crc_en),
      .data_i (first_chip_q),
      .crc_o  (crc)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sample_q <= 1'b0;
      sample_old_q <= 1'b0;
      median_q <= 1'b0;
      chip_phase_q <= '0;
      votes_q <= '0;
      state_q <= RxSearch;
      window_q <= '0;
      chip_count_q <= '0;
      first_chip_q <= 1'b0;
      data_q <= '0;
      sync_phase_q <= '0;
      sync_count_q <= '0;
      frame_valid_q <= 1'b0;
      frame_error_q <= 1'b0;
      payload_q <= '0;
      arrival_phase_q <= '0;
      arrival_count_q <= '0;
    end else begin
      frame_valid_q <= 1'b0;
      frame_error_q <= 1'b0;

      sample_q <= rx_sync;
      sample_old_q <= sample_q;
      median_q <= median;
      chip_phase_q <= chip_phase_d;
      votes_q <= votes_d;

      if (!enable_i) begin
        state_q  <= RxSearch;
        window_q <= '0;
      end else if (chip_take) begin
        // The window runs through frames too, so a sync that starts before a broken
        // frame has shown its violation is still found
        window_q <= window_d[SyncLen-2:0];
        if (sync_found) begin
          state_q <= RxData;
          chip_count_q <= '0;
          sync_phase_q <= slot_phase_i;
          sync_count_q <= slot_count_i;
          frame_error_q <= (state_q == RxData);
        end else if (state_q == RxData) begin
          chip_count_q <= chip_count_q + 1'b1;
          if (!chip_count_q[0]) begin
            first_chip_q <= chip;
          end else if (pair_bad) begin
            state_q <= RxSearch;
            frame_error_q <= 1'b1;
          end else begin
            data_q <= data_d[DataBits-2:0];
            if (frame_end) begin
              state_q <= RxSearch;
              payload_q <= data_d[DataBits-1-:PayloadW];
              arrival_phase_q <= sync_phase_q;
              arrival_count_q <= sync_count_q;
              frame_valid_q <= (data_d[CrcBits-1:0] == crc);
              frame_error_q <= (data_d[CrcBits-1:0] != crc);
            end
          end
        end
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
