// Order and completeness of blw_fifo against a shadow queue

module blw_fifo_formal_chk #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       push_i,
    input logic [          Width-1:0] wdata_i,
    input logic                       full_o,
    input logic                       pop_i,
    input logic [          Width-1:0] rdata_o,
    input logic                       empty_o,
    input logic [$clog2(Depth+1)-1:0] level_o
);

  localparam int unsigned LevelW = $clog2(Depth + 1);

  // Shadow queue, head at entry 0
  logic [ Width-1:0] queue_q [Depth];
  logic [LevelW-1:0] count_q;
  logic              take;
  logic              give;

  assign give = pop_i && (count_q != '0);
  assign take = push_i && ((int'(count_q) < Depth) || give);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (give) begin
          queue_q[i] <= (i + 1 < Depth) ? queue_q[i+1] : queue_q[i];
        end
      end
      if (take) begin
        queue_q[int'(count_q)-int'(give)] <= wdata_i;
      end
      count_q <= count_q + LevelW'(take) - LevelW'(give);
    end
  end

  fifo_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !empty_o |-> rdata_o == queue_q[0])
  else $error("%m: head word %0h, expected %0h", rdata_o, queue_q[0]);

  fifo_level_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_o == count_q)
  else $error("%m: level %0d, expected %0d", level_o, count_q);

  logic unused_full;
  assign unused_full = full_o;

endmodule

bind blw_fifo blw_fifo_formal_chk #(
    .Width(Width),
    .Depth(Depth)
) u_blw_fifo_formal_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .wdata_i(wdata_i),
    .full_o (full_o),
    .pop_i  (pop_i),
    .rdata_o(rdata_o),
    .empty_o(empty_o),
    .level_o(level_o)
);
