// I2S receiver for the left channel. SCK, WS and SD are oversampled on clk_i and the
// word is shifted in on rising SCK edges, and each completed left word is pushed out
// in the cycle its last edge is seen. An SCK that has not risen for IdleCycles counts
// as idle, and the next start takes WS as high, so the first left word after a start
// is received. Rising edges after an idle SCK count only from its first falling edge
// on, because the codec drives WS and SD on falling edges.

module blw_i2s_rx
  import blw_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      sck_i,
    input  logic                      ws_i,
    input  logic                      sd_i,
    output logic                      valid_o,
    output logic signed [SampleW-1:0] data_o
);

  localparam int unsigned WordW = 24;
  localparam int unsigned BitCountW = $clog2(WordW);
  localparam int unsigned IdleCycles = 256;
  localparam int unsigned IdleCountW = $clog2(IdleCycles + 1);

  if (SampleW != WordW) begin : gen_width_check
    $error("the sample carries the whole I2S word");
  end

  logic [2:0] pins_sync;
  logic sck;
  logic ws;
  logic sd;
  logic sck_q;
  logic ws_q;
  logic sck_rise;
  logic sck_fall;
  logic wait_fall_q;
  logic [IdleCountW-1:0] idle_count_q;
  logic sck_idle;

  logic collecting_q;
  logic [BitCountW-1:0] bit_count_q;
  logic [WordW-2:0] shift_q;
  logic word_valid;
  logic signed [WordW-1:0] word;

  // Pin synchronizer
  blw_sync #(
      .Width (3),
      .Stages(2)
  ) u_pin_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({sck_i, ws_i, sd_i}),
      .q_o   (pins_sync)
  );

  assign sck = pins_sync[2];
  assign ws  = pins_sync[1];
  assign sd  = pins_sync[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sck_q <= 1'b0;
    end else begin
      sck_q <= sck;
    end
  end

  assign sck_rise = sck && !sck_q;
  assign sck_fall = !sck && sck_q;

  // Idle clock
  // The count starts at zero after reset, so a codec that is already running
  // when reset ends is not taken as starting, and its partial word is skipped.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      idle_count_q <= '0;
    end else if (sck_rise) begin
      idle_count_q <= '0;
    end else if (!sck_idle) begin
      idle_count_q <= idle_count_q + 1'b1;
    end
  end

  assign sck_idle = (idle_count_q == IdleCountW'(IdleCycles));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_fall_q <= 1'b0;
    end else if (sck_fall) begin
      wait_fall_q <= 1'b0;
    end else if (sck_idle) begin
      wait_fall_q <= 1'b1;
    end
  end

  // Word assembly
  // The left word starts one SCK after WS falls, so the edge that first sees WS low
  // still carries the last bit of the right word.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ws_q <= 1'b0;
      collecting_q <= 1'b0;
      bit_count_q <= '0;
      shift_q <= '0;
    end else if (sck_rise && !wait_fall_q) begin
      ws_q <= ws;
      if (ws_q && !ws) begin
        collecting_q <= 1'b1;
        bit_count_q  <= '0;
      end else if (collecting_q) begin
        shift_q <= {shift_q[WordW-3:0], sd};
        bit_count_q <= bit_count_q + 1'b1;
        if (bit_count_q == BitCountW'(WordW - 1)) begin
          collecting_q <= 1'b0;
        end
      end
    end else if (sck_idle) begin
      ws_q <= 1'b1;
      collecting_q <= 1'b0;
    end
  end

  assign word_valid = sck_rise && !wait_fall_q && collecting_q && !(ws_q && !ws)
      && (bit_count_q == BitCountW'(WordW - 1));
  assign word = {shift_q, sd};

  // The whole word is the sample
  assign valid_o = word_valid;
  assign data_o = word;

endmodule
