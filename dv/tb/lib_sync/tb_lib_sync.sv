// Synchronizer delay and reset synchronizer timing against a delay-line model

module tb_lib_sync;

  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned Width = 3;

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

  // Synchronizers of two and three stages
  localparam int unsigned NumBenches = 2;
  localparam int unsigned StageCounts[NumBenches] = '{2, 3};
  logic [Width-1:0] d;

  for (genvar g = 0; g < NumBenches; g++) begin : g_bench
    localparam int unsigned Stages = StageCounts[g];

    logic [Width-1:0] q;
    logic [Width-1:0] line[$];

    blw_sync #(
        .Width (Width),
        .Stages(Stages)
    ) u_sync (
        .clk_i (clk),
        .rst_ni(rst_n),
        .d_i   (d),
        .q_o   (q)
    );

    // The model line starts as zeros on reset and moves one step per edge
    always @(posedge clk) begin
      if (!rst_n) begin
        line = {};
        repeat (Stages) line.push_back('0);
      end else begin
        checks++;
        if (q !== line[0]) begin
          errors++;
          $error("%0d stages: q %b, expected %b", Stages, q, line[0]);
        end
        void'(line.pop_front());
        line.push_back(d);
      end
    end
  end

  // Reset synchronizer
  logic raw_rst_n;
  logic rst_sync_n;

  blw_rst_sync #(
      .Stages(2)
  ) u_rst_sync (
      .clk_i (clk),
      .rst_ni(raw_rst_n),
      .rst_no(rst_sync_n)
  );

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  always @(negedge clk) begin
    d = Width'($urandom);
  end

  initial begin
    rst_n = 1'b0;
    raw_rst_n = 1'b0;
    d = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Release: rst_no rises on the second edge after rst_ni rises. Both changes of
    // rst_ni fall between a falling and a rising edge, away from the rising edge.
    for (int round = 0; round < 20; round++) begin
      @(negedge clk);
      #($urandom_range(3) + 1);
      raw_rst_n = 1'b1;
      @(posedge clk);
      #1;
      check(rst_sync_n === 1'b0, "rst_no high one edge after release");
      @(posedge clk);
      #1;
      check(rst_sync_n === 1'b1, "rst_no low two edges after release");
      repeat ($urandom_range(5)) @(posedge clk);

      // Assertion: rst_no falls with rst_ni, before any edge
      @(negedge clk);
      #($urandom_range(3) + 1);
      raw_rst_n = 1'b0;
      #1;
      check(rst_sync_n === 1'b0, "rst_no did not follow rst_ni down at once");
      repeat ($urandom_range(3)) @(posedge clk);
      #1;
    end

    // A reset of the data synchronizers in mid-traffic
    repeat (200) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (200) @(posedge clk);

    $display("sync: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
