// SECDED encoder and decoder against the Python code, 18 and 32 data bits

module tb_lib_secded;

  localparam int unsigned WatchdogCycles = 200000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // 18 data bits
  logic [17:0] data18;
  logic [23:0] code18;
  logic [23:0] received18;
  logic [17:0] decoded18;
  logic        single18;
  logic        double18;

  blw_secded_enc #(
      .DataW(18)
  ) u_enc18 (
      .data_i(data18),
      .code_o(code18)
  );

  blw_secded_dec #(
      .DataW(18)
  ) u_dec18 (
      .code_i  (received18),
      .data_o  (decoded18),
      .single_o(single18),
      .double_o(double18)
  );

  // 32 data bits
  logic [31:0] data32;
  logic [38:0] code32;
  logic [38:0] received32;
  logic [31:0] decoded32;
  logic        single32;
  logic        double32;

  blw_secded_enc #(
      .DataW(32)
  ) u_enc32 (
      .data_i(data32),
      .code_o(code32)
  );

  blw_secded_dec #(
      .DataW(32)
  ) u_dec32 (
      .code_i  (received32),
      .data_o  (decoded32),
      .single_o(single32),
      .double_o(double32)
  );

  task automatic expect_decode(input logic [63:0] got_data, input logic got_single,
                               input logic got_double, input logic [63:0] want_data,
                               input logic want_single, input logic want_double, input string what);
    checks++;
    if (got_data !== want_data || got_single !== want_single || got_double !== want_double) begin
      errors++;
      $error("%s: data %h single %b double %b, expected %h %b %b", what, got_data, got_single,
             got_double, want_data, want_single, want_double);
    end
  endtask

  task automatic run18();
    int file;
    logic [17:0] data;
    logic [23:0] code;
    int first;
    int second;
    file = $fopen("secded18.txt", "r");
    if (file == 0) begin
      $fatal(1, "cannot open secded18.txt");
    end
    while ($fscanf(
        file, "%h %h %d %d", data, code, first, second
    ) == 4) begin
      data18 = data;
      received18 = code;
      @(posedge clk);
      checks++;
      if (code18 !== code) begin
        errors++;
        $error("enc18: data %h gave %h, expected %h", data, code18, code);
      end
      expect_decode(64'(decoded18), single18, double18, 64'(data), 1'b0, 1'b0, "dec18 clean");
      for (int position = 0; position < 24; position++) begin
        received18 = code ^ (24'd1 << position);
        @(posedge clk);
        expect_decode(64'(decoded18), single18, double18, 64'(data), 1'b1, 1'b0, "dec18 single");
      end
      received18 = code ^ (24'd1 << first) ^ (24'd1 << second);
      @(posedge clk);
      checks++;
      if (single18 !== 1'b0 || double18 !== 1'b1) begin
        errors++;
        $error("dec18 double at %0d and %0d of %h: single %b double %b", first, second, code,
               single18, double18);
      end
    end
    $fclose(file);
  endtask

  task automatic run32();
    int file;
    logic [31:0] data;
    logic [38:0] code;
    int first;
    int second;
    file = $fopen("secded32.txt", "r");
    if (file == 0) begin
      $fatal(1, "cannot open secded32.txt");
    end
    while ($fscanf(
        file, "%h %h %d %d", data, code, first, second
    ) == 4) begin
      data32 = data;
      received32 = code;
      @(posedge clk);
      checks++;
      if (code32 !== code) begin
        errors++;
        $error("enc32: data %h gave %h, expected %h", data, code32, code);
      end
      expect_decode(64'(decoded32), single32, double32, 64'(data), 1'b0, 1'b0, "dec32 clean");
      for (int position = 0; position < 39; position++) begin
        received32 = code ^ (39'd1 << position);
        @(posedge clk);
        expect_decode(64'(decoded32), single32, double32, 64'(data), 1'b1, 1'b0, "dec32 single");
      end
      received32 = code ^ (39'd1 << first) ^ (39'd1 << second);
      @(posedge clk);
      checks++;
      if (single32 !== 1'b0 || double32 !== 1'b1) begin
        errors++;
        $error("dec32 double at %0d and %0d of %h: single %b double %b", first, second, code,
               single32, double32);
      end
    end
    $fclose(file);
  endtask

  initial begin
    data18 = '0;
    received18 = '0;
    data32 = '0;
    received32 = '0;
    run18();
    run32();
    $display("secded: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
