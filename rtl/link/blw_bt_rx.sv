// Back-telemetry receiver
//
// We sample the synchronized line on every bt_sample_en (16 samples per chip). The
// chip phase restarts on every edge of the median of the last three samples, so it
// follows the implant's clock, and a one-sample glitch never moves it. A chip is
// the majority of the eight samples of its middle half, so the same glitch costs
// at most one vote. Chips are searched for the sync pattern, then 40 data bits are
// Manchester decoded and the CRC-16 over the first 24 is compared with the last 16.
// Every frame ends in one valid or one error strobe.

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
  localparam int unsigned SyncLen = 16;
  localparam int unsigned HeadBits = 24;
  localparam int unsigned CrcBits = 16;
  localparam int unsigned DataBits = BtFrameBits - SyncLen / 2;
  localparam int unsigned DataChips = 2 * DataBits;
  localparam int unsigned ChipPhaseW = $clog2(SamplesPerChip);
  localparam int unsigned ChipCountW = 7;
  localparam int unsigned BitCountW = 6;
  // The median edge comes one sample after the line edge, so the window of
  // samples 4 to 11 of the chip is phases 3 to 10.
  localparam logic [ChipPhaseW-1:0] WindowFirst = ChipPhaseW'(SamplesPerChip / 4 - 1);
  localparam logic [ChipPhaseW-1:0] WindowLast = ChipPhaseW'(3 * SamplesPerChip / 4 - 2);
  localparam int unsigned VoteW = $clog2(SamplesPerChip / 2 + 1);
  localparam logic [VoteW-1:0] VoteHalf = VoteW'(SamplesPerChip / 4);
  localparam logic [ChipCountW-1:0] LastChip = ChipCountW'(DataChips - 1);

  typedef enum logic {
    RxSearch,
    RxData
  } rx_state_e;

  logic                       rx_sync;
  logic                       sample_q;
  logic      [ChipPhaseW-1:0] chip_phase_q;
  logic      [ChipPhaseW-1:0] chip_phase_d;
  logic                       chip_take;
  logic                       sample_old_q;
  logic                       median;
  logic                       median_q;
  logic      [     VoteW-1:0] votes_q;
  logic      [     VoteW-1:0] votes_d;
  logic                       chip;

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

  logic                       frame_valid_q;
  logic                       frame_error_q;
  bt_head_t                   head_q;

  blw_sync #(
      .Width (1),
      .Stages(2)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (rx_i),
      .q_o   (rx_sync)
  );

  // Chip recovery
  assign median = (rx_sync && sample_q) || (rx_sync && sample_old_q) || (sample_q && sample_old_q);
  assign chip_phase_d = (median != median_q) ? '0 : chip_phase_q + 1'b1;
  assign votes_d = ((chip_phase_d == WindowFirst) ? '0 : votes_q) + VoteW'(rx_sync);
  assign chip_take = sample_en_i && (chip_phase_d == WindowLast);
  assign chip = (votes_d > VoteHalf);

  // Sync search and Manchester pairs
  assign window_d = {window_q[SyncLen-2:0], chip};
  assign sync_found = chip_take && (state_q == RxSearch) && (window_d == SyncChips);
  assign pair_done = chip_take && (state_q == RxData) && chip_count_q[0];
  assign pair_bad = pair_done && (chip == first_chip_q);
  assign bit_index = BitCountW'(chip_count_q >> 1);
  assign data_d = {data_q[DataBits-2:0], first_chip_q};
  assign frame_end = pair_done && !pair_bad && (chip_count_q == LastChip);
  assign crc_en = pair_done && !pair_bad && (bit_index < BitCountW'(HeadBits));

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
      frame_valid_q <= 1'b0;
      frame_error_q <= 1'b0;
      head_q <= '0;
    end else begin
      frame_valid_q <= 1'b0;
      frame_error_q <= 1'b0;

      if (sample_en_i) begin
        sample_q <= rx_sync;
        sample_old_q <= sample_q;
        median_q <= median;
        chip_phase_q <= chip_phase_d;
        votes_q <= votes_d;
      end

      if (chip_take) begin
        unique case (state_q)
          RxSearch: begin
            window_q <= window_d[SyncLen-2:0];
            if (sync_found) begin
              state_q <= RxData;
              chip_count_q <= '0;
            end
          end
          RxData: begin
            chip_count_q <= chip_count_q + 1'b1;
            if (!chip_count_q[0]) begin
              first_chip_q <= chip;
            end else if (pair_bad) begin
              state_q <= RxSearch;
              window_q <= '0;
              frame_error_q <= 1'b1;
            end else begin
              data_q <= data_d[DataBits-2:0];
              if (frame_end) begin
                state_q <= RxSearch;
                window_q <= '0;
                head_q <= data_d[DataBits-1-:HeadBits];
                frame_valid_q <= (data_d[CrcBits-1:0] == crc);
                frame_error_q <= (data_d[CrcBits-1:0] != crc);
              end
            end
          end
          default: state_q <= RxSearch;
        endcase
      end
    end
  end

  assign frame_valid_o = frame_valid_q;
  assign frame_error_o = frame_error_q;
  assign head_o = head_q;

endmodule
