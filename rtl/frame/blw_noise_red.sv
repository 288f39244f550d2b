// Noise reduction stage of the frame half.
// Every channel keeps a noise floor that drops to the smoothed envelope at once
// and otherwise rises by nr_rise per frame. The SNR above that floor sets a gain
// target below nr_knee, and the applied gain moves toward it within the slew
// limits. Results wait in an output FIFO guarded by a credit counter.

module blw_noise_red
  import blw_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    blw_map_if.unit map,
    blw_chan_if.rx in,
    blw_chan_if.tx out
);

  localparam int unsigned BufferDepth = 8;
  localparam int unsigned CreditW = $clog2(BufferDepth + 1);
  localparam int unsigned KneeW = 16;
  localparam int unsigned SlopeW = 9;
  localparam int unsigned SlopeFrac = 8;
  localparam int unsigned AttenProductW = KneeW + SlopeW;
  localparam int unsigned AttenW = AttenProductW - SlopeFrac + 1;
  localparam int unsigned StepW = LogW + 1;
  localparam int unsigned RecordW = ChanW + 1 + 2 * LogW;
  localparam int unsigned ChanSpan = 2 ** ChanW;

  typedef struct packed {
    logic [ChanW-1:0] chan;
    logic             last;
  } tag_t;

  // Credits
  logic               in_fire;
  logic               out_fire;
  logic [CreditW-1:0] credit_q;
  logic [CreditW-1:0] credit_d;

  assign in.ready = (credit_q < CreditW'(BufferDepth));
  assign in_fire  = in.valid && in.ready;
  assign out_fire = out.valid && out.ready;

  always_comb begin
    credit_d = credit_q;
    if (in_fire && !out_fire) begin
      credit_d = credit_q + 1'b1;
    end else if (!in_fire && out_fire) begin
      credit_d = credit_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_d;
    end
  end

  // Input register
  logic            input_valid_q;
  tag_t            input_tag_q;
  logic [LogW-1:0] input_env_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      input_valid_q <= 1'b0;
    end else begin
      input_valid_q <= in_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      input_tag_q <= '{chan: in.chan, last: in.last};
      input_env_q <= in.data.env;
    end
  end

  // Floor and SNR
  logic [LogW-1:0] floor_q      [NumChannels];
  logic [LogW-1:0] floor_span   [   ChanSpan];
  logic [  LogW:0] raised_floor;
  logic [LogW-1:0] new_floor;
  logic            snr_valid_q;
  tag_t            snr_tag_q;
  logic [LogW-1:0] snr_env_q;
  logic [LogW-1:0] snr_q;

  // Zero-padded copy for the channel read
  always_comb begin
    floor_span = '{default: '0};
    for (int c = 0; c < NumChannels; c++) begin
      floor_span[c] = floor_q[c];
    end
  end

  assign raised_floor = {1'b0, floor_span[input_tag_q.chan]} + (LogW + 1)'(map.fields.nr_rise);
  assign new_floor = ({1'b0, input_env_q} < raised_floor) ? input_env_q : raised_floor[LogW-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        floor_q[c] <= '0;
      end
    end else if (input_valid_q) begin
      floor_q[input_tag_q.chan] <= new_floor;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snr_valid_q <= 1'b0;
    end else begin
      snr_valid_q <= input_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (input_valid_q) begin
      snr_tag_q <= input_tag_q;
      snr_env_q <= input_env_q;
      snr_q     <= input_env_q - new_floor;
    end
  end

  // Attenuation below the knee
  logic                     above_knee;
  logic [        KneeW-1:0] deficit;
  logic                     atten_valid_q;
  tag_t                     atten_tag_q;
  logic [         LogW-1:0] atten_env_q;
  logic                     atten_above_q;
  logic [AttenProductW-1:0] atten_product_q;

  assign above_knee = (snr_q >= LogW'(map.fields.nr_knee));
  assign deficit = map.fields.nr_knee - snr_q[KneeW-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      atten_valid_q <= 1'b0;
    end else begin
      atten_valid_q <= snr_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snr_valid_q) begin
      atten_tag_q     <= snr_tag_q;
      atten_env_q     <= snr_env_q;
      atten_above_q   <= above_knee;
      atten_product_q <= deficit * map.fields.nr_slope;
    end
  end

  // Gain target
  logic        [AttenW-1:0] atten_rounded;
  logic        [AttenW-1:0] atten_limited;
  logic                     target_valid_q;
  tag_t                     target_tag_q;
  logic        [  LogW-1:0] target_env_q;
  logic signed [  LogW-1:0] target_q;

  assign atten_rounded = AttenW'(({1'b0, atten_product_q} + (AttenProductW + 1)'(1 << (SlopeFrac - 1)))
      >> SlopeFrac);
  assign atten_limited = (atten_rounded > AttenW'(map.fields.nr_floor)) ?
      AttenW'(map.fields.nr_floor) : atten_rounded;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      target_valid_q <= 1'b0;
    end else begin
      target_valid_q <= atten_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (atten_valid_q) begin
      target_tag_q <= atten_tag_q;
      target_env_q <= atten_env_q;
      target_q     <= atten_above_q ? '0 : -$signed(LogW'(atten_limited));
    end
  end

  // Slew-limited gain
  logic signed [LogW-1:0] gain_q   [NumChannels];
  logic signed [LogW-1:0] gain_span[ChanSpan];
  logic signed [LogW-1:0] old_gain;
  logic signed [StepW-1:0] gap;
  logic signed [StepW-1:0] slew_up;
  logic signed [StepW-1:0] slew_down;
  logic signed [LogW-1:0] new_gain;

  // Zero-padded copy for the channel read
  always_comb begin
    gain_span = '{default: '0};
    for (int c = 0; c < NumChannels; c++) begin
      gain_span[c] = gain_q[c];
    end
  end

  assign old_gain = gain_span[target_tag_q.chan];
  assign gap = StepW'(target_q) - StepW'(old_gain);
  assign slew_up = $signed(StepW'(map.fields.nr_slew_up));
  assign slew_down = -$signed(StepW'(map.fields.nr_slew_down));

  always_comb begin
    if (gap > slew_up) begin
      new_gain = LogW'(StepW'(old_gain) + slew_up);
    end else if (gap < slew_down) begin
      new_gain = LogW'(StepW'(old_gain) + slew_down);
    end else begin
      new_gain = target_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        gain_q[c] <= '0;
      end
    end else if (target_valid_q) begin
      gain_q[target_tag_q.chan] <= new_gain;
    end
  end

  // Output buffer
  logic [RecordW-1:0] record_in;
  logic [RecordW-1:0] record_out;
  // The full flag is only read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               record_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               record_empty;

  assign record_in = {target_tag_q, target_env_q, new_gain};

  /* verilator lint_off PINCONNECTEMPTY */
  blw_fifo #(
      .Width(RecordW),
      .Depth(BufferDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (target_valid_q),
      .wdata_i(record_in),
      .full_o (record_full),
      .pop_i  (out_fire),
      .rdata_o(record_out),
      .empty_o(record_empty),
      .level_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign out.valid = !record_empty;
  assign out.chan = record_out[RecordW-1-:ChanW];
  assign out.last = record_out[2*LogW];
  assign out.data.env = record_out[2*LogW-1:LogW];
  assign out.data.gain = record_out[LogW-1:0];

endmodule
