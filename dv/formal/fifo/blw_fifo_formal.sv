module blw_fifo_formal #(
    parameter int unsigned Width = 4,
    parameter int unsigned Depth = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_i,
    input logic [Width-1:0] wdata_i,
    input logic             pop_i,
    input logic             track_i
);

  localparam int unsigned LevelW = $clog2(Depth + 1);

  logic              full;
  logic              empty;
  logic [ Width-1:0] rdata;
  logic [LevelW-1:0] level;

  blw_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .wdata_i(wdata_i),
      .full_o (full),
      .pop_i  (pop_i),
      .rdata_o(rdata),
      .empty_o(empty),
      .level_o(level)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Use of the FIFO
  always_comb begin
    if (rst_ni) begin
      assume (!(push_i && full && !pop_i));
      assume (!(pop_i && empty));
    end
  end

  // Tracked word and the words ahead of it
  logic              tracking_q;
  logic              done_q;
  logic [ Width-1:0] value_q;
  logic [LevelW-1:0] ahead_q;
  logic              track;

  assign track = track_i && push_i && !tracking_q && !done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      done_q     <= 1'b0;
      value_q    <= '0;
      ahead_q    <= '0;
    end else if (track) begin
      tracking_q <= 1'b1;
      value_q    <= wdata_i;
      ahead_q    <= level - LevelW'(pop_i);
    end else if (tracking_q && pop_i) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
        done_q     <= 1'b1;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Model level
  logic [LevelW-1:0] model_level_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_level_q <= '0;
    end else begin
      model_level_q <= model_level_q + LevelW'(push_i) - LevelW'(pop_i);
    end
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      head_value_a : assert (!(tracking_q && ahead_q == '0) || rdata == value_q);
      in_fifo_a : assert (!tracking_q || ahead_q < level);
      level_a : assert (level == model_level_q);
      level_range_a : assert (int'(level) <= Depth);
      full_a : assert (full == (int'(level) == Depth));
      empty_a : assert (empty == (level == '0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      tracked_out_c : cover (done_q && full);
    end
  end

endmodule
