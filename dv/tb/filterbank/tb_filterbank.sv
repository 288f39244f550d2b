// Filterbank unit testbench, driven by the schedule from gen.py

module tb_filterbank;

  import blw_pkg::*;
  import blw_fb_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  // Pass budget: the 2,300 cycles from the last PDM bit to the first frame, less
  // under 400 before the compute tick, under 300 after the MAC and 8 to the frame
  localparam int unsigned PassCyclesMax = 1592;
  localparam int unsigned DeadlineCycles = SlotCycles - ComputePhase;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned SettleCycles = 100;
  localparam int unsigned LongStallCycles = 8 * CoefTaps;
  localparam int unsigned PassCyclesStalled = 50_000;
  localparam int unsigned SampleMemDepth = 65536;
  localparam int unsigned LateSampleDelay = 100;
  localparam int unsigned LateTickDelay = 300;
  localparam int unsigned HistSweepCycles = HistDepth;
  localparam int unsigned CoefSweepCycles = CoefDepth;
  localparam int unsigned FitSweepCycles = FitPathWords;
  localparam int unsigned FitWordMask = (1 << AfcTapW) - 1;

  logic clk;
  logic rst_n;
  logic blk_rst_n;
  logic running;
  logic init_busy;
  logic pass_busy;
  logic [NumChannels-1:0][1:0] stream_sel;

  blw_tick_if tick ();
  blw_sample_if sample ();
  blw_chan_if #(.payload_t(fb_result_t)) results ();
  blw_mem_if host ();
  blw_mem_if scrub ();
  blw_event_if events ();
  blw_fit_if fit ();

  blw_filterbank dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .blk_rst_ni  (blk_rst_n),
      .tick        (tick),
      .sample      (sample),
      .out         (results),
      .host        (host),
      .scrub       (scrub),
      .fit         (fit),
      .stream_sel_i(stream_sel),
      .running_i   (running),
      .init_busy_o (init_busy),
      .pass_busy_o (pass_busy),
      .events      (events)
  );

  // Clock, cycle count, watchdog
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles without finishing", cycle);
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endtask

  // Unused timebase outputs
  assign tick.pdm_clk = 1'b0;
  assign tick.pdm_fall_en = 1'b0;
  assign tick.pdm_rise_en = 1'b0;
  assign tick.slot_tick = 1'b0;
  assign tick.slot_phase = '0;
  assign tick.chip_en = 1'b0;
  assign tick.bit_en = 1'b0;
  assign tick.bt_sample_en = 1'b0;
  assign tick.playout_tick = 1'b0;
  assign tick.slot_count = '0;
  assign tick.frame_count = '0;

  // Result sink with optional backpressure
  int ready_mode;
  int stall_left;
  int unsigned result_count;
  int unsigned last_result_cycle;
  logic [ChanW-1:0] result_chan[$];
  logic [FbOutW-1:0] result_re[$];
  logic [FbOutW-1:0] result_im[$];
  int unsigned result_cycle[$];

  // Every drive happens on the falling edge with blocking assignments, and a
  // handshake is recorded with the ready the DUT will see at the next rising edge
  always @(negedge clk) begin
    logic ready;
    if (ready_mode == 0) begin
      ready = 1'b1;
    end else if (stall_left > 0) begin
      stall_left--;
      ready = 1'b0;
    end else if (ready_mode == 2) begin
      ready = 1'b1;
    end else begin
      if ($urandom_range(199, 0) == 0) begin
        stall_left = $urandom_range(400, 50);
      end
      ready = ($urandom_range(3, 0) != 0);
    end
    results.ready = ready;
    if (results.valid && ready) begin
      result_chan.push_back(results.chan);
      result_re.push_back(results.data.re);
      result_im.push_back(results.data.im);
      result_cycle.push_back(cycle);
      result_count++;
      last_result_cycle = cycle;
    end
  end

  // Event sink, taking events at a random pace, and the count of events the
  // unit had to drop
  int unsigned event_hold;
  int unsigned faults_taken;
  int unsigned events_lost;

  always @(posedge clk) begin
    if (blk_rst_n && !$isunknown(events.lost)) begin
      events_lost += int'(events.lost);
    end
  end

  logic [7:0] event_code[$];
  logic [EventArgW-1:0] event_arg[$];

  always @(negedge clk) begin
    logic ready;
    if (event_hold > 0) begin
      event_hold--;
      ready = 1'b0;
    end else begin
      ready = ($urandom_range(3, 0) != 0);
    end
    events.ready = ready;
    if (events.valid && ready) begin
      event_code.push_back(events.evt.code);
      event_arg.push_back(events.evt.arg);
      if (events.evt.code == EvFaultRamDed) begin
        faults_taken++;
      end
    end
  end

  // Stimulus files
  logic [SampleW-1:0] sample_mem[SampleMemDepth];
  int unsigned sample_index;
  logic [CoefDataW-1:0] coef_image[CoefWords];
  logic [CoefDataW-1:0] load_words[CoefDepth];
  logic [3:0] load_streams[NumChannels];
  logic [31:0] sweep_words[HistDepth+CoefDepth];
  int expected_fd;
  int unsigned pass_cycles_max;
  int unsigned passes_timed;
  int unsigned race_refusals;
  int unsigned race_deferrals;
  int unsigned late_passes;
  int unsigned fit_cases_run;

  task automatic idle(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic drive_sample();
    sample.valid = 1'b1;
    sample.data  = sample_mem[sample_index];
    sample_index++;
    @(negedge clk);
    sample.valid = 1'b0;
  endtask

  task automatic feed(input int unsigned count, input int unsigned gap);
    for (int unsigned index = 0; index < count; index++) begin
      drive_sample();
      idle(gap - 1);
    end
  endtask

  // Host and scrub transfers, driven and sampled on the falling edge
  // A request is driven on the falling edge and granted in that cycle when
  // gnt is high once it has settled
  task automatic wait_host_grant();
    #1;
    while (!host.gnt) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    host.req = 1'b0;
  endtask

  task automatic wait_scrub_grant();
    #1;
    while (!scrub.gnt) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    scrub.req = 1'b0;
  endtask

  task automatic host_write(input logic [CoefAddrW-1:0] addr, input logic [CoefDataW-1:0] data);
    host.req   = 1'b1;
    host.we    = 1'b1;
    host.ram   = RamCoef;
    host.addr  = addr;
    host.wdata = data;
    wait_host_grant();
  endtask

  task automatic host_read(input logic [CoefAddrW-1:0] addr, output logic [CoefDataW-1:0] data,
                           output logic corrected, output logic uncorrectable);
    host.req  = 1'b1;
    host.we   = 1'b0;
    host.ram  = RamCoef;
    host.addr = addr;
    wait_host_grant();
    @(negedge clk);
    check(host.rvalid, $sformatf("host read of %0d not answered two cycles after the grant", addr));
    data          = host.rdata;
    corrected     = host.corrected;
    uncorrectable = host.uncorrectable;
  endtask

  task automatic scrub_read(input ram_id_e ram, input logic [CoefAddrW-1:0] addr,
                            output logic [CoefDataW-1:0] data, output logic corrected,
                            output logic uncorrectable);
    scrub.req  = 1'b1;
    scrub.we   = 1'b0;
    scrub.ram  = ram;
    scrub.addr = addr;
    wait_scrub_grant();
    @(negedge clk);
    check(scrub.rvalid, $sformatf("scrub read of %0d not answered two cycles after the grant", addr
          ));
    data          = scrub.rdata;
    corrected     = scrub.corrected;
    uncorrectable = scrub.uncorrectable;
  endtask

  // Bit flips in the macro models
  task automatic flip(input int ram, input int addr, input int bit_index);
    if (ram == RamCoef) begin
      dut.u_coef.u_ram.g_macro_2k.u_macro.flip_bit(addr, bit_index);
    end else begin
      dut.u_hist.u_ram.g_macro_1k.u_macro.flip_bit(addr, bit_index);
    end
  endtask

  // Canceller model. In the background it loads both fitted paths tap by tap
  // with random gaps and pulses load_done after each, and the schedule can ask
  // for single reads. Each grant records the word that the RAM reads in that
  // cycle from the testbench's image, and each response must match the oldest
  // record, so the responses are checked for order as well as data.
  bit fit_traffic;
  bit fit_single;
  // With ready held high the MAC reads in the 1,536 cycles after the tick, so a
  // fitted-word access granted during such a pass must come after them
  int unsigned open_pass_tick;
  bit open_pass_timed;
  int unsigned fitted_grants_timed;

  task automatic check_mac_free(input string who);
    if (open_pass_timed && pass_busy) begin
      fitted_grants_timed++;
      check(cycle - open_pass_tick > CoefDepth, $sformatf(
            "%s granted %0d cycles after the compute tick of a pass with ready high",
            who,
            cycle - open_pass_tick
            ));
    end
  endtask
  int unsigned fit_single_index;
  int unsigned fit_load_next;
  int unsigned fit_grants;
  int unsigned fit_grants_in_pass;
  int unsigned fit_responses;
  int unsigned fit_loads;
  int unsigned fit_grant_cycle;
  logic [AfcTapW-1:0] fit_expect_tap[$];
  bit fit_expect_ded[$];
  int unsigned fit_expect_index[$];
  bit fit_double[FitPathWords];
  logic [AfcMics-1:0] load_done_next;
  logic [AfcTapW-1:0] fit_last_tap;
  bit fit_last_ded;

  always @(negedge clk) begin
    int unsigned index;
    fit.load_done  = load_done_next;
    load_done_next = '0;
    if (fit_single) begin
      fit.req_valid = 1'b1;
      fit.req_index = FitIndexW'(fit_single_index);
    end else if (fit_traffic && $urandom_range(3, 0) != 0) begin
      fit.req_valid = 1'b1;
      fit.req_index = FitIndexW'(fit_load_next);
    end else begin
      fit.req_valid = 1'b0;
    end
    #1;
    if (blk_rst_n && fit.req_valid && fit.req_ready) begin
      index = int'(fit.req_index);
      fit_expect_tap.push_back(coef_image[FitPathBase+index][AfcTapW-1:0]);
      fit_expect_ded.push_back(fit_double[index]);
      fit_expect_index.push_back(index);
      fit_grants++;
      fit_grant_cycle = cycle;
      check_mac_free("canceller read");
      if (pass_busy) begin
        fit_grants_in_pass++;
      end
      if (fit_single) begin
        fit_single = 1'b0;
      end else begin
        if (fit_load_next % AfcTaps == AfcTaps - 1) begin
          load_done_next[fit_load_next/AfcTaps] = 1'b1;
          fit_loads++;
        end
        fit_load_next = (fit_load_next + 1) % FitPathWords;
      end
    end
    if (fit.rsp_valid) begin
      fit_responses++;
      if (fit_expect_tap.size() == 0) begin
        fail("canceller response without a request");
      end else begin
        fit_last_tap = fit_expect_tap.pop_front();
        fit_last_ded = fit_expect_ded.pop_front();
        index = fit_expect_index.pop_front();
        check(fit.rsp_ded == fit_last_ded && (fit_last_ded || fit.rsp_tap == fit_last_tap),
              $sformatf(
              "canceller read of path word %0d gave %h d%0d, expected %h d%0d",
              index,
              fit.rsp_tap,
              fit.rsp_ded,
              fit_last_tap,
              fit_last_ded
              ));
      end
    end
  end

  task automatic fit_read(input int unsigned index);
    int unsigned responses_before;
    responses_before = fit_responses;
    fit_single_index = index;
    fit_single = 1'b1;
    while (fit_single || fit_responses == responses_before) begin
      @(negedge clk);
    end
    #2;
  endtask

  task automatic fit_drain();
    fit_traffic = 1'b0;
    while (fit_single || fit.req_valid || fit_expect_tap.size() != 0) begin
      @(negedge clk);
    end
    @(negedge clk);
  endtask

  // Host writes of random fitted words in the background, for passes that must
  // keep their schedule while the host rewrites the paths
  bit host_traffic;
  bit host_traffic_busy;
  int unsigned host_fit_writes;
  int unsigned host_fit_writes_in_pass;

  task automatic host_fit_traffic();
    int unsigned index;
    logic [CoefDataW-1:0] word;
    host_traffic_busy = 1'b1;
    while (host_traffic) begin
      idle($urandom_range(60, 5));
      if (!host_traffic) break;
      index      = $urandom_range(FitPathWords - 1, 0);
      word       = $urandom;
      host.req   = 1'b1;
      host.we    = 1'b1;
      host.ram   = RamCoef;
      host.addr  = fit_word(FitIndexW'(index));
      host.wdata = word;
      #1;
      while (!host.gnt) begin
        @(negedge clk);
        #1;
      end
      coef_image[FitPathBase+index] = word;
      check_mac_free("host write of a fitted word");
      host_fit_writes++;
      if (pass_busy) begin
        host_fit_writes_in_pass++;
      end
      @(negedge clk);
      host.req = 1'b0;
    end
    host_traffic_busy = 1'b0;
  endtask

  task automatic traffic(input int on);
    if (on != 0) begin
      fit_traffic  = 1'b1;
      host_traffic = 1'b1;
      fork
        host_fit_traffic();
      join_none
    end else begin
      host_traffic = 1'b0;
      while (host_traffic_busy) begin
        @(negedge clk);
      end
      // the background load ends at a path boundary, with its done pulse
      while (fit_load_next % AfcTaps != 0) begin
        @(negedge clk);
      end
      fit_drain();
    end
  endtask

  // Coefficient load through the host port, checked by reading it back
  task automatic load_set(input int index);
    logic [CoefDataW-1:0] data;
    logic corrected;
    logic uncorrectable;
    $readmemh($sformatf("coefs%0d.hex", index), load_words);
    $readmemh($sformatf("streams%0d.hex", index), load_streams);
    for (int chan = 0; chan < NumChannels; chan++) begin
      stream_sel[chan] = load_streams[chan][1:0];
    end
    for (int addr = 0; addr < CoefDepth; addr++) begin
      host_write(CoefAddrW'(addr), load_words[addr]);
      coef_image[addr] = load_words[addr];
    end
    for (int addr = 0; addr < CoefDepth; addr++) begin
      host_read(CoefAddrW'(addr), data, corrected, uncorrectable);
      check(data == load_words[addr] && !corrected && !uncorrectable, $sformatf(
            "coefficient %0d reads %h (c%0d u%0d), wrote %h",
            addr,
            data,
            corrected,
            uncorrectable,
            load_words[addr]
            ));
    end
  endtask

  // Hold a host read across the reset and the sweep; it must be granted in
  // exactly the first cycle after the sweep and never before
  task automatic reset_and_probe(input bit block, input int unsigned delay);
    int unsigned busy_cycles;
    int unsigned release_cycle;
    int unsigned expected_cycles;
    int unsigned fit_index;
    logic [AfcMics-1:0] saved_valid;
    logic [AfcMics-1:0] saved_written;
    bit saved_running;
    logic [CoefDataW-1:0] expected;
    saved_running = running;
    saved_valid   = fit.path_valid;
    saved_written = fit.path_written;
    idle(delay);
    fit_index        = $urandom_range(FitPathWords - 1, 0);
    fit_single_index = fit_index;
    fit_single       = 1'b1;
    running          = 1'b0;
    rst_n            = 1'b0;
    blk_rst_n        = !block;
    host.req         = 1'b1;
    host.we          = 1'b0;
    host.ram         = RamCoef;
    host.addr        = '0;
    scrub.req        = 1'b0;
    repeat (ResetCycles) begin
      @(negedge clk);
      check(!host.gnt, "host granted during reset");
      check(!fit.req_ready, "canceller granted during reset");
      check(!dut.u_mac.busy_o, "MAC busy during reset");
    end
    // a response in flight when the reset came is dropped
    fit_expect_tap.delete();
    fit_expect_ded.delete();
    fit_expect_index.delete();
    rst_n         = 1'b1;
    blk_rst_n     = 1'b1;
    release_cycle = cycle;
    // the cycle in which the reset is released already sweeps word 0
    busy_cycles   = 1;
    @(negedge clk);
    while (init_busy) begin
      check(!host.gnt, "host granted while the RAMs are swept");
      check(!fit.req_ready, "canceller granted while the RAMs are swept");
      check(!dut.u_mac.busy_o, "MAC busy while the RAMs are swept");
      busy_cycles++;
      @(negedge clk);
    end
    #1;
    check(host.gnt, "host not granted in the first cycle after the sweep");
    if (block) begin
      check(busy_cycles == CoefSweepCycles, $sformatf(
            "block reset sweep took %0d cycles, expected %0d", busy_cycles, CoefSweepCycles));
      for (int addr = 0; addr < CoefWords; addr++) coef_image[addr] = '0;
      for (int index = 0; index < FitPathWords; index++) fit_double[index] = 1'b0;
    end else begin
      check(busy_cycles == HistSweepCycles, $sformatf(
            "soft reset sweep took %0d cycles, expected %0d", busy_cycles, HistSweepCycles));
    end
    expected = coef_image[0];
    @(negedge clk);
    host.req = 1'b0;
    @(negedge clk);
    check(host.rvalid && host.rdata == expected && !host.corrected && !host.uncorrectable,
          $sformatf(
          "first host read after reset gave %h (v%0d c%0d u%0d), expected %h",
          host.rdata,
          host.rvalid,
          host.corrected,
          host.uncorrectable,
          expected
          ));
    // The canceller's read, held since the reset, waits for the sweep of the
    // fitted paths after a block reset, and for the host's read in any case
    while (fit_single && cycle - release_cycle < 4 * CoefSweepCycles) begin
      @(negedge clk);
    end
    fit_drain();
    expected_cycles = block ? CoefSweepCycles + 1 + FitSweepCycles : HistSweepCycles + 1;
    check(fit_grant_cycle - release_cycle == expected_cycles, $sformatf(
          "canceller read granted %0d cycles after the %s reset, expected %0d",
          fit_grant_cycle - release_cycle,
          block ? "block" : "soft",
          expected_cycles
          ));
    if (block) begin
      check(fit.path_valid == {AfcMics{1'b1}} && fit.path_written == '0, $sformatf(
            "path flags valid %b written %b after the block reset", fit.path_valid, fit.path_written
            ));
    end else begin
      check(fit.path_valid == saved_valid && fit.path_written == saved_written, $sformatf(
            "path flags valid %b written %b after the soft reset, were %b and %b",
            fit.path_valid,
            fit.path_written,
            saved_valid,
            saved_written
            ));
    end
    result_chan.delete();
    result_re.delete();
    result_im.delete();
    result_count = 0;
    running = saved_running;
    @(negedge clk);
  endtask

  // One pass: tick, an optional sample during the pass, then every result
  task automatic run_pass(input int mode, input int compare, input int unsigned mid_gap);
    int unsigned tick_cycle;
    int unsigned mid_cycle;
    int expected_re;
    int expected_im;
    int scanned;
    bit mid_done;
    // Mode 2 holds ready low from the tick until the MAC has used up its
    // output credits and must wait at a channel's first tap
    ready_mode = mode;
    stall_left = (mode == 2) ? LongStallCycles : 0;
    result_chan.delete();
    result_re.delete();
    result_im.delete();
    result_cycle.delete();
    result_count = 0;
    tick.compute_tick = 1'b1;
    @(negedge clk);
    tick_cycle = cycle - 1;
    tick.compute_tick = 1'b0;
    open_pass_tick = tick_cycle;
    open_pass_timed = (mode == 0);
    mid_done = (mid_gap == 0);
    mid_cycle = cycle;
    while (result_count < NumChannels || !mid_done) begin
      if (cycle - tick_cycle > PassCyclesStalled) begin
        fail($sformatf("pass gave %0d of %0d results", result_count, NumChannels));
        break;
      end
      if (!mid_done && cycle - tick_cycle >= mid_gap) begin
        drive_sample();
        mid_done  = 1'b1;
        mid_cycle = cycle;
      end else begin
        @(negedge clk);
      end
    end
    if (mode == 0) begin
      passes_timed++;
      if (last_result_cycle - tick_cycle > pass_cycles_max) begin
        pass_cycles_max = last_result_cycle - tick_cycle;
      end
      check(last_result_cycle - tick_cycle <= PassCyclesMax, $sformatf(
            "pass took %0d cycles", last_result_cycle - tick_cycle));
    end
    // With ready held high the MAC issues one tap pair per cycle, so results
    // leave exactly one channel length apart
    if (mode == 0) begin
      for (int chan = 1; chan < NumChannels && chan < result_cycle.size(); chan++) begin
        check(result_cycle[chan] - result_cycle[chan-1] == CoefTaps, $sformatf(
              "channel %0d result came %0d cycles after the previous one, expected %0d",
              chan,
              result_cycle[chan] - result_cycle[chan-1],
              CoefTaps
              ));
      end
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      scanned = $fscanf(expected_fd, "%d %d\n", expected_re, expected_im);
      if (scanned != 2) begin
        fail("expected results file ended early");
      end else if (compare != 0) begin
        check(result_chan[chan] == ChanW'(chan) && $signed(result_re[chan]
              ) == expected_re && $signed(result_im[chan]) == expected_im, $sformatf(
              "channel %0d: got chan %0d (%0d, %0d), expected (%0d, %0d)",
              chan,
              result_chan[chan],
              $signed(
                  result_re[chan]
              ),
              $signed(
                  result_im[chan]
              ),
              expected_re,
              expected_im
              ));
      end
    end
    open_pass_timed = 1'b0;
    // The tree writes a sample that came during the pass only once the MAC
    // has let go of the history ports, so settle from whichever ends later
    ready_mode = 0;
    while (cycle - mid_cycle < SettleCycles || cycle - last_result_cycle < SettleCycles) begin
      @(negedge clk);
    end
    check(!pass_busy, "pass_busy_o still high after the last result was taken");
  endtask

  // A pass forced late by holding the MAC through the hold hook. A sample and a
  // second compute tick arrive while it is held. The unit must keep pass_busy_o
  // high past the deadline, start no pass on the second tick, write the sample
  // in the cycles the held MAC leaves free, and still give the results of the
  // pointer it latched.
  task automatic late_pass(input int unsigned hold_at, input int unsigned hold_cycles);
    int unsigned tick_cycle;
    int unsigned hold_start;
    int unsigned tree_writes;
    int expected_re;
    int expected_im;
    int scanned;
    bit busy_at_deadline;
    bit sample_done;
    bit tick_done;
    ready_mode = 0;
    stall_left = 0;
    result_chan.delete();
    result_re.delete();
    result_im.delete();
    result_cycle.delete();
    result_count = 0;
    tree_writes = 0;
    busy_at_deadline = 1'b0;
    sample_done = 1'b0;
    tick_done = 1'b0;
    tick.compute_tick = 1'b1;
    @(negedge clk);
    tick_cycle = cycle - 1;
    tick.compute_tick = 1'b0;
    idle(hold_at);
    force dut.hold = 1'b1;
    hold_start = cycle;
    while (cycle - hold_start < hold_cycles) begin
      if (!sample_done && cycle - hold_start >= LateSampleDelay) begin
        sample.valid = 1'b1;
        sample.data  = sample_mem[sample_index];
        sample_index++;
        sample_done = 1'b1;
      end else if (!tick_done && cycle - hold_start >= LateTickDelay) begin
        tick.compute_tick = 1'b1;
        tick_done = 1'b1;
      end
      @(negedge clk);
      sample.valid = 1'b0;
      tick.compute_tick = 1'b0;
      if (dut.hist_write && pass_busy) begin
        tree_writes++;
      end
      if (cycle - tick_cycle == DeadlineCycles) begin
        busy_at_deadline = pass_busy;
      end
    end
    release dut.hold;
    while (result_count < NumChannels && cycle - tick_cycle < PassCyclesStalled) begin
      @(negedge clk);
    end
    idle(SettleCycles);
    check(busy_at_deadline, "pass_busy_o low at the deadline of a held pass");
    check(tree_writes == 3, $sformatf(
          "tree wrote %0d words while the held pass was busy, expected 3", tree_writes));
    check(result_count == NumChannels, $sformatf(
          "held pass gave %0d results, expected %0d (the second tick must start nothing)",
          result_count,
          NumChannels
          ));
    check(!pass_busy, "pass_busy_o still high after the held pass");
    $display("late pass: hold from cycle %0d for %0d cycles, last result %0d cycles after the tick",
             hold_at, hold_cycles, last_result_cycle - tick_cycle);
    for (int chan = 0; chan < NumChannels; chan++) begin
      scanned = $fscanf(expected_fd, "%d %d\n", expected_re, expected_im);
      if (scanned != 2) begin
        fail("expected results file ended early");
      end else if (chan < result_chan.size()) begin
        check(result_chan[chan] == ChanW'(chan) && $signed(result_re[chan]
              ) == expected_re && $signed(result_im[chan]) == expected_im, $sformatf(
              "held pass channel %0d: got chan %0d (%0d, %0d), expected (%0d, %0d)",
              chan,
              result_chan[chan],
              $signed(
                  result_re[chan]
              ),
              $signed(
                  result_im[chan]
              ),
              expected_re,
              expected_im
              ));
      end
    end
    late_passes++;
  endtask

  // Soft reset while a pass runs; its results are dropped
  task automatic reset_in_pass(input int unsigned delay);
    ready_mode = 0;
    tick.compute_tick = 1'b1;
    @(negedge clk);
    tick.compute_tick = 1'b0;
    reset_and_probe(1'b0, delay);
  endtask

  // Event record checks
  task automatic expect_event(input logic [7:0] code, input int ram, input int addr);
    bit found;
    found = 1'b0;
    foreach (event_code[index]) begin
      if (event_code[index] == code && event_arg[index][EventArgW-1-:2] == 2'(ram)
          && event_arg[index][CoefAddrW-1:0] == CoefAddrW'(addr)
          && event_arg[index][EventArgW-3:CoefAddrW] == '0) begin
        found = 1'b1;
      end
    end
    check(found, $sformatf("no event %h for RAM %0d word %0d", code, ram, addr));
  endtask

  task automatic expect_quiet(input int no_events);
    foreach (event_code[index]) begin
      check(
          event_code[index] == EvRamCorrected || event_code[index] == EvFaultRamDed
            || event_code[index] == EvAcPathError,
          $sformatf("unknown event code %h", event_code[index]));
      check(event_code[index] != EvFaultRamDed, $sformatf(
            "unexpected fault, arg %h", event_arg[index]));
      if (no_events != 0) begin
        check(1'b0, $sformatf("unexpected event %h, arg %h", event_code[index], event_arg[index]));
      end
    end
    checks++;
    event_code.delete();
    event_arg.delete();
  endtask

  task automatic scrub_check(input int ram, input int addr, input int corrected,
                             input logic [31:0] expected);
    logic [CoefDataW-1:0] data;
    logic was_corrected;
    logic uncorrectable;
    scrub_read(ram_id_e'(ram), CoefAddrW'(addr), data, was_corrected, uncorrectable);
    check(data == expected && was_corrected == corrected && !uncorrectable, $sformatf(
          "scrub of RAM %0d word %0d: got %h c%0d u%0d, expected %h c%0d",
          ram,
          addr,
          data,
          was_corrected,
          uncorrectable,
          expected,
          corrected
          ));
  endtask

  task automatic host_check(input int addr, input int corrected, input int uncorrectable,
                            input logic [31:0] expected);
    logic [CoefDataW-1:0] data;
    logic was_corrected;
    logic was_uncorrectable;
    host_read(CoefAddrW'(addr), data, was_corrected, was_uncorrectable);
    check(
        was_corrected == corrected && was_uncorrectable == uncorrectable
          && (uncorrectable != 0 || data == expected),
        $sformatf(
        "host read of %0d: got %h c%0d u%0d, expected %h c%0d u%0d",
        addr,
        data,
        was_corrected,
        was_uncorrectable,
        expected,
        corrected,
        uncorrectable
        ));
  endtask

  // A double error is reported to the scrubber and never written back. The wait
  // afterwards lets any event of the reads reach the record.
  task automatic scrub_double(input int ram, input int addr);
    logic [CoefDataW-1:0] data;
    logic corrected;
    logic uncorrectable;
    repeat (2) begin
      scrub_read(ram_id_e'(ram), CoefAddrW'(addr), data, corrected, uncorrectable);
      check(uncorrectable, $sformatf(
            "scrub read of RAM %0d word %0d missed a double error", ram, addr));
      @(negedge clk);
    end
    idle(20);
  endtask

  // Host write between a scrub read and its write-back
  task automatic scrub_host_race(input int addr, input int bit_index, input logic [31:0] new_word,
                                 input logic [31:0] old_word);
    flip(RamCoef, addr, bit_index);
    scrub.req  = 1'b1;
    scrub.we   = 1'b0;
    scrub.ram  = RamCoef;
    scrub.addr = CoefAddrW'(addr);
    wait_scrub_grant();
    host.req   = 1'b1;
    host.we    = 1'b1;
    host.ram   = RamCoef;
    host.addr  = CoefAddrW'(addr);
    host.wdata = new_word;
    #1;
    check(host.gnt, "host write not granted right after the scrub read");
    @(negedge clk);
    host.req = 1'b0;
    check(scrub.rvalid && scrub.corrected && scrub.rdata == old_word, $sformatf(
          "racing scrub read gave %h c%0d, expected %h corrected",
          scrub.rdata,
          scrub.corrected,
          old_word
          ));
    @(negedge clk);
    scrub_check(RamCoef, addr, 0, new_word);
    host_write(CoefAddrW'(addr), old_word);
  endtask

  // Scrub of the history word the tree is about to write. In mode 1 the read
  // is granted one cycle before the tree write and its write-back must be
  // dropped; in mode 0 the read is asked for in the write cycle and must wait.
  task automatic scrub_tree_race(input int mode, input int addr, input logic [31:0] new_word,
                                 input logic [31:0] old_word);
    logic [CoefDataW-1:0] data;
    logic corrected;
    logic uncorrectable;
    check(sample_mem[sample_index] == new_word[SampleW-1:0], "schedule and sample file disagree");
    if (mode == 1) begin
      // the scrub port takes a new read one cycle after the last answer
      @(negedge clk);
      flip(RamHist, addr, 3);
      scrub.req    = 1'b1;
      scrub.we     = 1'b0;
      scrub.ram    = RamHist;
      scrub.addr   = CoefAddrW'(addr);
      sample.valid = 1'b1;
      sample.data  = sample_mem[sample_index];
      sample_index++;
      #1;
      check(scrub.gnt, "scrub read not granted in the cycle before the tree write");
      @(negedge clk);
      scrub.req    = 1'b0;
      sample.valid = 1'b0;
      check(dut.hist_write && dut.hist_write_addr == HistAddrW'(addr),
            "tree did not write the raced word");
      @(negedge clk);
      check(scrub.rvalid && scrub.corrected && scrub.rdata == old_word, $sformatf(
            "raced scrub read gave %h c%0d, expected %h corrected",
            scrub.rdata,
            scrub.corrected,
            old_word
            ));
      idle(SettleCycles);
      scrub_read(RamHist, CoefAddrW'(addr), data, corrected, uncorrectable);
      check(data == new_word && !corrected && !uncorrectable, $sformatf(
            "word %0d after the race holds %h c%0d, expected the tree's %h",
            addr,
            data,
            corrected,
            new_word
            ));
    end else if (mode == 2) begin
      // read two cycles ahead: the write-back lands in the cycle the tree wants
      @(negedge clk);
      flip(RamHist, addr, 5);
      scrub.req  = 1'b1;
      scrub.we   = 1'b0;
      scrub.ram  = RamHist;
      scrub.addr = CoefAddrW'(addr);
      #1;
      check(scrub.gnt, "scrub read not granted two cycles before the tree write");
      @(negedge clk);
      scrub.req    = 1'b0;
      sample.valid = 1'b1;
      sample.data  = sample_mem[sample_index];
      sample_index++;
      @(negedge clk);
      sample.valid = 1'b0;
      #1;
      check(
          scrub.rvalid && scrub.corrected && scrub.rdata == old_word && dut.hist_writeback
            && !dut.hist_write,
          $sformatf(
          "early scrub read gave %h c%0d with write-back %0d and tree write %0d",
          scrub.rdata,
          scrub.corrected,
          dut.hist_writeback,
          dut.hist_write
          ));
      @(negedge clk);
      #1;
      check(dut.hist_write && dut.hist_write_addr == HistAddrW'(addr),
            "tree did not write the word right after the write-back");
      if (dut.hist_write && dut.hist_write_addr == HistAddrW'(addr)) begin
        race_deferrals++;
      end
      idle(SettleCycles);
      scrub_read(RamHist, CoefAddrW'(addr), data, corrected, uncorrectable);
      check(data == new_word && !corrected && !uncorrectable, $sformatf(
            "word %0d after the write-back holds %h c%0d, expected the tree's %h",
            addr,
            data,
            corrected,
            new_word
            ));
    end else begin
      drive_sample();
      scrub.req  = 1'b1;
      scrub.we   = 1'b0;
      scrub.ram  = RamHist;
      scrub.addr = CoefAddrW'(addr);
      #1;
      check(dut.hist_write && dut.hist_write_addr == HistAddrW'(addr) && !scrub.gnt,
            "scrub read granted while the tree writes the same word");
      if (dut.hist_write && dut.hist_write_addr == HistAddrW'(addr) && !scrub.gnt) begin
        race_refusals++;
      end
      @(negedge clk);
      wait_scrub_grant();
      @(negedge clk);
      check(scrub.rvalid && scrub.rdata == new_word && !scrub.corrected, $sformatf(
            "delayed scrub read gave %h, expected %h", scrub.rdata, new_word));
      idle(SettleCycles);
    end
  endtask

  task automatic sweep(input int index);
    logic [CoefDataW-1:0] data;
    logic corrected;
    logic uncorrectable;
    $readmemh($sformatf("sweep%0d.hex", index), sweep_words);
    for (int addr = 0; addr < HistDepth; addr++) begin
      scrub_read(RamHist, CoefAddrW'(addr), data, corrected, uncorrectable);
      check(data == sweep_words[addr] && !uncorrectable, $sformatf(
            "history word %0d: scrub read %h u%0d, expected %h",
            addr,
            data,
            uncorrectable,
            sweep_words[addr]
            ));
    end
    for (int addr = 0; addr < CoefDepth; addr++) begin
      scrub_read(RamCoef, CoefAddrW'(addr), data, corrected, uncorrectable);
      check(data == sweep_words[HistDepth+addr] && !uncorrectable, $sformatf(
            "coefficient %0d: scrub read %h u%0d, expected %h",
            addr,
            data,
            uncorrectable,
            sweep_words[HistDepth+addr]
            ));
    end
  endtask

  // Events of one fitted-path step: exactly the path error and the correction
  // given (-1 for none), and nothing else
  task automatic expect_fit_events(input int path_index, input int corrected_word);
    int paths;
    int fixes;
    idle(40);
    paths = 0;
    fixes = 0;
    foreach (event_code[index]) begin
      if (event_code[index] == EvAcPathError) begin
        paths++;
        check(path_index >= 0 && event_arg[index] == EventArgW'(path_index), $sformatf(
              "path error event with arg %h, expected word %0d", event_arg[index], path_index));
      end else if (event_code[index] == EvRamCorrected) begin
        fixes++;
        check(corrected_word >= 0 && event_arg[index] == ram_event_arg(
              RamCoef, CoefAddrW'(corrected_word)), $sformatf(
              "correction event with arg %h, expected word %0d", event_arg[index], corrected_word));
      end else begin
        fail(
            $sformatf(
            "unexpected event %h, arg %h in a fitted-path step", event_code[index], event_arg[index]
            ));
      end
    end
    check(paths == (path_index >= 0 ? 1 : 0) && fixes == (corrected_word >= 0 ? 1 : 0), $sformatf(
          "%0d path errors and %0d corrections logged, expected %0d and %0d",
          paths,
          fixes,
          path_index >= 0 ? 1 : 0,
          corrected_word >= 0 ? 1 : 0
          ));
    event_code.delete();
    event_arg.delete();
  endtask

  task automatic expect_paths(input logic [AfcMics-1:0] valid, input logic [AfcMics-1:0] written,
                              input string step);
    check(fit.path_valid == valid && fit.path_written == written, $sformatf(
          "%s: path_valid %b path_written %b, expected %b and %b",
          step,
          fit.path_valid,
          fit.path_written,
          valid,
          written
          ));
  endtask

  task automatic plant_double(input int unsigned index);
    int unsigned first;
    int unsigned second;
    first  = $urandom_range(CoefCodeW - 1, 0);
    second = (first + $urandom_range(CoefCodeW - 1, 1)) % CoefCodeW;
    flip(RamCoef, FitPathBase + index, first);
    flip(RamCoef, FitPathBase + index, second);
    fit_double[index] = 1'b1;
  endtask

  task automatic fit_rewrite(input int unsigned index);
    logic [CoefDataW-1:0] word;
    word = $urandom;
    host_write(fit_word(FitIndexW'(index)), word);
    coef_image[FitPathBase+index] = word;
    fit_double[index] = 1'b0;
  endtask

  task automatic pulse_load_done(input logic [AfcMics-1:0] mics);
    load_done_next = mics;
    @(negedge clk);
    @(negedge clk);
    #2;
  endtask

  // Fitted paths while running: host loads and rewrites, canceller reads, double
  // errors found by each reader, corrections, and the write that wins over an
  // error found in the cycle before
  task automatic fit_cases();
    int unsigned index;
    int unsigned mic;
    logic [CoefDataW-1:0] data;
    logic [CoefDataW-1:0] word;
    logic corrected;
    logic uncorrectable;
    int unsigned bit_index;
    int unsigned grant_cycle;

    event_code.delete();
    event_arg.delete();

    // Host fills both paths while running, the canceller loads them
    for (int unsigned tap = 0; tap < FitPathWords; tap++) begin
      fit_rewrite(tap);
    end
    expect_paths(2'b11, 2'b11, "both paths written");
    for (int unsigned tap = 0; tap < FitPathWords; tap++) begin
      fit_read(tap);
    end
    pulse_load_done(2'b11);
    expect_paths(2'b11, 2'b00, "both paths loaded");
    expect_fit_events(-1, -1);

    // A double error found by the scrubber is not reported to it
    index = $urandom_range(FitPathWords - 1, 0);
    mic   = index / AfcTaps;
    plant_double(index);
    scrub_read(RamCoef, fit_word(FitIndexW'(index)), data, corrected, uncorrectable);
    check(!uncorrectable && !corrected, $sformatf(
          "scrub read of bad path word %0d reported c%0d u%0d", index, corrected, uncorrectable));
    expect_fit_events(index, -1);
    expect_paths(~(2'b01 << mic), 2'b00, "after a scrub found a double error");
    fit_read(index);
    pulse_load_done(2'b01 << mic);
    expect_fit_events(-1, -1);
    fit_rewrite(index);
    expect_paths(2'b11, 2'b01 << mic, "after the host rewrote the bad word");
    fit_read(index);
    pulse_load_done(2'b01 << mic);
    expect_paths(2'b11, 2'b00, "after the reload");
    expect_fit_events(-1, -1);

    // Found by a canceller read, then seen again by a host read
    index = (index + AfcTaps + $urandom_range(AfcTaps - 1, 0)) % FitPathWords;
    mic   = index / AfcTaps;
    plant_double(index);
    fit_read(index);
    pulse_load_done(2'b01 << mic);
    expect_fit_events(index, -1);
    expect_paths(~(2'b01 << mic), 2'b00, "after a canceller read found a double error");
    host_read(fit_word(FitIndexW'(index)), data, corrected, uncorrectable);
    check(uncorrectable, $sformatf("host read of bad path word %0d not uncorrectable", index));
    expect_fit_events(-1, -1);
    fit_rewrite(index);
    expect_paths(2'b11, 2'b01 << mic, "after the rewrite");
    fit_read(index);
    pulse_load_done(2'b01 << mic);
    expect_paths(2'b11, 2'b00, "after the reload");

    // Found by a host read first
    index = $urandom_range(FitPathWords - 1, 0);
    mic   = index / AfcTaps;
    plant_double(index);
    host_read(fit_word(FitIndexW'(index)), data, corrected, uncorrectable);
    check(uncorrectable, $sformatf("host read of bad path word %0d not uncorrectable", index));
    expect_fit_events(index, -1);
    expect_paths(~(2'b01 << mic), 2'b00, "after a host read found a double error");
    fit_rewrite(index);
    pulse_load_done(2'b01 << mic);

    // A single error is corrected on a canceller read and written back by the scrubber
    index = $urandom_range(FitPathWords - 1, 0);
    bit_index = $urandom_range(CoefCodeW - 1, 0);
    flip(RamCoef, FitPathBase + index, bit_index);
    fit_read(index);
    pulse_load_done(2'b01 << (index / AfcTaps));
    expect_fit_events(-1, FitPathBase + index);
    scrub_check(RamCoef, FitPathBase + index, 1, coef_image[FitPathBase+index]);
    scrub_check(RamCoef, FitPathBase + index, 0, coef_image[FitPathBase+index]);
    expect_fit_events(-1, -1);
    expect_paths(2'b11, 2'b00, "after a single error");

    // A host write in the cycle after the canceller's read of a bad word is
    // newer than the error, so the word is not marked
    index = $urandom_range(FitPathWords - 1, 0);
    plant_double(index);
    fit_single_index = index;
    fit_single = 1'b1;
    while (fit_single) begin
      @(negedge clk);
    end
    grant_cycle = fit_grant_cycle;
    word = $urandom;
    host.req   = 1'b1;
    host.we    = 1'b1;
    host.ram   = RamCoef;
    host.addr  = fit_word(FitIndexW'(index));
    host.wdata = word;
    #1;
    check(host.gnt && cycle == grant_cycle + 1,
          "host write not granted right after the canceller read");
    @(negedge clk);
    host.req = 1'b0;
    coef_image[FitPathBase+index] = word;
    fit_double[index] = 1'b0;
    fit_drain();
    expect_fit_events(-1, -1);
    mic = index / AfcTaps;
    expect_paths(2'b11, 2'b01 << mic, "after a write raced a double error");
    pulse_load_done(2'b01 << mic);
    expect_paths(2'b11, 2'b01 << mic, "after the load that the write raced");
    pulse_load_done(2'b01 << mic);

    // A host write while a load runs outlives that load's done pulse
    fit_read(mic * AfcTaps);
    fit_rewrite(mic * AfcTaps + 1);
    pulse_load_done(2'b01 << mic);
    expect_paths(2'b11, 2'b01 << mic, "after a write during a load");
    pulse_load_done(2'b01 << mic);
    expect_paths(2'b11, 2'b00, "after the next load");

    // A host write between a scrub read and its write-back, on a fitted word
    index = $urandom_range(FitPathWords - 1, 0);
    word  = $urandom;
    while (word == coef_image[FitPathBase+index]) word = $urandom;
    scrub_host_race(FitPathBase + index, $urandom_range(CoefCodeW - 1, 0), word,
                    coef_image[FitPathBase+index]);
    pulse_load_done(2'b11);
    expect_fit_events(-1, -1);

    // Leave one word of the rear path marked bad for the soft reset to keep
    index = AfcTaps + $urandom_range(AfcTaps - 1, 0);
    plant_double(index);
    fit_read(index);
    pulse_load_done(2'b10);
    expect_fit_events(index, -1);
    expect_paths(2'b01, 2'b00, "with a bad word in the rear path");
    fit_cases_run++;
  endtask

  // Schedule interpreter
  initial begin
    int schedule_fd;
    int scanned;
    string command;
    int arg0;
    int arg1;
    int arg2;
    int bits[2];
    logic [31:0] word0;
    logic [31:0] word1;
    bit done;

    cycle = 0;
    errors = 0;
    checks = 0;
    ready_mode = 0;
    stall_left = 0;
    result_count = 0;
    sample_index = 0;
    pass_cycles_max = 0;
    passes_timed = 0;
    race_refusals = 0;
    race_deferrals = 0;
    late_passes = 0;
    fit_traffic = 1'b0;
    fit_single = 1'b0;
    fit_single_index = 0;
    fit_load_next = 0;
    fit_grants = 0;
    fit_grants_in_pass = 0;
    fit_responses = 0;
    fit_loads = 0;
    fit_grant_cycle = 0;
    load_done_next = '0;
    host_traffic = 1'b0;
    host_traffic_busy = 1'b0;
    host_fit_writes = 0;
    host_fit_writes_in_pass = 0;
    fit_cases_run = 0;
    open_pass_tick = 0;
    open_pass_timed = 1'b0;
    fitted_grants_timed = 0;
    fit.req_valid = 1'b0;
    fit.req_index = '0;
    fit.load_done = '0;
    for (int index = 0; index < FitPathWords; index++) fit_double[index] = 1'b0;
    event_hold = 0;
    faults_taken = 0;
    events_lost = 0;
    rst_n = 1'b0;
    blk_rst_n = 1'b0;
    running = 1'b0;
    stream_sel = '0;
    tick.compute_tick = 1'b0;
    sample.valid = 1'b0;
    sample.data = '0;
    host.req = 1'b0;
    host.we = 1'b0;
    host.ram = RamCoef;
    host.addr = '0;
    host.wdata = '0;
    scrub.req = 1'b0;
    scrub.we = 1'b0;
    scrub.ram = RamCoef;
    scrub.addr = '0;
    scrub.wdata = '0;
    for (int addr = 0; addr < CoefWords; addr++) coef_image[addr] = '0;

    $readmemh("samples.hex", sample_mem);
    schedule_fd = $fopen("schedule.txt", "r");
    expected_fd = $fopen("expected.txt", "r");
    if (schedule_fd == 0 || expected_fd == 0) begin
      $fatal(1, "cannot open schedule.txt or expected.txt; run gen.py first");
    end

    // Power-up from random RAM contents
    reset_and_probe(1'b1, 2);

    done = 1'b0;
    while (!done) begin
      scanned = $fscanf(schedule_fd, "%s", command);
      if (scanned != 1) begin
        fail("schedule ended without E");
        break;
      end
      $display("[%0d] %s", cycle, command);
      case (command)
        "L": begin
          void'($fscanf(schedule_fd, "%d", arg0));
          load_set(arg0);
        end
        "N": begin
          void'($fscanf(schedule_fd, "%d", arg0));
          running = (arg0 != 0);
          @(negedge clk);
        end
        "S": begin
          void'($fscanf(schedule_fd, "%d %d", arg0, arg1));
          feed(arg0, arg1);
        end
        "P": begin
          void'($fscanf(schedule_fd, "%d %d %d", arg0, arg1, arg2));
          run_pass(arg0, arg1, arg2);
        end
        "I": begin
          void'($fscanf(schedule_fd, "%d %d %d", arg0, arg1, arg2));
          for (int index = 0; index < arg2; index++) begin
            void'($fscanf(schedule_fd, "%d", bits[index]));
            flip(arg0, arg1, bits[index]);
          end
        end
        "V": begin
          void'($fscanf(schedule_fd, "%h %d %d", arg0, arg1, arg2));
          expect_event(8'(arg0), arg1, arg2);
        end
        "Z": begin
          void'($fscanf(schedule_fd, "%d", arg0));
          expect_quiet(arg0);
        end
        "Y": begin
          event_code.delete();
          event_arg.delete();
        end
        "C": begin
          void'($fscanf(schedule_fd, "%d %d %d %h", arg0, arg1, arg2, word0));
          scrub_check(arg0, arg1, arg2, word0);
        end
        "H": begin
          void'($fscanf(schedule_fd, "%d %d %h %h", arg0, arg1, word0, word1));
          scrub_host_race(arg0, arg1, word0, word1);
        end
        "K": begin
          void'($fscanf(schedule_fd, "%d %d %h %h", arg0, arg1, word0, word1));
          scrub_tree_race(arg0, arg1, word0, word1);
        end
        "A": begin
          void'($fscanf(schedule_fd, "%d %d %d %h", arg0, arg1, arg2, word0));
          host_check(arg0, arg1, arg2, word0);
        end
        "J": begin
          void'($fscanf(schedule_fd, "%d", arg0));
          event_hold = arg0;
        end
        "Q": begin
          void'($fscanf(schedule_fd, "%d", arg0));
          idle(arg0);
        end
        "D": begin
          void'($fscanf(schedule_fd, "%d %d", arg0, arg1));
          scrub_double(arg0, arg1);
        end
        "G": begin
          void'($fscanf(schedule_fd, "%d", arg0));
          sweep(arg0);
        end
        "W": begin
          void'($fscanf(schedule_fd, "%d %h", arg0, word0));
          host_write(CoefAddrW'(arg0), word0);
          coef_image[arg0] = word0;
        end
        "R": begin
          reset_and_probe(1'b0, 0);
        end
        "O": begin
          faults_taken = 0;
          events_lost  = 0;
        end
        "U": begin
          void'($fscanf(schedule_fd, "%d", arg0));
          check(faults_taken + events_lost == arg0, $sformatf(
                "%0d faults logged and %0d events counted as lost, expected %0d in all",
                faults_taken,
                events_lost,
                arg0
                ));
          $display("fault burst: %0d logged, %0d counted as lost", faults_taken, events_lost);
        end
        "T": begin
          void'($fscanf(schedule_fd, "%d %d", arg0, arg1));
          late_pass(arg0, arg1);
        end
        "M": begin
          void'($fscanf(schedule_fd, "%d", arg0));
          reset_in_pass(arg0);
        end
        "B": begin
          void'($fscanf(schedule_fd, "%d", arg0));
          reset_and_probe(1'b1, arg0);
        end
        "X": begin
          void'($fscanf(schedule_fd, "%d", arg0));
          traffic(arg0);
        end
        "F": begin
          fit_cases();
        end
        "E": done = 1'b1;
        default: begin
          fail($sformatf("unknown schedule command %s", command));
          done = 1'b1;
        end
      endcase
    end

    check(race_refusals >= 2, $sformatf("only %0d scrub reads met a tree write", race_refusals));
    check(race_deferrals >= 2, $sformatf(
          "only %0d tree writes followed a write-back", race_deferrals));
    check(late_passes >= 2, $sformatf("only %0d held passes ran", late_passes));
    check(passes_timed > 0, "no pass was timed");
    check(fit_cases_run > 0, "the fitted-path cases did not run");
    check(fit_grants_in_pass > 0 && host_fit_writes_in_pass > 0, $sformatf(
          "%0d canceller reads and %0d host writes of the fitted paths met a pass",
          fit_grants_in_pass,
          host_fit_writes_in_pass
          ));
    check(fit_expect_tap.size() == 0, "canceller reads left unanswered");
    check(fitted_grants_timed > 0, "no fitted-word access met a pass with ready high");
    $display("fitted paths: %0d canceller reads (%0d during passes), %0d background loads",
             fit_grants, fit_grants_in_pass, fit_loads);
    $display(
        "fitted paths: %0d host writes (%0d during passes), %0d accesses in passes with ready high",
        host_fit_writes, host_fit_writes_in_pass, fitted_grants_timed);
    $display("passes timed: %0d, longest %0d cycles (limit %0d)", passes_timed, pass_cycles_max,
             PassCyclesMax);
    $display("filterbank pass: %0d cycles from compute tick to last result", pass_cycles_max);
    $display("samples: %0d, checks: %0d, errors: %0d", sample_index, checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
