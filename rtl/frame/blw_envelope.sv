// Envelope stage of the frame half.
// Each filterbank result is squared and summed (re^2 + im^2), its log2 is taken
// and halved, and a one-pole smoother per channel follows with env_alpha from the
// map. The results carry FbOutFrac fraction bits, so we take that many units off
// the halved log2 and stop at zero, which keeps the envelope scale of whole
// results. The stage accepts one record a cycle and holds results in an output
// FIFO; a credit counter stops the producer before that FIFO could overflow.

module blw_envelope
  import blw_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    blw_map_if.unit map,
    blw_chan_if.rx in,
    blw_chan_if.tx out
);

  localparam int unsigned EnergyW = 2 * FbOutW;
  localparam int unsigned ExtraFrac = 8;
  localparam int unsigned StateW = LogW + ExtraFrac;
  localparam int unsigned DiffW = StateW + 1;
  localparam int unsigned AlphaW = 16;
  localparam int unsigned ProductW = DiffW + AlphaW + 1;
  localparam int unsigned BufferDepth = 16;
  localparam int unsigned CreditW = $clog2(BufferDepth + 1);
  localparam int unsigned TagW = ChanW + 1;
  localparam int unsigned RecordW = TagW + LogW;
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

  // Squares
  logic               square_valid_q;
  tag_t               square_tag_q;
  logic [EnergyW-1:0] re_square_q;
  logic [EnergyW-1:0] im_square_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= in_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      square_tag_q <= '{chan: in.chan, last: in.last};
      re_square_q  <= EnergyW'($signed(in.data.re) * $signed(in.data.re));
      im_square_q  <= EnergyW'($signed(in.data.im) * $signed(in.data.im));
    end
  end

  // Energy
  logic               energy_valid_q;
  logic [EnergyW-1:0] energy_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      energy_valid_q <= 1'b0;
    end else begin
      energy_valid_q <= square_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (square_valid_q) begin
      energy_q <= re_square_q + im_square_q;
    end
  end

  // Log2, tags travel beside it
  logic            log_valid;
  logic [LogW-1:0] log_value;
  tag_t            log_tag;
  // The full and empty flags are only read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic            tag_full;
  logic            tag_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  blw_log2 #(
      .InW(EnergyW)
  ) u_log2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(energy_valid_q),
      .x_i    (energy_q),
      .valid_o(log_valid),
      .y_o    (log_value)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  blw_fifo #(
      .Width(TagW),
      .Depth(BufferDepth)
  ) u_tag_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (square_valid_q),
      .wdata_i(square_tag_q),
      .full_o (tag_full),
      .pop_i  (log_valid),
      .rdata_o(log_tag),
      .empty_o(tag_empty),
      .level_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Halving and fraction offset
  localparam logic [LogW-1:0] FracOffset = LogW'(FbOutFrac << LogFrac);

  logic            half_valid_q;
  tag_t            half_tag_q;
  logic [LogW-1:0] half_log;
  logic [LogW-1:0] half_log_q;

  assign half_log = log_value >> 1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      half_valid_q <= 1'b0;
    end else begin
      half_valid_q <= log_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_valid) begin
      half_tag_q <= log_tag;
      half_log_q <= (half_log > FracOffset) ? half_log - FracOffset : '0;
    end
  end

  // Smoother difference
  logic              diff_valid_q;
  tag_t              diff_tag_q;
  logic [StateW-1:0] state_q      [NumChannels];
  logic [StateW-1:0] state_span   [   ChanSpan];
  logic [StateW-1:0] old_state;
  logic [StateW-1:0] old_state_q;
  logic [ DiffW-1:0] diff_q;
  logic [StateW-1:0] target_state;

  assign target_state = {half_log_q, ExtraFrac'(0)};

  // Zero-padded copy for the channel read
  always_comb begin
    state_span = '{default: '0};
    for (int c = 0; c < NumChannels; c++) begin
      state_span[c] = state_q[c];
    end
  end

  assign old_state = state_span[half_tag_q.chan];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      diff_valid_q <= 1'b0;
    end else begin
      diff_valid_q <= half_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (half_valid_q) begin
      diff_tag_q  <= half_tag_q;
      old_state_q <= old_state;
      diff_q      <= {1'b0, target_state} - {1'b0, old_state};
    end
  end

  // Smoother product
  logic                       product_valid_q;
  tag_t                       product_tag_q;
  logic        [  StateW-1:0] product_state_q;
  logic signed [ProductW-1:0] product_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= diff_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (diff_valid_q) begin
      product_tag_q   <= diff_tag_q;
      product_state_q <= old_state_q;
      product_q       <= $signed(diff_q) * $signed({1'b0, map.fields.env_alpha});
    end
  end

  // State update
  logic [StateW-1:0] step;
  logic [StateW-1:0] new_state;

  assign step = StateW'(product_q >>> AlphaW);
  assign new_state = product_state_q + step;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        state_q[c] <= '0;
      end
    end else if (product_valid_q) begin
      state_q[product_tag_q.chan] <= new_state;
    end
  end

  // Output buffer
  logic [RecordW-1:0] record_in;
  logic [RecordW-1:0] record_out;
  /* verilator lint_off UNUSEDSIGNAL */
  logic               record_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               record_empty;

  assign record_in = {product_tag_q, new_state[StateW-1-:LogW]};

  /* verilator lint_off PINCONNECTEMPTY */
  blw_fifo #(
      .Width(RecordW),
      .Depth(BufferDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (product_valid_q),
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
  assign out.last = record_out[LogW];
  assign out.data.env = record_out[LogW-1:0];

endmodule
