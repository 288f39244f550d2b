// Loudness stage against the Python model, then one forced path B mismatch that waits
// through a datapath reset

module tb_loudness;
  import blw_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned MaxMaps = 16;
  localparam int unsigned MaxRecords = 1024;
  localparam int unsigned RecordWords = 6;

  logic clk_i = 1'b0;
  logic rst_ni;
  logic blk_rst_ni;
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
  blw_map_if map ();
  blw_chan_if #(.payload_t(nr_result_t)) in ();
  blw_chan_if #(.payload_t(loud_result_t)) out ();
  blw_event_if fault ();

  blw_loudness dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .blk_rst_ni(blk_rst_ni),
      .map       (map),
      .in        (in),
      .out       (out),
      .fault     (fault)
  );

  // Vectors
  logic [31:0] map_words   [MaxMaps * MapWords];
  logic [ 7:0] charge_words[MaxMaps * NumElectrodes];
  logic [31:0] record_words[MaxRecords * RecordWords];
  logic [31:0] count_words [3];
  int unsigned num_maps;
  int unsigned num_records;
  int unsigned force_chan;
  int unsigned force_first;

  function automatic void load_map(int unsigned index);
    map_image_t image;
    for (int w = 0; w < MapWords; w++) begin
      image[w] = map_words[index*MapWords+w];
    end
    map.fields  = blw_map_decode(image);
    map.derived = '0;
    for (int e = 0; e < NumElectrodes; e++) begin
      map.derived.charge_level[e] = charge_words[index*NumElectrodes+e];
    end
  endfunction

  function automatic logic [31:0] field(int unsigned record, int unsigned word);
    return record_words[record*RecordWords+word];
  endfunction

  // Output monitor
  int unsigned received = 0;
  logic [LevelW-1:0] force_level;
  int unsigned events = 0;
  logic [EventArgW-1:0] event_arg;

  always @(posedge clk_i) begin
    if (rst_ni && out.valid && out.ready) begin
      logic [ElecW-1:0] want_electrode;
      logic [LevelW-1:0] want_level;
      logic want_mismatch;
      want_electrode = ElecW'(field(received, 4));
      want_level = LevelW'(field(received, 5));
      want_mismatch = 1'b0;
      if (received >= force_first && out.chan == ChanW'(force_chan)) begin
        want_mismatch = 1'b1;
        want_level = want_level & ~LevelW'(1);
      end
      checks++;
      if (out.chan != ChanW'(field(
              received, 1
          )) || out.data.env != LogW'(field(
              received, 2
          )) || out.data.electrode != want_electrode || out.data.level != want_level ||
              out.data.mismatch != want_mismatch) begin
        errors++;
        $error("record %0d chan %0d: got electrode %0d level %0d mismatch %0b, want %0d %0d %0b",
               received, out.chan, out.data.electrode, out.data.level, out.data.mismatch,
               want_electrode, want_level, want_mismatch);
      end
      received++;
    end
    if (blk_rst_ni && fault.valid && fault.ready) begin
      events++;
      event_arg = fault.evt.arg;
      checks++;
      if (fault.evt.code != EvFaultLoudness || fault.evt.arg != EventArgW'(force_chan) ||
          received < force_first) begin
        errors++;
        $error("unexpected fault event code %0h arg %0d", fault.evt.code, fault.evt.arg);
      end
    end
  end

  // Random back pressure on the output and the event port
  logic hold_fault = 1'b0;

  always @(posedge clk_i) begin
    out.ready   <= ($urandom_range(0, 3) != 0);
    fault.ready <= !hold_fault && ($urandom_range(0, 4) == 0);
  end

  // The fault event must wait unchanged through a datapath reset, and nothing is
  // raised or counted while the unit is in reset
  task automatic check_held(string when);
    checks++;
    if (!fault.valid || fault.evt.code != EvFaultLoudness ||
        fault.evt.arg != EventArgW'(force_chan) || fault.lost != '0) begin
      errors++;
      $error("%s: fault event valid %0b code %0h arg %0d lost %0d, want channel %0d held", when,
             fault.valid, fault.evt.code, fault.evt.arg, fault.lost, force_chan);
    end
  endtask

  task automatic datapath_reset(int unsigned length);
    @(negedge clk_i);
    check_held("before the datapath reset");
    rst_ni = 1'b0;
    repeat (length) begin
      @(negedge clk_i);
      check_held("in the datapath reset");
    end
    rst_ni = 1'b1;
    repeat (4) begin
      @(negedge clk_i);
      check_held("after the datapath reset");
    end
  endtask

  // Driver, on the falling edge so that ready is settled when it is sampled
  task automatic drive_record(int unsigned record);
    @(negedge clk_i);
    in.valid = 1'b1;
    in.chan = ChanW'(field(record, 1));
    in.last = (field(record, 1) == NumChannels - 1);
    in.data.env = LogW'(field(record, 2));
    in.data.gain = LogW'(field(record, 3));
    while (!in.ready) begin
      @(negedge clk_i);
    end
    @(negedge clk_i);
    in.valid = 1'b0;
    repeat ($urandom_range(0, 3)) @(negedge clk_i);
  endtask

  task automatic wait_drained(int unsigned count);
    while (received < count) begin
      @(posedge clk_i);
    end
  endtask

  initial begin
    $readmemh("maps.hex", map_words);
    $readmemh("charge.hex", charge_words);
    $readmemh("records.hex", record_words);
    $readmemh("counts.hex", count_words);
    num_maps = count_words[0];
    num_records = count_words[1];
    force_chan = count_words[2];
    force_first = num_records - NumChannels;
    if (num_maps == 0 || num_maps > MaxMaps || num_records > MaxRecords) begin
      $fatal(1, "bad vector counts %0d maps %0d records", num_maps, num_records);
    end

    map.valid = 1'b1;
    map.bank = 1'b0;
    map.elec_disable = '0;
    load_map(0);
    in.valid = 1'b0;
    in.chan = '0;
    in.last = 1'b0;
    in.data = '0;
    rst_ni = 1'b0;
    blk_rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    blk_rst_ni <= 1'b1;
    @(posedge clk_i);

    // Model comparison, one map at a time
    for (int unsigned r = 0; r < force_first; r++) begin
      if (field(r, 1) == 0) begin
        wait_drained(r);
        load_map(field(r, 0));
        @(posedge clk_i);
      end
      drive_record(r);
    end
    wait_drained(force_first);
    if (events != 0) begin
      errors++;
      $error("%0d fault events without a forced mismatch", events);
    end

    // Path B forced to a wrong level on one channel
    load_map(0);
    @(posedge clk_i);
    for (int unsigned r = force_first; r < num_records; r++) begin
      if (field(r, 1) == force_chan) begin
        wait_drained(r);
        dut.u_loudness_chk.allow_mismatch = 1'b1;
        force_level = LevelW'(field(r, 5)) ^ LevelW'(1);
        hold_fault = 1'b1;
        force dut.u_path_b.level_o = force_level;
        drive_record(r);
        wait_drained(r + 1);
        release dut.u_path_b.level_o;
        dut.u_loudness_chk.allow_mismatch = 1'b0;
      end else begin
        drive_record(r);
      end
    end
    wait_drained(num_records);

    // Datapath reset at the frame boundary while the event is not taken
    repeat (2) @(posedge clk_i);
    datapath_reset(16);
    hold_fault = 1'b0;
    repeat (200) @(posedge clk_i);

    checks++;
    if (events != 1 || event_arg != EventArgW'(force_chan)) begin
      errors++;
      $error("forced mismatch on channel %0d gave %0d events", force_chan, events);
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
