// Channel selector against the Python model: CIS and n-of-m lists

module tb_chan_select;
  import blw_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned MaxPasses = 512;
  localparam int unsigned PassWords = 3 + NumChannels + 3 * NumChannels;
  localparam int unsigned ListWords = 1 + 4 * NumChannels;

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

  // Unit under test
  blw_tick_if tick ();
  blw_map_if map ();
  blw_chan_if #(.payload_t(loud_result_t)) in ();
  blw_list_if list ();

  blw_chan_select dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tick  (tick),
      .map   (map),
      .in    (in),
      .list  (list)
  );

  // Vectors
  logic [31:0] map_words[MaxPasses * MapWords];
  logic [31:0] pass_words[MaxPasses * PassWords];
  logic [31:0] list_words[MaxPasses * ListWords];
  logic [31:0] count_words[1];
  int unsigned num_passes;

  function automatic logic [31:0] pass_field(int unsigned index, int unsigned word);
    return pass_words[index*PassWords+word];
  endfunction

  function automatic logic [31:0] list_field(int unsigned index, int unsigned word);
    return list_words[index*ListWords+word];
  endfunction

  task automatic load_pass(int unsigned index);
    map_image_t image;
    for (int w = 0; w < MapWords; w++) begin
      image[w] = map_words[index*MapWords+w];
    end
    map.fields = blw_map_decode(image);
    map.derived = '0;
    map.derived.chan_count = (ChanW + 1)'(pass_field(index, 0));
    map.elec_disable = NumElectrodes'(pass_field(index, 1));
    tick.frame_count = pass_field(index, 2);
    for (int p = 0; p < NumChannels; p++) begin
      map.derived.order_chan[p] = ChanW'(pass_field(index, 3 + p));
    end
  endtask

  // List monitor
  int unsigned pass_index = 0;
  int unsigned entry = 0;
  int unsigned lists_done = 0;
  int unsigned pulses_seen = 0;

  always @(posedge clk_i) begin
    if (rst_ni && list.valid && list.ready) begin
      int unsigned base;
      base = 1 + 4 * entry;
      checks++;
      pulses_seen++;
      if (entry >= list_field(
              pass_index, 0
          ) || list.pulse.slot != ChanW'(list_field(
              pass_index, base
          )) || list.pulse.chan != ChanW'(list_field(
              pass_index, base + 1
          )) || list.pulse.electrode != ElecW'(list_field(
              pass_index, base + 2
          )) || list.pulse.level != LevelW'(list_field(
              pass_index, base + 3
          ))) begin
        errors++;
        $error("pass %0d entry %0d: got slot %0d chan %0d electrode %0d level %0d", pass_index,
               entry, list.pulse.slot, list.pulse.chan, list.pulse.electrode, list.pulse.level);
      end
      entry++;
    end
    if (rst_ni && list.done && list.ready) begin
      checks++;
      if (list.count != FrameSlotsW'(list_field(
              pass_index, 0
          )) || entry != list_field(
              pass_index, 0
          )) begin
        errors++;
        $error("pass %0d: count %0d after %0d entries, want %0d", pass_index, list.count, entry,
               list_field(pass_index, 0));
      end
      entry = 0;
      pass_index++;
      lists_done++;
    end
  end

  always @(posedge clk_i) begin
    list.ready <= ($urandom_range(0, 2) != 0);
  end

  // Driver, on the falling edge so that ready is settled when it is sampled
  task automatic drive_record(int unsigned index, int unsigned chan, bit back_to_back);
    @(negedge clk_i);
    in.valid = 1'b1;
    in.chan = ChanW'(chan);
    in.last = (chan == NumChannels - 1);
    in.data.env = LogW'(pass_field(index, 3 + NumChannels + 3 * chan));
    in.data.electrode = ElecW'(pass_field(index, 3 + NumChannels + 3 * chan + 1));
    in.data.level = LevelW'(pass_field(index, 3 + NumChannels + 3 * chan + 2));
    in.data.mismatch = 1'b0;
    while (!in.ready) begin
      @(negedge clk_i);
    end
    @(negedge clk_i);
    in.valid = 1'b0;
    if (!back_to_back) begin
      repeat ($urandom_range(0, 2)) @(negedge clk_i);
    end
  endtask

  initial begin
    $readmemh("maps.hex", map_words);
    $readmemh("passes.hex", pass_words);
    $readmemh("lists.hex", list_words);
    $readmemh("counts.hex", count_words);
    num_passes = count_words[0];
    if (num_passes == 0 || num_passes > MaxPasses) begin
      $fatal(1, "bad pass count %0d", num_passes);
    end

    map.valid = 1'b1;
    map.bank = 1'b0;
    tick.compute_tick = 1'b0;
    tick.slot_tick = 1'b0;
    load_pass(0);
    in.valid = 1'b0;
    in.chan  = '0;
    in.last  = 1'b0;
    in.data  = '0;
    rst_ni   = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    for (int unsigned p = 0; p < num_passes; p++) begin
      bit back_to_back;
      while (lists_done < p) begin
        @(posedge clk_i);
      end
      load_pass(p);
      back_to_back = (p % 3 == 0);

      // Reset in mid-collection; the partial pass must leave no trace
      if (p % 7 == 5) begin
        for (int unsigned c = 0; c < 1 + $urandom_range(0, 21); c++) begin
          drive_record(p, c, 1'b1);
        end
        @(negedge clk_i);
        rst_ni = 1'b0;
        repeat (2) @(negedge clk_i);
        rst_ni = 1'b1;
      end

      for (int unsigned c = 0; c < NumChannels; c++) begin
        drive_record(p, c, back_to_back);
      end

      // A run-time disable after the candidates are marked leaves this list as it is
      if (p % 4 == 2) begin
        repeat (2) @(negedge clk_i);
        map.elec_disable = NumElectrodes'($urandom);
      end
    end
    while (lists_done < num_passes) begin
      @(posedge clk_i);
    end

    checks++;
    if (lists_done != num_passes) begin
      errors++;
      $error("%0d lists for %0d passes", lists_done, num_passes);
    end
    if (errors == 0 && checks > 0) begin
      $display("%0d checks, %0d pulses", checks, pulses_seen);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
