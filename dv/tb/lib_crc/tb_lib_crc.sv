// CRC-16 (serial and byte-wide) and CRC-32 against Python references

module tb_lib_crc;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned MaxWords = 128;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // Units under test
  logic        serial_clear;
  logic        serial_en;
  logic        serial_data;
  logic [15:0] serial_crc;

  blw_crc16 #(
      .DataW(1)
  ) u_crc16_serial (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(serial_clear),
      .en_i   (serial_en),
      .data_i (serial_data),
      .crc_o  (serial_crc)
  );

  logic        byte_clear;
  logic        byte_en;
  logic [ 7:0] byte_data;
  logic [15:0] byte_crc;

  blw_crc16 #(
      .DataW(8)
  ) u_crc16_byte (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(byte_clear),
      .en_i   (byte_en),
      .data_i (byte_data),
      .crc_o  (byte_crc)
  );

  logic        word_clear;
  logic        word_en;
  logic [31:0] word_data;
  logic [31:0] word_crc;

  blw_crc32 u_crc32 (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(word_clear),
      .en_i   (word_en),
      .data_i (word_data),
      .crc_o  (word_crc)
  );

  // Random idle cycles between data, and a start either by a lone clear or by clear with data
  function automatic bit coin(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic expect_crc(input logic [31:0] got, input logic [31:0] want, input string what,
                            input int unsigned index);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s message %0d: crc %h, expected %h", what, index, got, want);
    end
  endtask

  task automatic run_serial();
    int file;
    int count;
    logic [127:0] value;
    logic [15:0] want;
    int unsigned index = 0;
    bit joined;
    file = $fopen("crc16_serial.txt", "r");
    if (file == 0) begin
      $fatal(1, "cannot open crc16_serial.txt");
    end
    while ($fscanf(
        file, "%d %h %h", count, value, want
    ) == 3) begin
      joined = coin(50);
      if (!joined) begin
        serial_clear <= 1'b1;
        @(posedge clk);
        serial_clear <= 1'b0;
      end
      for (int i = count - 1; i >= 0; i--) begin
        while (coin(
            20
        )) begin
          serial_en   <= 1'b0;
          serial_data <= 1'($urandom);
          @(posedge clk);
        end
        serial_clear <= joined && (i == count - 1);
        serial_en <= 1'b1;
        serial_data <= value[i];
        @(posedge clk);
        serial_clear <= 1'b0;
      end
      serial_en <= 1'b0;
      @(posedge clk);
      expect_crc(32'(serial_crc), 32'(want), "crc16 serial", index);
      index++;
    end
    $fclose(file);
  endtask

  task automatic run_bytes();
    int file;
    int count;
    logic [255:0] value;
    logic [15:0] want;
    int unsigned index = 0;
    bit joined;
    file = $fopen("crc16_bytes.txt", "r");
    if (file == 0) begin
      $fatal(1, "cannot open crc16_bytes.txt");
    end
    while ($fscanf(
        file, "%d %h %h", count, value, want
    ) == 3) begin
      joined = coin(50);
      if (!joined) begin
        byte_clear <= 1'b1;
        @(posedge clk);
        byte_clear <= 1'b0;
      end
      for (int i = count - 1; i >= 0; i--) begin
        while (coin(
            20
        )) begin
          byte_en   <= 1'b0;
          byte_data <= 8'($urandom);
          @(posedge clk);
        end
        byte_clear <= joined && (i == count - 1);
        byte_en <= 1'b1;
        byte_data <= value[8*i+:8];
        @(posedge clk);
        byte_clear <= 1'b0;
      end
      byte_en <= 1'b0;
      @(posedge clk);
      expect_crc(32'(byte_crc), 32'(want), "crc16 bytes", index);
      index++;
    end
    $fclose(file);
  endtask

  task automatic run_words();
    int file;
    int count;
    logic [32*MaxWords-1:0] value;
    logic [31:0] want;
    int unsigned index = 0;
    bit joined;
    file = $fopen("crc32_words.txt", "r");
    if (file == 0) begin
      $fatal(1, "cannot open crc32_words.txt");
    end
    while ($fscanf(
        file, "%d %h %h", count, value, want
    ) == 3) begin
      joined = coin(50);
      if (!joined) begin
        word_clear <= 1'b1;
        @(posedge clk);
        word_clear <= 1'b0;
      end
      for (int i = 0; i < count; i++) begin
        while (coin(
            20
        )) begin
          word_en   <= 1'b0;
          word_data <= $urandom;
          @(posedge clk);
        end
        word_clear <= joined && (i == 0);
        word_en <= 1'b1;
        word_data <= value[32*i+:32];
        @(posedge clk);
        word_clear <= 1'b0;
      end
      word_en <= 1'b0;
      @(posedge clk);
      expect_crc(word_crc, want, "crc32", index);
      index++;
    end
    $fclose(file);
  endtask

  // Reset value is the initial value, so a message may start without a clear
  task automatic run_after_reset();
    rst_n <= 1'b0;
    serial_en <= 1'b1;
    byte_en <= 1'b1;
    word_en <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    serial_en <= 1'b0;
    byte_en <= 1'b0;
    word_en <= 1'b0;
    @(posedge clk);
    expect_crc(32'(serial_crc), 32'hFFFF, "crc16 serial after reset", 0);
    expect_crc(32'(byte_crc), 32'hFFFF, "crc16 bytes after reset", 0);
    expect_crc(word_crc, 32'h0, "crc32 after reset", 0);
  endtask

  initial begin
    rst_n = 1'b0;
    serial_clear = 1'b0;
    serial_en = 1'b0;
    serial_data = 1'b0;
    byte_clear = 1'b0;
    byte_en = 1'b0;
    byte_data = '0;
    word_clear = 1'b0;
    word_en = 1'b0;
    word_data = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      run_serial();
      run_bytes();
      run_words();
    join
    run_after_reset();
    $display("crc: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
