// Manchester chip decoder
//
// We sample the synchronized line on every sample_en_i. The chip phase restarts on
// every edge of the median of the last three samples and otherwise wraps after
// SamplesPerChip samples, and a chip is the majority of the samples of its middle
// half. Chips are searched for the sync word, then the Manchester pairs are checked
// and the data bits shifted in, with the CRC-16 running over the first PayloadBits.
// The strobes are combinational in the cycle that decides their chip, so each receiver
// registers the results it keeps.

module blw_chip_decoder
  import blw_pkg::*;
#(
    parameter int unsigned SamplesPerChip = 16,
    parameter int unsigned PayloadBits = 24,
    // A sync word restarts the frame even inside one, and ends that frame in an error
    parameter bit SyncInFrame = 1'b0
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   sample_en_i,
    input  logic                   enable_i,
    input  logic                   rx_i,
    output logic                   sync_o,
    output logic                   frame_end_o,
    output logic                   frame_valid_o,
    output logic                   frame_error_o,
    output logic [PayloadBits-1:0] payload_o
);

  localparam int unsigned SyncLen = 16;
  localparam int unsigned CrcBits = 16;
  localparam int unsigned DataBits = PayloadBits + CrcBits;
  localparam int unsigned DataChips = 2 * DataBits;
  localparam int unsigned ChipPhaseW = $clog2(SamplesPerChip);
  localparam int unsigned ChipCountW = $clog2(DataChips);
  localparam int unsigned BitCountW = $clog2(DataBits);
  // The median edge comes one sample after the line edge, so the middle half of the
  // chip starts one phase early
  localparam logic [ChipPhaseW-1:0] WindowFirst = ChipPhaseW'(SamplesPerChip / 4 - 1);
  localparam logic [ChipPhaseW-1:0] WindowLast = ChipPhaseW'(3 * SamplesPerChip / 4 - 2);
  localparam logic [ChipPhaseW-1:0] ChipPhaseLast = ChipPhaseW'(SamplesPerChip - 1);
  localparam int unsigned VoteW = $clog2(SamplesPerChip / 2 + 1);
  localparam logic [VoteW-1:0] VoteHalf = VoteW'(SamplesPerChip / 4);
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
  logic                       window_run;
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
  logic                       crc_match;
  logic      [   CrcBits-1:0] crc;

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
  assign chip_take = sample_en_i && (chip_phase_d == WindowLast);
  assign chip = (votes_d > VoteHalf);

  // Sync search and Manchester pairs
  assign window_run = SyncInFrame || (state_q == RxSearch);
  assign window_d = {window_q, chip};
  assign sync_found = enable_i && chip_take && window_run && (window_d == SyncChips);
  assign pair_done = chip_take && (state_q == RxData) && chip_count_q[0] && !sync_found;
  assign pair_bad = pair_done && (chip == first_chip_q);
  assign bit_index = BitCountW'(chip_count_q >> 1);
  assign data_d = {data_q, first_chip_q};
  assign frame_end = pair_done && !pair_bad && (chip_count_q == LastChip);
  assign crc_en = pair_done && !pair_bad && (bit_index < BitCountW'(PayloadBits));
  assign crc_match = (data_d[CrcBits-1:0] == crc);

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
    end else begin
      if (sample_en_i) begin
        sample_q <= rx_sync;
        sample_old_q <= sample_q;
        median_q <= median;
        chip_phase_q <= chip_phase_d;
        votes_q <= votes_d;
      end

      if (!enable_i) begin
        state_q  <= RxSearch;
        window_q <= '0;
      end else if (chip_take) begin
        if (window_run) begin
          window_q <= window_d[SyncLen-2:0];
        end else if (pair_bad || frame_end) begin
          window_q <= '0;
        end

        if (sync_found) begin
          state_q <= RxData;
          chip_count_q <= '0;
        end else if (state_q == RxData) begin
          chip_count_q <= chip_count_q + 1'b1;
          if (!chip_count_q[0]) begin
            first_chip_q <= chip;
          end else if (pair_bad) begin
            state_q <= RxSearch;
          end else begin
            data_q <= data_d[DataBits-2:0];
            if (frame_end) begin
              state_q <= RxSearch;
            end
          end
        end
      end
    end
  end

  assign sync_o = sync_found;
  assign frame_end_o = enable_i && frame_end;
  assign frame_valid_o = enable_i && frame_end && crc_match;
  assign frame_error_o = enable_i && (pair_bad || (frame_end && !crc_match) ||
      (sync_found && (state_q == RxData)));
  assign payload_o = data_d[DataBits-1-:PayloadBits];

endmodule
