// I2S resampler testbench: codec tones 300 ppm off the sample tick against an ideal
// band-limited resampler in double precision

module tb_i2s_resamp;

  localparam int unsigned Width = 24;
  localparam int unsigned PeriodCycles = 128;
  localparam int unsigned SampleRate = 24000;
  localparam int unsigned FillTarget = 32;
  localparam real FullScale = 8388607.0;
  localparam real Amplitude = 0.891 * FullScale;
  localparam real Pi = 3.14159265358979323846;
  localparam real TwoPow32 = 4294967296.0;
  localparam longint unsigned MaxCycles = 64'd200_000_000;

  // Error bounds of the design, in dB of the tone's power
  localparam real BoundTo8k = -70.0;
  localparam real BoundTo10k = -66.0;

  logic clk;
  logic rst_n;
  logic push;
  logic signed [Width-1:0] push_data;
  logic read;
  logic signed [Width-1:0] data;
  logic running;
  logic [7:0] fill;
  logic slip;
  logic slip_drop;

  blw_i2s_resamp #(
      .Width(Width),
      .PeriodCycles(PeriodCycles)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .push_i     (push),
      .push_data_i(push_data),
      .read_i     (read),
      .data_o     (data),
      .slip_o     (slip),
      .slip_drop_o(slip_drop)
  );

  // Run state and whole fill, seen inside the unit
  assign running = u_dut.running_q;
  assign fill = u_dut.fill_q;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Codec and sample tick models
  // Codec sample n is taken at t0 + n Tc, in cycles, and written in the first whole
  // cycle at or after that time. The sample tick reads every PeriodCycles.
  longint unsigned cycle;
  real codec_period;
  real codec_start;
  real omega;
  real tone_phase;
  bit codec_on;
  longint unsigned writes;
  longint unsigned next_read;
  real next_write;

  // A follower's step lengthens one sample period by up to a period
  longint unsigned long_gap;

  // Measurement
  localparam real StepLimit = 1.0 / 1024.0 + 1.0e-9;
  real last_position;
  bit have_position;
  int slip_pending;
  longint unsigned jump_errors;
  bit measuring;
  longint unsigned reads;
  longint unsigned slips;
  longint unsigned drops;
  real err_sum;
  longint unsigned err_count;
  real delay_log[$];
  real out_log[$];
  real time_log[$];
  int unsigned fill_min;
  int unsigned fill_max;
  int unsigned errors;

  // Full-scale square wave, 1 kHz at the codec's rate
  localparam int unsigned SquareHalf = 12;
  localparam logic signed [Width-1:0] MaxSample = {1'b0, {(Width - 1) {1'b1}}};
  localparam logic signed [Width-1:0] MinSample = {1'b1, {(Width - 1) {1'b0}}};
  localparam logic signed [Width-1:0] PlateauMin = Width'(7549747);
  bit square;
  longint unsigned clipped_high;
  longint unsigned clipped_low;
  longint unsigned plateau_errors;

  function automatic logic signed [Width-1:0] square_value(input longint unsigned index);
    return ((index / SquareHalf) % 2 == 0) ? MaxSample : MinSample;
  endfunction

  function automatic real tone(input real index);
    return Amplitude * $sin(omega * index + tone_phase);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      push  <= 1'b0;
      read  <= 1'b0;
    end else begin
      cycle <= cycle + 1;

      // Codec writes
      push  <= 1'b0;
      if (codec_on && real'(cycle + 1) >= next_write) begin
        push <= 1'b1;
        if (square) begin
          push_data <= square_value(writes);
        end else begin
          push_data <=
              Width'($rtoi(tone(real'(writes)) + ((tone(real'(writes)) >= 0.0) ? 0.5 : -0.5)));
        end
        writes = writes + 1;
        next_write = codec_start + real'(writes) * codec_period;
      end

      // Sample ticks
      read <= (cycle + 1 == next_read);
      if (cycle + 1 == next_read) begin
        next_read = next_read + PeriodCycles + long_gap;
        long_gap  = 0;
      end
    end
  end

  // Each read: the output against the tone at the unit's read position, and the
  // delay between the codec's time and that position
  longint unsigned pushed;
  always @(posedge clk) begin
    if (!rst_n) begin
      pushed = 0;
    end else begin
      if (read && running && measuring) begin
        longint unsigned whole;
        real position;
        real codec_time;
        real error;
        whole = pushed - longint'(8'(8'(pushed) - u_dut.rd_int_q));
        position = real'(whole) + real'(u_dut.rd_frac_q) / TwoPow32;
        codec_time = (real'(cycle) - codec_start) / codec_period;
        error = real'(data) - tone(position);
        err_sum += error * error;
        err_count++;
        delay_log.push_back(codec_time - position);
        out_log.push_back(real'(data));
        time_log.push_back(codec_time);
        if (int'(fill) < fill_min) fill_min = int'(fill);
        if (int'(fill) > fill_max) fill_max = int'(fill);
      end
      if (read && running && square) begin
        longint unsigned whole;
        int unsigned place;
        whole = pushed - longint'(8'(8'(pushed) - u_dut.rd_int_q));
        place = int'(whole % SquareHalf);
        if (data == MaxSample) clipped_high++;
        if (data == MinSample) clipped_low++;
        if (place >= 3 && place < SquareHalf - 3 && square_value(whole) != '0) begin
          if ((square_value(
                  whole
              ) > 0) != (data > 0) ||
                  ((data < 0) ? -longint'(data) : longint'(data)) < longint'(PlateauMin)) begin
            plateau_errors++;
          end
        end
      end
      // A slip moves the position by exactly one sample more or less than a read does
      if (read && running) begin
        longint unsigned whole;
        real position;
        real advance;
        whole = pushed - longint'(8'(8'(pushed) - u_dut.rd_int_q));
        position = real'(whole) + real'(u_dut.rd_frac_q) / TwoPow32;
        advance = position - last_position;
        if (have_position) begin
          if (slip_pending == 0 && (advance < 1.0 - StepLimit || advance > 1.0 + StepLimit)) begin
            jump_errors++;
          end
          if (slip_pending > 0 && (advance < 2.0 - StepLimit || advance > 2.0 + StepLimit)) begin
            jump_errors++;
          end
          if (slip_pending < 0 && (advance < -StepLimit || advance > StepLimit)) begin
            jump_errors++;
          end
        end
        last_position = position;
        have_position = 1'b1;
        slip_pending  = 0;
      end
      if (!running) have_position = 1'b0;
      if (slip) slip_pending = slip_drop ? 1 : -1;
      if (read) reads++;
      if (slip) slips++;
      if (slip_drop) drops++;
      if (push) pushed++;
    end
  end

  function automatic real power_db(input real sum, input longint unsigned count);
    return 10.0 * $log10(sum / real'(count) / (Amplitude * Amplitude / 2.0));
  endfunction

  // One run from reset: the codec ppm off the tick, a tone, and the checks
  task automatic run(input string name, input real ppm, input real tone_hz, input real seconds,
                     input real bound);
    longint unsigned total;
    longint unsigned settle;
    real mean_delay;
    real delay_lo;
    real delay_hi;
    real late_mean;
    real early_mean;
    real total_err;
    int unsigned late_count;
    int unsigned early_count;
    real interp_db;
    real total_db;

    rst_n = 1'b0;
    codec_on = 1'b0;
    measuring = 1'b0;
    repeat (4) @(posedge clk);
    codec_period = real'(PeriodCycles) / (1.0 + ppm * 1.0e-6);
    codec_start = 37.25;
    omega = 2.0 * Pi * tone_hz / real'(SampleRate);
    tone_phase = 0.3;
    writes = 0;
    next_write = codec_start;
    next_read = 3 * PeriodCycles + 11;
    reads = 0;
    slips = 0;
    drops = 0;
    err_sum = 0.0;
    err_count = 0;
    delay_log.delete();
    out_log.delete();
    time_log.delete();
    fill_min = 255;
    fill_max = 0;
    jump_errors = 0;
    rst_n <= 1'b1;
    codec_on = 1'b1;

    // Start-up, then measure
    total = longint'(seconds * real'(SampleRate));
    settle = SampleRate;
    measuring = 1'b1;
    while (reads < total) @(posedge clk);
    measuring = 1'b0;

    // Delay from one second on
    mean_delay = 0.0;
    delay_lo = 1.0e9;
    delay_hi = -1.0e9;
    early_mean = 0.0;
    late_mean = 0.0;
    early_count = 0;
    late_count = 0;
    for (int unsigned i = 0; i < delay_log.size(); i++) begin
      if (i < settle) continue;
      mean_delay += delay_log[i];
      if (delay_log[i] < delay_lo) delay_lo = delay_log[i];
      if (delay_log[i] > delay_hi) delay_hi = delay_log[i];
      if (i < (settle + delay_log.size()) / 2) begin
        early_mean += delay_log[i];
        early_count++;
      end else begin
        late_mean += delay_log[i];
        late_count++;
      end
    end
    mean_delay /= real'(delay_log.size() - settle);
    early_mean /= real'(early_count);
    late_mean /= real'(late_count);

    // Total error against the tone at the codec's own time less one fixed delay
    total_err = 0.0;
    for (int unsigned i = settle; i < out_log.size(); i++) begin
      real error;
      error = out_log[i] - tone(time_log[i] - mean_delay);
      total_err += error * error;
    end
    interp_db = power_db(err_sum, err_count);
    total_db  = power_db(total_err, out_log.size() - settle);

    $display("%s: %0d reads, %0d slips, fill %0d to %0d, delay %.4f samples (%.4f to %.4f)", name,
             reads, slips, fill_min, fill_max, mean_delay, delay_lo, delay_hi);
    $display(
        "%s: error at the unit's position %.1f dB, against the codec's time %.1f dB (bound %.1f dB)",
        name, interp_db, total_db, bound);

    if (slips != 0 || jump_errors != 0) begin
      errors++;
      $error("%s: %0d slips, %0d wrong position steps", name, slips, jump_errors);
    end
    if (err_count < total / 2) begin
      errors++;
      $error("%s: only %0d outputs measured", name, err_count);
    end
    if (interp_db > bound || total_db > bound) begin
      errors++;
      $error("%s: error above %.1f dB", name, bound);
    end
    if (delay_hi - delay_lo > 0.05 || (late_mean - early_mean > 0.01)
        || (early_mean - late_mean > 0.01)) begin
      errors++;
      $error("%s: delay not settled (%.4f to %.4f, %.4f then %.4f)", name, delay_lo, delay_hi,
             early_mean, late_mean);
    end
    if (fill_min < FillTarget - 1 || fill_max > FillTarget + 1) begin
      errors++;
      $error("%s: fill %0d to %0d, expected within one of %0d", name, fill_min, fill_max,
             FillTarget);
    end
  endtask

  // A codec far outside the loop's range must slip, and every slip is reported
  task automatic run_slip(input real ppm, input real seconds, input bit fast);
    rst_n = 1'b0;
    codec_on = 1'b0;
    measuring = 1'b0;
    repeat (4) @(posedge clk);
    codec_period = real'(PeriodCycles) / (1.0 + ppm * 1.0e-6);
    codec_start = 5.5;
    omega = 2.0 * Pi * 1000.0 / real'(SampleRate);
    tone_phase = 0.0;
    writes = 0;
    next_write = codec_start;
    next_read = 2 * PeriodCycles;
    reads = 0;
    slips = 0;
    drops = 0;
    jump_errors = 0;
    rst_n <= 1'b1;
    codec_on = 1'b1;
    while (reads < longint'(seconds * real'(SampleRate))) @(posedge clk);
    $display("codec %.0f ppm: %0d slips, %0d of them drops, %0d wrong position steps", ppm, slips,
             drops, jump_errors);
    if (slips == 0 || (fast && drops != slips) || (!fast && drops != 0) || jump_errors != 0) begin
      errors++;
      $error("codec %.0f ppm: %0d slips, %0d drops", ppm, slips, drops);
    end
  endtask

  // A step of the sample tick, as a binaural follower takes while muted, moves the
  // fill by up to one sample and must not slip
  task automatic run_step();
    rst_n = 1'b0;
    codec_on = 1'b0;
    measuring = 1'b0;
    repeat (4) @(posedge clk);
    codec_period = real'(PeriodCycles) / (1.0 + 300.0e-6);
    codec_start = 21.0;
    omega = 2.0 * Pi * 1000.0 / real'(SampleRate);
    tone_phase = 0.0;
    writes = 0;
    next_write = codec_start;
    next_read = PeriodCycles;
    reads = 0;
    slips = 0;
    drops = 0;
    jump_errors = 0;
    fill_min = 255;
    fill_max = 0;
    rst_n <= 1'b1;
    codec_on = 1'b1;
    while (reads < SampleRate / 2) @(posedge clk);
    for (int unsigned step = 0; step < 4; step++) begin
      long_gap = PeriodCycles - 1;
      while (reads < SampleRate / 2 + (step + 1) * 3000) begin
        @(posedge clk);
        if (read && running) begin
          if (int'(fill) < fill_min) fill_min = int'(fill);
          if (int'(fill) > fill_max) fill_max = int'(fill);
        end
      end
    end
    $display("four steps of the sample tick: %0d slips, fill %0d to %0d", slips, fill_min,
             fill_max);
    if (slips != 0 || jump_errors != 0 || fill_max > FillTarget + 2) begin
      errors++;
      $error("steps of the sample tick: %0d slips, fill up to %0d", slips, fill_max);
    end
  endtask

  // A codec that stops gives silence without a slip, and starts again
  task automatic run_stop();
    longint unsigned stop_at;
    rst_n = 1'b0;
    codec_on = 1'b0;
    measuring = 1'b0;
    repeat (4) @(posedge clk);
    codec_period = real'(PeriodCycles) / (1.0 - 150.0e-6);
    codec_start = 3.0;
    omega = 2.0 * Pi * 3000.0 / real'(SampleRate);
    tone_phase = 0.0;
    writes = 0;
    next_write = codec_start;
    next_read = PeriodCycles;
    reads = 0;
    slips = 0;
    drops = 0;
    rst_n <= 1'b1;
    codec_on = 1'b1;
    while (reads < 2000) @(posedge clk);
    if (!running) begin
      errors++;
      $error("stop: not running before the stop");
    end
    codec_on = 1'b0;
    stop_at  = reads;
    while (reads < stop_at + 10) @(posedge clk);
    if (running || data != '0) begin
      errors++;
      $error("stop: still running or not silent 10 reads after the codec stopped");
    end
    next_write = real'(cycle) + 17.0;
    codec_start = next_write - real'(writes) * codec_period;
    codec_on = 1'b1;
    while (reads < stop_at + 200) @(posedge clk);
    $display("stop and restart: %0d slips, running %0b", slips, running);
    if (!running || slips != 0) begin
      errors++;
      $error("stop: %0d slips, running %0b after the restart", slips, running);
    end
  endtask

  // A full-scale square wave overshoots between its samples, and the output must
  // saturate rather than wrap
  task automatic run_overload();
    rst_n = 1'b0;
    codec_on = 1'b0;
    measuring = 1'b0;
    repeat (4) @(posedge clk);
    codec_period = real'(PeriodCycles) / (1.0 + 100.0e-6);
    codec_start = 9.0;
    writes = 0;
    next_write = codec_start;
    next_read = PeriodCycles;
    reads = 0;
    slips = 0;
    clipped_high = 0;
    clipped_low = 0;
    plateau_errors = 0;
    square = 1'b1;
    rst_n <= 1'b1;
    codec_on = 1'b1;
    while (reads < 6000) @(posedge clk);
    square = 1'b0;
    $display("square wave: %0d outputs at the top, %0d at the bottom, %0d plateau errors",
             clipped_high, clipped_low, plateau_errors);
    if (clipped_high == 0 || clipped_low == 0 || plateau_errors != 0 || slips != 0) begin
      errors++;
      $error("square wave: saturation not seen on both sides or a plateau output wrong");
    end
  endtask

  initial begin
    errors = 0;
    square = 1'b0;
    have_position = 1'b0;
    slip_pending = 0;
    jump_errors = 0;
    long_gap = 0;
    codec_on = 1'b0;
    measuring = 1'b0;
    rst_n = 1'b0;
    push_data = '0;
    run("codec 300 ppm fast, 10 kHz", 300.0, 10000.0, 3.0, BoundTo10k);
    run("codec 300 ppm slow, 10 kHz", -300.0, 10000.0, 3.0, BoundTo10k);
    run("codec 300 ppm fast, 8 kHz", 300.0, 8000.0, 2.0, BoundTo8k);
    run("codec 300 ppm slow, 1 kHz", -300.0, 1000.0, 2.0, BoundTo8k);
    run("codec on the tick, 10 kHz", 0.0, 10000.0, 2.0, BoundTo10k);
    run_slip(3000.0, 1.0, 1'b1);
    run_slip(-3000.0, 1.0, 1'b0);
    run_stop();
    run_step();
    run_overload();
    if (errors == 0) begin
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
