// Background CRC-32 check of the banks in use.
// We read one word a cycle from the compute-side bank, then from the playout-side bank
// when it differs, and compare each result with the bank's own CRC word. A restart
// (fault clear or any bank switch) begins a new pass, and clean_o rises only after a
// whole pass with no mismatch since then.

module blw_crc_sweep
  import blw_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                map_valid_i,
    input  logic                compute_bank_i,
    input  logic                playout_bank_i,
    input  logic                restart_i,
    output logic                read_bank_o,
    output logic [MapAddrW-1:0] read_word_o,
    input  logic [        31:0] read_data_i,
    output logic                mismatch_o,
    output logic                mismatch_bank_o,
    output logic                clean_o
);

  typedef enum logic [2:0] {
    StIdle,
    StClear,
    StFeed,
    StSettle,
    StCompare
  } state_e;

  state_e state_q;
  logic [MapAddrW-1:0] word_q;
  logic bank_q;
  logic second_q;
  logic failed_q;
  logic clean_q;
  logic mismatch_q;
  logic [31:0] crc_value;
  logic crc_clear;
  logic crc_en;
  logic last_bank;
  logic mismatch;

  blw_crc32 #(
      .DataW(32)
  ) u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(crc_clear),
      .en_i   (crc_en),
      .data_i (read_data_i),
      .crc_o  (crc_value)
  );

  assign crc_clear = (state_q == StClear);
  assign crc_en = (state_q == StFeed);
  assign last_bank = second_q || (compute_bank_i == playout_bank_i);
  assign mismatch = (state_q == StCompare) && (crc_value != read_data_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      word_q     <= '0;
      bank_q     <= 1'b0;
      second_q   <= 1'b0;
      failed_q   <= 1'b0;
      clean_q    <= 1'b0;
      mismatch_q <= 1'b0;
    end else begin
      mismatch_q <= 1'b0;
      if (!map_valid_i || restart_i) begin
        state_q  <= map_valid_i ? StClear : StIdle;
        bank_q   <= compute_bank_i;
        second_q <= 1'b0;
        failed_q <= 1'b0;
        clean_q  <= 1'b0;
      end else begin
        case (state_q)
          StIdle: begin
            state_q  <= StClear;
            bank_q   <= compute_bank_i;
            second_q <= 1'b0;
          end

          StClear: begin
            state_q <= StFeed;
            word_q  <= '0;
          end

          StFeed: begin
            word_q <= word_q + 1'b1;
            if (word_q == MapAddrW'(MapWCrc - 1)) begin
              state_q <= StSettle;
            end
          end

          // The CRC register takes the last word on this edge, and word_q already
          // points at the CRC word for the compare.
          StSettle: state_q <= StCompare;

          StCompare: begin
            if (mismatch) begin
              failed_q <= 1'b1;
              clean_q <= 1'b0;
              // Report once per pass series, so a stuck bit cannot flood the log
              mismatch_q <= !failed_q;
            end
            state_q <= StClear;
            if (last_bank) begin
              bank_q   <= compute_bank_i;
              second_q <= 1'b0;
              if (!failed_q && !mismatch) begin
                clean_q <= 1'b1;
              end
            end else begin
              bank_q   <= playout_bank_i;
              second_q <= 1'b1;
            end
          end

          default: state_q <= StIdle;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mismatch_bank_o <= 1'b0;
    end else if (mismatch) begin
      mismatch_bank_o <= bank_q;
    end
  end

  assign read_bank_o = bank_q;
  assign read_word_o = word_q;
  assign mismatch_o  = mismatch_q;
  // The clean flag falls with the restart itself, so a compute tick in the cycle after a
  // fault clear cannot arm a list on the sweep from before the clear
  assign clean_o     = clean_q && !restart_i;

endmodule
