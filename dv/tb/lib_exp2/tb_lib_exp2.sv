// Pipelined exp2 against the Python bit-true model, every input word, a reset in traffic

module tb_lib_exp2;

  localparam int unsigned WatchdogCycles = 1000000;
  localparam int unsigned LogW = blw_pkg::LogW;
  localparam int unsigned ShiftW = blw_pkg::LogW - blw_pkg::LogFrac;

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

  logic                     valid_in;
  logic signed [  LogW-1:0] x;
  logic                     valid_out;
  logic        [      15:0] mant;
  logic signed [ShiftW-1:0] shift;

  blw_exp2 u_exp2 (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid_in),
      .x_i    (x),
      .valid_o(valid_out),
      .mant_o (mant),
      .shift_o(shift)
  );

  // Expected results with the edge they are due
  logic [15:0] expected_mant[$];
  logic [ShiftW-1:0] expected_shift[$];
  int unsigned due[$];
  int unsigned edges = 0;

  // A reset drops every result in flight, including an input offered in its last cycle
  always @(posedge clk) begin
    edges++;
    if (!rst_n) begin
      expected_mant.delete();
      expected_shift.delete();
      due.delete();
    end else if (valid_out) begin
      checks++;
      if (due.size() == 0) begin
        errors++;
        $error("unexpected output %h %h", mant, shift);
      end else begin
        if (mant !== expected_mant[0] || shift !== expected_shift[0] || edges != due[0]) begin
          errors++;
          $error("mant %h shift %h at edge %0d, expected %h %h at edge %0d", mant, shift, edges,
                 expected_mant[0], expected_shift[0], due[0]);
        end
        void'(expected_mant.pop_front());
        void'(expected_shift.pop_front());
        void'(due.pop_front());
      end
    end else if (due.size() > 0 && edges >= due[0]) begin
      errors++;
      $error("no output at edge %0d", due[0]);
      void'(expected_mant.pop_front());
      void'(expected_shift.pop_front());
      void'(due.pop_front());
    end
  end

  localparam int unsigned NumWords = 1 << LogW;

  logic [15:0] table_mant[NumWords];
  logic [ShiftW-1:0] table_shift[NumWords];

  task automatic offer(input int unsigned word);
    @(negedge clk);
    while ($urandom_range(
        99
    ) < 10) begin
      valid_in = 1'b0;
      x = LogW'($urandom);
      @(negedge clk);
    end
    valid_in = 1'b1;
    x = LogW'(word);
    expected_mant.push_back(table_mant[word]);
    expected_shift.push_back(table_shift[word]);
    due.push_back(edges + 1 + u_exp2.Latency);
  endtask

  task automatic drain();
    @(negedge clk);
    valid_in = 1'b0;
    repeat (u_exp2.Latency + 2) @(negedge clk);
    if (due.size() != 0) begin
      errors++;
      $error("%0d results missing", due.size());
    end
  endtask

  initial begin
    int file;
    logic [LogW-1:0] value;
    logic [15:0] want_mant;
    logic [ShiftW-1:0] want_shift;
    int unsigned count;
    count = 0;
    rst_n = 1'b0;
    valid_in = 1'b0;
    x = '0;
    file = $fopen("exp2.txt", "r");
    if (file == 0) begin
      $fatal(1, "cannot open exp2.txt");
    end
    while ($fscanf(
        file, "%h %h %h", value, want_mant, want_shift
    ) == 3) begin
      table_mant[value]  = want_mant;
      table_shift[value] = want_shift;
      count++;
    end
    $fclose(file);
    if (count != NumWords) begin
      $fatal(1, "exp2.txt holds %0d words, expected %0d", count, NumWords);
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Every input word
    for (int unsigned word = 0; word < NumWords; word++) begin
      offer(word);
    end
    drain();

    // Random words with a reset in mid-traffic
    fork
      begin
        repeat (1000) @(posedge clk);
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
      end
    join_none
    repeat (3000) offer($urandom_range(NumWords - 1));
    drain();

    $display("exp2: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
