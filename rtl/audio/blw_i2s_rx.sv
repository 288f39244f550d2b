// I2S receiver for the left channel with a two-entry elastic buffer. SCK, WS and SD
// are oversampled on clk_i and the word is shifted in on rising SCK edges. The buffer
// is read on every slot tick: an empty read repeats the last sample and a write into a
// full buffer drops the new one, and both raise a slip. After two empty reads in a row
// the codec counts as stopped and the output is zero until the next word.
// An SCK that has not risen for IdleCycles counts as idle, and the next start
// takes WS as high, so the first left word after a start is received. Rising
// edges after an idle SCK count only from its first falling edge on, because the
// codec drives WS and SD on falling edges.

module blw_i2s_rx
  import blw_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      sck_i,
    input  logic                      ws_i,
    input  logic                      sd_i,
    input  logic                      read_i,
    output logic signed [SampleW-1:0] data_o,
    output logic                      slip_o,
    output logic                      slip_drop_o
);

  localparam int unsigned WordW = 24;
  localparam int unsigned BitCountW = $clog2(WordW);
  localparam int unsigned Depth = 2;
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
  logic signed [SampleW-1:0] word_sample;

  logic signed [SampleW-1:0] buffer_q[Depth];
  logic wr_ptr_q;
  logic rd_ptr_q;
  logic [1:0] level_q;
  logic started_q;
  logic missed_q;
  logic signed [SampleW-1:0] last_q;
  logic push;
  logic pop;
  logic underflow;
  logic overflow;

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
  assign word_sample = word;

  // Elastic buffer
  assign push = word_valid;
  assign pop = read_i;
  assign underflow = pop && (level_q == '0);
  assign overflow = push && !pop && (level_q == 2'(Depth));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q <= 1'b0;
      rd_ptr_q <= 1'b0;
      level_q <= '0;
      started_q <= 1'b0;
      missed_q <= 1'b0;
      last_q <= '0;
      for (int unsigned e = 0; e < Depth; e++) begin
        buffer_q[e] <= '0;
      end
    end else begin
      if (push && !overflow) begin
        buffer_q[wr_ptr_q] <= word_sample;
        wr_ptr_q <= ~wr_ptr_q;
        started_q <= 1'b1;
      end
      if (pop && !underflow) begin
        rd_ptr_q <= ~rd_ptr_q;
        last_q   <= buffer_q[rd_ptr_q];
        missed_q <= 1'b0;
      end else if (underflow && !push) begin
        missed_q <= 1'b1;
        if (missed_q) begin
          started_q <= 1'b0;
          last_q <= '0;
        end
      end
      if (push && !overflow && !(pop && !underflow)) begin
        level_q <= level_q + 1'b1;
      end else if (!(push && !overflow) && pop && !underflow) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  always_comb begin
    if (!underflow) begin
      data_o = buffer_q[rd_ptr_q];
    end else if (started_q && !missed_q) begin
      data_o = last_q;
    end else begin
      data_o = '0;
    end
  end

  assign slip_o = (underflow && started_q && !missed_q) || overflow;
  assign slip_drop_o = overflow;

endmodule
