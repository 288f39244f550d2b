// Envelope and noise reduction in a chain against the Python model

module tb_envelope_nr;
  import blw_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned MaxSegments = 16;
  localparam int unsigned MaxRecords = 16384;
  localparam int unsigned RecordWords = 4;

  logic clk_i = 1'b0;
  logic rst_ni;
  always #5 clk_i = ~clk_i;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycles = 0;

  always @(posedge clk_i) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // Units under test
  blw_map_if map ();
  blw_chan_if #(.payload_t(fb_result_t)) fb ();
  blw_chan_if #(.payload_t(env_result_t)) env ();
  blw_chan_if #(.payload_t(nr_result_t)) nr ();

  blw_envelope u_envelope (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .map   (map),
      .in    (fb),
      .out   (env)
  );

  blw_noise_red u_noise_red (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .map   (map),
      .in    (env),
      .out   (nr)
  );

  // Vectors
  logic        [31:0] map_words    [  MaxSegments * MapWords];
  logic        [31:0] segment_words[         MaxSegments * 2];
  logic        [31:0] record_words [MaxRecords * RecordWords];
  logic        [31:0] count_words  [                       1];
  int unsigned        num_segments;

  function automatic logic [31:0] field(int unsigned record, int unsigned word);
    return record_words[record*RecordWords+word];
  endfunction

  function automatic void load_map(int unsigned index);
    map_image_t image;
    for (int w = 0; w < MapWords; w++) begin
      image[w] = map_words[index*MapWords+w];
    end
    map.fields  = blw_map_decode(image);
    map.derived = '0;
  endfunction

  // Output monitor
  int unsigned received = 0;
  bit stall_mode = 1'b0;
  bit discard = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni && nr.valid && nr.ready && !discard) begin
      checks++;
      if (nr.chan != ChanW'(received % NumChannels) ||
          nr.last != (received % NumChannels == NumChannels - 1) ||
          nr.data.env != LogW'(field(
              received, 2
          )) || nr.data.gain != LogW'(field(
              received, 3
          ))) begin
        errors++;
        $error("record %0d chan %0d: got env %05h gain %05h, want %05h %05h", received, nr.chan,
               nr.data.env, nr.data.gain, field(received, 2), field(received, 3));
      end
      received++;
    end
  end

  // Back pressure comes in long stalls and in random cycles
  always @(posedge clk_i) begin
    if (stall_mode) begin
      nr.ready <= ($urandom_range(0, 15) == 0);
    end else begin
      nr.ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // Driver, on the falling edge so that ready is settled when it is sampled
  task automatic drive_record(int unsigned record, bit back_to_back);
    @(negedge clk_i);
    fb.valid = 1'b1;
    fb.chan = ChanW'(record % NumChannels);
    fb.last = (record % NumChannels == NumChannels - 1);
    fb.data.re = FbOutW'(field(record, 0));
    fb.data.im = FbOutW'(field(record, 1));
    while (!fb.ready) begin
      @(negedge clk_i);
    end
    @(negedge clk_i);
    fb.valid = 1'b0;
    if (!back_to_back) begin
      repeat ($urandom_range(0, 6)) @(negedge clk_i);
    end
  endtask

  task automatic drive_junk(int unsigned chan);
    @(negedge clk_i);
    fb.valid = 1'b1;
    fb.chan = ChanW'(chan);
    fb.last = 1'b0;
    fb.data.re = FbOutW'($urandom);
    fb.data.im = FbOutW'($urandom);
    while (!fb.ready) begin
      @(negedge clk_i);
    end
  endtask

  int unsigned record;
  int unsigned passes;

  initial begin
    $readmemh("maps.hex", map_words);
    $readmemh("segments.hex", segment_words);
    $readmemh("records.hex", record_words);
    $readmemh("counts.hex", count_words);
    num_segments = count_words[0];
    if (num_segments == 0 || num_segments > MaxSegments) begin
      $fatal(1, "bad segment count %0d", num_segments);
    end

    map.valid = 1'b1;
    map.bank = 1'b0;
    map.elec_disable = '0;
    load_map(0);
    fb.valid = 1'b0;
    fb.chan  = '0;
    fb.last  = 1'b0;
    fb.data  = '0;
    rst_ni   = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;

    record = 0;
    for (int unsigned s = 0; s < num_segments; s++) begin
      while (received < record) begin
        @(posedge clk_i);
      end
      repeat (3) @(posedge clk_i);
      load_map(s);
      // Reset in mid-pass with records in flight, whose results are dropped
      if (segment_words[2*s] != 0) begin
        discard = 1'b1;
        for (int unsigned c = 0; c < 10 + $urandom_range(0, 12); c++) begin
          drive_junk(c);
        end
        @(negedge clk_i);
        fb.valid = 1'b0;
        rst_ni   = 1'b0;
        repeat (3) @(negedge clk_i);
        rst_ni  = 1'b1;
        discard = 1'b0;
      end
      @(posedge clk_i);
      passes = segment_words[2*s+1];
      for (int unsigned p = 0; p < passes; p++) begin
        stall_mode = (p % 5 == 4);
        for (int unsigned c = 0; c < NumChannels; c++) begin
          drive_record(record, p % 2 == 0);
          record++;
        end
      end
    end
    while (received < record) begin
      @(posedge clk_i);
    end

    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
