// I2S receiver testbench: words, elastic buffer and slips against a behavioural model

module tb_i2s;
  import blw_pkg::*;

  localparam int unsigned ReadCycles = SlotCycles;
  localparam int unsigned SyncDelay = 3;
  localparam longint unsigned MaxCycles = 2_000_000;

  logic clk;
  logic rst_n;
  logic sck;
  logic ws;
  logic sd;
  logic read;
  logic signed [SampleW-1:0] data;
  logic slip;
  logic slip_drop;

  blw_i2s_rx u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .sck_i      (sck),
      .ws_i       (ws),
      .sd_i       (sd),
      .read_i     (read),
      .data_o     (data),
      .slip_o     (slip),
      .slip_drop_o(slip_drop)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference model, stepped on the edges where the receiver sees a word or a read
  logic signed [SampleW-1:0] model_queue[$];
  logic signed [SampleW-1:0] model_last;
  logic model_running;
  logic model_missed;
  logic signed [SampleW-1:0] push_value[longint unsigned];
  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned reads;
  int unsigned repeats;
  int unsigned drops;
  int unsigned words_sent;
  int unsigned starts;
  logic in_stream;

  // The whole word is the sample, at the same full scale
  function automatic logic signed [SampleW-1:0] to_sample(input logic [23:0] word);
    return SampleW'($signed(word));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      logic push;
      logic underflow;
      logic overflow;
      logic signed [SampleW-1:0] want;
      logic want_slip;
      push = push_value.exists(cycle);
      underflow = read && (model_queue.size() == 0);
      overflow = push && !read && (model_queue.size() == 2);
      want_slip = (underflow && model_running && !model_missed) || overflow;
      if (read) begin
        reads++;
        if (!underflow) want = model_queue[0];
        else if (model_running && !model_missed) want = model_last;
        else want = '0;
        checks++;
        if (data !== want) begin
          errors++;
          $error("cycle %0d: read %0d, expected %0d", cycle, data, want);
        end
      end
      checks++;
      if (slip !== want_slip || (want_slip && slip_drop !== overflow)) begin
        errors++;
        $error("cycle %0d: slip %b drop %b, expected %b %b", cycle, slip, slip_drop, want_slip,
               overflow);
      end
      if (want_slip && overflow) drops++;
      if (want_slip && !overflow) repeats++;

      if (read && !underflow) begin
        model_last   = model_queue.pop_front();
        model_missed = 1'b0;
      end else if (underflow && !push) begin
        if (model_missed) begin
          model_running = 1'b0;
          model_last = '0;
        end
        model_missed = 1'b1;
      end
      if (push && !overflow) begin
        model_queue.push_back(push_value[cycle]);
        model_running = 1'b1;
      end
      cycle++;
    end
  end

  // Slot reads
  initial begin
    read = 1'b0;
    wait (rst_n);
    forever begin
      repeat (ReadCycles - 1) @(posedge clk);
      read <= 1'b1;
      @(posedge clk);
      read <= 1'b0;
    end
  end

  // Codec: data and WS change after the falling edge, the MSB one bit after WS falls.
  // A codec that starts from idle raises SCK once before it drives anything, then
  // sends one bit with WS low ahead of its first frame.
  task automatic send_frames(input int unsigned frames, input int unsigned half_period);
    if (!in_stream) begin
      sck <= 1'b1;
      repeat (half_period) @(posedge clk);
      sck <= 1'b0;
      ws  <= 1'b0;
      sd  <= 1'b0;
      repeat (half_period) @(posedge clk);
      sck <= 1'b1;
      repeat (half_period) @(posedge clk);
      starts++;
    end
    for (int unsigned f = 0; f < frames; f++) begin
      logic [23:0] left;
      logic [23:0] right;
      case (words_sent % 7)
        0: left = 24'h7FFFFF;
        1: left = 24'h800000;
        2: left = 24'h00001F;
        default: left = 24'($urandom);
      endcase
      right = 24'($urandom);
      for (int unsigned b = 0; b < 64; b++) begin
        logic [31:0] slot_word;
        int unsigned position;
        position  = b % 32;
        slot_word = (b < 32) ? {left, 8'h00} : {right, 8'h00};
        sck <= 1'b0;
        ws  <= (b >= 31 && b < 63);
        sd  <= slot_word[31-position];
        repeat (half_period) @(posedge clk);
        sck <= 1'b1;
        if (b == 23) begin
          push_value[cycle+SyncDelay] = to_sample(left);
        end
        repeat (half_period) @(posedge clk);
      end
      words_sent++;
      in_stream = 1'b1;
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    sck = 1'b0;
    ws = 1'b1;
    sd = 1'b0;
    cycle = 0;
    errors = 0;
    checks = 0;
    reads = 0;
    repeats = 0;
    drops = 0;
    words_sent = 0;
    starts = 0;
    in_stream = 1'b0;
    model_last = '0;
    model_running = 1'b0;
    model_missed = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Idle codec, then locked frames at an offset from the reads
    repeat (5 * ReadCycles + 1000) @(posedge clk);
    send_frames(30, 20);

    // Fast codec drops, slow codec repeats
    send_frames(45, 19);
    send_frames(30, 20);
    send_frames(45, 21);
    send_frames(20, 20);

    // Codec stops
    sck <= 1'b0;
    in_stream = 1'b0;
    repeat (6 * ReadCycles) @(posedge clk);
    send_frames(10, 20);
    repeat (2 * ReadCycles) @(posedge clk);

    if (drops == 0 || repeats == 0) begin
      errors++;
      $error("slips not exercised: %0d drops, %0d repeats", drops, repeats);
    end
    if (errors == 0 && checks > 0 && reads > 100) begin
      $display("%0d reads, %0d drops and %0d repeats match the model, first words of %0d starts included",
               reads, drops, repeats, starts);
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

endmodule
