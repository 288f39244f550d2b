// Pipelined log2 against the Python bit-true model, 48-bit and 16-bit inputs

module tb_lib_log2;

  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned LogW = blw_pkg::LogW;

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

  localparam int unsigned NumBenches = 2;
  localparam int unsigned Widths[NumBenches] = '{48, 16};
  bit done[NumBenches];

  for (genvar g = 0; g < NumBenches; g++) begin : g_bench
    localparam int unsigned InW = Widths[g];

    logic            valid_in;
    logic [ InW-1:0] x;
    logic            valid_out;
    logic [LogW-1:0] y;

    blw_log2 #(
        .InW(InW)
    ) u_log2 (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .valid_i(valid_in),
        .x_i    (x),
        .valid_o(valid_out),
        .y_o    (y)
    );

    // Expected results with the cycle they are due
    logic [LogW-1:0] expected[$];
    int unsigned due[$];
    int unsigned edges = 0;

    // A reset drops every result in flight, including an input offered in its last cycle
    always @(posedge clk) begin
      edges++;
      if (!rst_n) begin
        expected.delete();
        due.delete();
      end else if (valid_out) begin
        checks++;
        if (expected.size() == 0) begin
          errors++;
          $error("width %0d: unexpected output %h", InW, y);
        end else begin
          if (y !== expected[0] || edges != due[0]) begin
            errors++;
            $error("width %0d: y %h at edge %0d, expected %h at edge %0d", InW, y, edges,
                   expected[0], due[0]);
          end
          void'(expected.pop_front());
          void'(due.pop_front());
        end
      end else if (due.size() > 0 && edges >= due[0]) begin
        errors++;
        $error("width %0d: no output at edge %0d", InW, due[0]);
        void'(expected.pop_front());
        void'(due.pop_front());
      end
    end

    initial begin
      int file;
      logic [InW-1:0] value;
      logic [LogW-1:0] want;
      valid_in = 1'b0;
      x = '0;
      wait (rst_n);
      file = $fopen($sformatf("log2_w%0d.txt", InW), "r");
      if (file == 0) begin
        $fatal(1, "cannot open log2_w%0d.txt", InW);
      end
      while ($fscanf(
          file, "%h %h", value, want
      ) == 2) begin
        @(negedge clk);
        // Back-to-back inputs most of the time, with a random gap now and then
        while ($urandom_range(
            99
        ) < 25) begin
          valid_in = 1'b0;
          x = InW'({$urandom, $urandom});
          @(negedge clk);
        end
        valid_in = 1'b1;
        x = value;
        expected.push_back(want);
        due.push_back(edges + 1 + u_log2.Latency);
      end
      $fclose(file);
      @(negedge clk);
      valid_in = 1'b0;
      repeat (u_log2.Latency + 2) @(negedge clk);
      if (expected.size() != 0) begin
        errors++;
        $error("width %0d: %0d results missing", InW, expected.size());
      end
      done[g] = 1'b1;
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Reset in mid-traffic
    repeat (2000) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;

    wait (done[0] && done[1]);
    $display("log2: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
