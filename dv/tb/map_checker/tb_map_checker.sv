// Map checker against the reference checker's verdicts

module tb_map_checker;
  import blw_pkg::*;

  localparam int MaxCases = 1024;
  localparam int ExpectWords = 5 + 2 * NumChannels;
  localparam int CheckCycles = 2000;
  localparam longint WatchdogCycles = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  map_image_t image = '0;
  logic busy;
  logic done;
  logic accepted;
  reject_e reason;
  logic [7:0] index;
  map_derived_t derived;

  logic [31:0] maps[MaxCases*MapWords];
  logic [31:0] expected[MaxCases*ExpectWords];
  logic [31:0] case_count[1];
  string names[$];

  int errors = 0;
  int checks = 0;
  longint cycles = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycles);
  end

  blw_map_checker dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (start),
      .image_i   (image),
      .busy_o    (busy),
      .done_o    (done),
      .accepted_o(accepted),
      .reason_o  (reason),
      .index_o   (index),
      .derived_o (derived)
  );

  task automatic expect_equal(input string what, input string name, input longint got,
                              input longint want);
    checks++;
    if (got != want) begin
      errors++;
      $error("%s: %s is %0d, expected %0d", name, what, got, want);
    end
  endtask

  task automatic run_case(input int k, input bit poke_start);
    int base;
    int waited;
    string name;
    name = names[k];
    for (int i = 0; i < MapWords; i++) image[i] = maps[k*MapWords+i];
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    waited = 0;
    while (!done) begin
      @(posedge clk);
      waited++;
      if (poke_start && waited == 40) start <= 1'b1;
      if (poke_start && waited == 41) start <= 1'b0;
      if (!busy && !done) begin
        errors++;
        $error("%s: busy dropped before done", name);
        return;
      end
      if (waited > CheckCycles) begin
        errors++;
        $error("%s: no verdict after %0d cycles", name, waited);
        return;
      end
    end
    base = k * ExpectWords;
    expect_equal("accepted", name, longint'(accepted), longint'(expected[base]));
    expect_equal("reason", name, longint'(reason), longint'(expected[base+1]));
    expect_equal("index", name, longint'(index), longint'(expected[base+2]));
    if (expected[base] == 1) begin
      expect_equal("chan_count", name, longint'(derived.chan_count), longint'(expected[base+3]));
      expect_equal("pulses", name, longint'(derived.pulses_per_frame), longint'(expected[base+4]));
      for (int o = 0; o < NumChannels; o++) begin
        expect_equal($sformatf("order_chan[%0d]", o), name, longint'(derived.order_chan[o]),
                     longint'(expected[base+5+o]));
      end
      for (int e = 0; e < NumElectrodes; e++) begin
        expect_equal($sformatf("charge_level[%0d]", e), name, longint'(derived.charge_level[e]),
                     longint'(expected[base+5+NumChannels+e]));
      end
    end
  endtask

  initial begin
    int fd;
    string line;
    $readmemh("ncases.hex", case_count);
    $readmemh("maps.hex", maps);
    $readmemh("expect.hex", expected);
    fd = $fopen("names.txt", "r");
    if (fd == 0) $fatal(1, "names.txt missing");
    while ($fgets(line, fd) > 0) names.push_back(line.substr(0, line.len() - 2));
    $fclose(fd);
    if (case_count[0] == 0 || case_count[0] > MaxCases || names.size() != int'(case_count[0])) begin
      $fatal(1, "bad case list");
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // A start while a check runs must be ignored
    run_case(0, 1'b1);
    for (int k = 0; k < int'(case_count[0]); k++) begin
      run_case(k, 1'b0);
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
