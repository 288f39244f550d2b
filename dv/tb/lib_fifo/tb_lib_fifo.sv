// FIFO against a queue scoreboard under random push and pop, with resets in traffic

module tb_lib_fifo;

  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned TrafficCycles = 20000;
  localparam int unsigned Width = 16;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic        rst_n;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  int unsigned push_percent;
  int unsigned pop_percent;

  // One FIFO of power-of-two depth, one of odd depth and one single entry
  localparam int unsigned NumBenches = 3;
  localparam int unsigned Depths[NumBenches] = '{4, 5, 1};

  for (genvar g = 0; g < NumBenches; g++) begin : g_bench
    localparam int unsigned Depth = Depths[g];

    logic                       push;
    logic                       pop;
    logic [          Width-1:0] wdata;
    logic [          Width-1:0] rdata;
    logic                       full;
    logic                       empty;
    logic [$clog2(Depth+1)-1:0] level;
    logic [          Width-1:0] model [$];

    blw_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_fifo (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .push_i (push),
        .wdata_i(wdata),
        .full_o (full),
        .pop_i  (pop),
        .rdata_o(rdata),
        .empty_o(empty),
        .level_o(level)
    );

    // Stimulus, legal pushes and pops only
    always @(negedge clk) begin
      wdata = Width'($urandom);
      pop   = !empty && ($urandom_range(99) < pop_percent);
      push  = ($urandom_range(99) < push_percent) && (!full || pop);
    end

    // Scoreboard
    always @(posedge clk) begin
      if (rst_n) begin
        checks++;
        if (int'(level) != model.size() || full !== (model.size() == Depth) ||
            empty !== (model.size() == 0)) begin
          errors++;
          $error("depth %0d: level %0d full %b empty %b, model holds %0d", Depth, level, full,
                 empty, model.size());
        end else if (model.size() > 0 && rdata !== model[0]) begin
          errors++;
          $error("depth %0d: head %h, expected %h", Depth, rdata, model[0]);
        end
        if (pop) begin
          void'(model.pop_front());
        end
        if (push) begin
          model.push_back(wdata);
        end
      end else begin
        model.delete();
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    push_percent = 50;
    pop_percent = 50;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Phases of filling, draining and balance, with a reset in the middle of traffic
    for (int phase = 0; phase < 8; phase++) begin
      case (phase % 4)
        0: begin
          push_percent = 80;
          pop_percent  = 20;
        end
        1: begin
          push_percent = 20;
          pop_percent  = 80;
        end
        2: begin
          push_percent = 100;
          pop_percent  = 100;
        end
        default: begin
          push_percent = 50;
          pop_percent  = 50;
        end
      endcase
      repeat (TrafficCycles / 8) @(posedge clk);
      if (phase == 4) begin
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    @(posedge clk);
    $display("fifo: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
