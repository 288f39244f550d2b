// Beamformer testbench: outputs and events against the Python model

module tb_beamformer;
  import blw_pkg::*;

  localparam int unsigned MaxSamples = 8192;
  localparam int unsigned MaxEvents = 1024;
  localparam int unsigned SampleSpacing = 160;
  localparam longint unsigned MaxCycles = 3_000_000;

  logic clk;
  logic rst_n;

  blw_tick_if tick ();
  blw_map_if map ();
  blw_sample_if front ();
  blw_sample_if rear ();
  blw_sample_if out ();
  blw_event_if evt ();

  logic [1:0] mic_excluded;

  blw_beamformer u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .blk_rst_ni    (rst_n),
      .tick          (tick),
      .map           (map),
      .front         (front),
      .rear          (rear),
      .mic_excluded_i(mic_excluded),
      .out           (out),
      .events        (evt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stimulus tables
  logic [15:0] fir[BfFirTaps];
  logic [SampleW-1:0] stim_front[MaxSamples];
  logic [SampleW-1:0] stim_rear[MaxSamples];
  logic [1:0] stim_excluded[MaxSamples];
  logic [1:0] stim_mode[MaxSamples];
  logic [7:0] stim_mu[MaxSamples];
  logic [15:0] stim_bound[MaxSamples];
  logic [15:0] stim_margin[MaxSamples];
  logic [15:0] stim_hold[MaxSamples];
  logic [SampleW-1:0] expected[MaxSamples];
  logic [7:0] event_code[MaxEvents];
  logic [23:0] event_arg[MaxEvents];
  int unsigned num_samples;
  int unsigned num_events;
  int unsigned train_first;
  int unsigned jump_first;
  int unsigned jump_last;

  map_fields_t fields;

  always_comb begin
    map.valid = 1'b1;
    map.bank = 1'b0;
    map.fields = fields;
    map.derived = '0;
    map.elec_disable = '0;
    tick.slot_tick = 1'b0;
    tick.slot_phase = '0;
    tick.pdm_clk = 1'b0;
    tick.pdm_fall_en = 1'b0;
    tick.pdm_rise_en = 1'b0;
    tick.chip_en = 1'b0;
    tick.bit_en = 1'b0;
    tick.bt_sample_en = 1'b0;
    tick.compute_tick = 1'b0;
    tick.playout_tick = 1'b0;
    tick.slot_count = '0;
    tick.frame_count = '0;
  end

  // Scoreboard
  int unsigned outputs;
  int unsigned events_seen;
  int unsigned errors;
  int unsigned checks;
  int unsigned seed;
  int unsigned train_resets;
  int unsigned jump_resets;
  int unsigned jump_power_resets;

  always @(posedge clk) begin
    if (rst_n) begin
      if (out.valid) begin
        checks++;
        if (outputs >= num_samples) begin
          errors++;
          $error("extra output %0d", outputs);
        end else if (out.data !== $signed(expected[outputs])) begin
          errors++;
          if (errors < 20) begin
            $error("sample %0d: output %0d, expected %0d", outputs, out.data,
                   $signed(expected[outputs]));
          end
        end
        outputs++;
      end
      if (evt.valid && evt.ready) begin
        checks++;
        if (events_seen >= num_events) begin
          errors++;
          $error("extra event %02x %06x", evt.evt.code, evt.evt.arg);
        end else if (evt.evt.code !== event_code[events_seen]
                     || evt.evt.arg !== event_arg[events_seen]) begin
          errors++;
          $error("event %0d: %02x %06x, expected %02x %06x", events_seen, evt.evt.code,
                 evt.evt.arg, event_code[events_seen], event_arg[events_seen]);
        end
        events_seen++;
      end

      // Guard resets around the forced divergence, by the sample that raised them
      if (evt.valid && evt.ready && evt.evt.code == EvBfReset && outputs > 0) begin
        if (outputs - 1 >= train_first && outputs - 1 < jump_first) begin
          train_resets++;
        end else if (outputs - 1 >= jump_first && outputs - 1 < jump_last) begin
          jump_resets++;
          if (evt.evt.arg == 24'h2) begin
            jump_power_resets++;
          end
        end
      end
    end
  end

  // Event port stalls at random
  always @(posedge clk) begin
    evt.ready <= ($urandom_range(0, 3) != 0);
  end

  initial begin
    int fd;
    int got;
    int unsigned f, r, x, m, mu, b, mg, h;
    rst_n = 1'b0;
    front.valid = 1'b0;
    rear.valid = 1'b0;
    front.data = '0;
    rear.data = '0;
    mic_excluded = '0;
    fields = '0;
    outputs = 0;
    events_seen = 0;
    errors = 0;
    checks = 0;
    train_resets = 0;
    jump_resets = 0;
    jump_power_resets = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    $readmemh("fir.mem", fir);
    $readmemh("expected.mem", expected);
    fd = $fopen("counts.txt", "r");
    if (fd == 0) $fatal(1, "counts.txt missing, run gen.py first");
    got = $fscanf(fd, "%d %d", num_samples, num_events);
    $fclose(fd);
    if (got != 2 || num_samples > MaxSamples || num_events > MaxEvents) $fatal(1, "bad counts");
    fd = $fopen("divergence.txt", "r");
    if (fd == 0) $fatal(1, "divergence.txt missing, run gen.py first");
    got = $fscanf(fd, "%d %d %d", train_first, jump_first, jump_last);
    $fclose(fd);
    if (got != 3 || !(train_first < jump_first && jump_first < jump_last && jump_last <= num_samples))
      $fatal(1, "bad divergence window");
    fd = $fopen("stim.mem", "r");
    for (int unsigned n = 0; n < num_samples; n++) begin
      got = $fscanf(fd, "%h %h %h %h %h %h %h %h", f, r, x, m, mu, b, mg, h);
      if (got != 8) $fatal(1, "stim.mem line %0d unreadable", n);
      stim_front[n] = SampleW'(f);
      stim_rear[n] = SampleW'(r);
      stim_excluded[n] = 2'(x);
      stim_mode[n] = 2'(m);
      stim_mu[n] = 8'(mu);
      stim_bound[n] = 16'(b);
      stim_margin[n] = 16'(mg);
      stim_hold[n] = 16'(h);
    end
    $fclose(fd);
    if (num_events > 0) begin
      fd = $fopen("events.mem", "r");
      for (int unsigned e = 0; e < num_events; e++) begin
        got = $fscanf(fd, "%h %h", f, r);
        if (got != 2) $fatal(1, "events.mem line %0d unreadable", e);
        event_code[e] = 8'(f);
        event_arg[e]  = 24'(r);
      end
      $fclose(fd);
    end
    for (int unsigned k = 0; k < BfFirTaps; k++) begin
      fields.bf_fir[k] = fir[k];
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int unsigned n = 0; n < num_samples; n++) begin
      fields.bf_mode <= bf_mode_e'(stim_mode[n]);
      fields.bf_mu <= stim_mu[n];
      fields.bf_tap_bound <= stim_bound[n];
      fields.bf_div_margin <= stim_margin[n];
      fields.bf_div_hold <= stim_hold[n];
      mic_excluded <= stim_excluded[n];
      front.valid <= 1'b1;
      rear.valid <= 1'b1;
      front.data <= $signed(stim_front[n]);
      rear.data <= $signed(stim_rear[n]);
      @(posedge clk);
      front.valid <= 1'b0;
      rear.valid  <= 1'b0;
      repeat (SampleSpacing - 1) @(posedge clk);
    end
    repeat (SampleSpacing) @(posedge clk);

    checks++;
    if (outputs != num_samples) begin
      errors++;
      $error("%0d outputs for %0d samples", outputs, num_samples);
    end
    if (events_seen != num_events) begin
      errors++;
      $error("%0d events, expected %0d", events_seen, num_events);
    end
    // One forced divergence gives exactly one guard reset, and none while training
    checks++;
    $display("forced divergence: %0d guard resets while training, %0d after the jump (%0d power)",
             train_resets, jump_resets, jump_power_resets);
    if (train_resets != 0 || jump_resets != 1 || jump_power_resets != 1) begin
      errors++;
      $error("expected one power divergence reset after the jump and none before it");
    end
    if (errors == 0 && checks > num_samples) begin
      $display("%0d samples and %0d events match the model", num_samples, num_events);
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
