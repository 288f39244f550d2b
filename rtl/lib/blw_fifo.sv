// Flop FIFO whose head word is on rdata_o while it is not empty

module blw_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_i,
    input  logic [          Width-1:0] wdata_i,
    output logic                       full_o,
    input  logic                       pop_i,
    output logic [          Width-1:0] rdata_o,
    output logic                       empty_o,
    output logic [$clog2(Depth+1)-1:0] level_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

  logic [ Width-1:0] mem_q   [Depth];
  logic [  PtrW-1:0] write_q;
  logic [  PtrW-1:0] write_d;
  logic [  PtrW-1:0] read_q;
  logic [  PtrW-1:0] read_d;
  logic [LevelW-1:0] level_q;
  logic [LevelW-1:0] level_d;
  logic              push;
  logic              pop;

  assign full_o  = (level_q == FullLevel);
  assign empty_o = (level_q == '0);

  // A push into a full FIFO is taken only together with a pop
  assign pop     = pop_i && !empty_o;
  assign push    = push_i && (!full_o || pop);

  // Pointers and level
  always_comb begin
    write_d = write_q;
    read_d  = read_q;
    level_d = level_q;
    if (push) begin
      write_d = (write_q == LastSlot) ? '0 : write_q + 1'b1;
    end
    if (pop) begin
      read_d = (read_q == LastSlot) ? '0 : read_q + 1'b1;
    end
    if (push && !pop) begin
      level_d = level_q + 1'b1;
    end else if (pop && !push) begin
      level_d = level_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      level_q <= '0;
    end else begin
      write_q <= write_d;
      read_q  <= read_d;
      level_q <= level_d;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[write_q] <= wdata_i;
    end
  end

  assign rdata_o = mem_q[read_q];
  assign level_o = level_q;

endmodule
