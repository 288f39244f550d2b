// PDM decimation testbench: bit-exact samples against the Python model, tone SNR

module tb_decimator;
  import blw_pkg::*;

  localparam int unsigned MaxPeriods = 1 << 17;
  localparam int unsigned MaxSlots = 1024;
  localparam real MinSnrDb = 70.0;
  localparam longint unsigned MaxCycles = 4_000_000;
  localparam real Pi = 3.14159265358979;

  logic clk;
  logic rst_n;
  logic dp_rst_n = 1'b1;

  blw_tick_if tick ();
  blw_map_if map ();
  blw_sample_if front ();
  blw_sample_if rear ();
  blw_sample_if aux ();
  blw_event_if evt ();

  logic pdm_clk;
  logic pdm_data;
  logic [1:0] mic_excluded;

  blw_bin_if bin ();
  assign bin.adjust = blw_bin_pkg::AdjNone;
  assign bin.adjust_cycles = '0;

  blw_timebase u_timebase (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .stimulating_i(1'b0),
      .tick         (tick),
      .map          (map),
      .bin          (bin)
  );

  blw_frontend u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n && dp_rst_n),
      .blk_rst_ni    (rst_n),
      .tick          (tick),
      .pdm_data_i    (pdm_data),
      .i2s_sck_i     (1'b0),
      .i2s_ws_i      (1'b0),
      .i2s_sd_i      (1'b0),
      .pdm_clk_o     (pdm_clk),
      .map           (map),
      .front         (front),
      .rear          (rear),
      .aux           (aux),
      .mic_excluded_o(mic_excluded),
      .events        (evt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The health checks stay off for the bit-exact run
  localparam int unsigned StuckClocks = 64;
  bit health_on = 1'b0;

  always_comb begin
    map.valid = health_on;
    map.bank = 1'b0;
    map.fields = '0;
    map.fields.mic_stuck_clocks = 16'(StuckClocks);
    map.fields.mic_recovery_hold = 16'hFFFF;
    map.derived = '0;
    map.elec_disable = '0;
  end

  assign evt.ready = 1'b1;

  // Microphones: front drives while the clock is high, rear while it is low
  logic [1:0] pdm_bits[MaxPeriods];
  logic [2*SampleW-1:0] expected[MaxSlots];
  int unsigned front_index;
  int unsigned rear_index;

  always @(posedge pdm_clk) if (rst_n) front_index++;
  always @(negedge pdm_clk) if (rst_n) rear_index++;

  // A front microphone stuck at 1 next to a rear one that toggles every period
  bit front_stuck = 1'b0;

  always_comb begin
    if (front_stuck) begin
      pdm_data = pdm_clk ? 1'b1 : rear_index[0];
    end else if (pdm_clk) begin
      pdm_data = (front_index == 0) ? 1'b0 : pdm_bits[front_index-1][1];
    end else begin
      pdm_data = (rear_index == 0) ? 1'b0 : pdm_bits[rear_index-1][0];
    end
  end

  // Output checks
  int unsigned outputs;
  int unsigned errors;
  int unsigned checks;
  int unsigned events;
  int unsigned num_slots;
  int unsigned snr_start;
  int unsigned snr_window;
  real front_freq;
  real rear_freq;
  real front_seq[MaxSlots];
  real rear_seq[MaxSlots];

  // Microphone flag records, taken at once
  int unsigned flag_records;
  int unsigned flag_lost;
  logic [EventArgW-1:0] flag_arg;

  always @(posedge clk) begin
    if (rst_n && evt.valid && evt.ready && evt.evt.code == EvMicFlags) begin
      flag_records++;
      flag_arg <= evt.evt.arg;
    end
    if (rst_n && health_on) flag_lost += int'(evt.lost);
  end

  always @(posedge clk) begin
    if (rst_n && !health_on) begin
      if (evt.valid) events++;
      if (front.valid !== rear.valid || front.valid !== aux.valid) begin
        errors++;
        $error("stream valids differ");
      end
      if (front.valid) begin
        checks++;
        if (int'(tick.slot_phase) != SamplePhase) begin
          errors++;
          $error("sample at slot phase %0d", tick.slot_phase);
        end
        if (outputs < num_slots) begin
          logic signed [SampleW-1:0] want_front;
          logic signed [SampleW-1:0] want_rear;
          want_front = expected[outputs][SampleW+:SampleW];
          want_rear  = expected[outputs][0+:SampleW];
          if (front.data !== want_front || rear.data !== want_rear) begin
            errors++;
            if (errors < 20) begin
              $error("sample %0d: front %0d rear %0d, expected %0d %0d", outputs, front.data,
                     rear.data, want_front, want_rear);
            end
          end
          front_seq[outputs] = real'(front.data);
          rear_seq[outputs]  = real'(rear.data);
        end
        outputs++;
      end
    end
  end

  function automatic real tone_snr(input real seq[MaxSlots], input int unsigned start,
                                   input int unsigned count, input real freq);
    real sum_sin;
    real sum_cos;
    real sum_dc;
    real total;
    real a;
    real b;
    real dc;
    real residual;
    real signal;
    sum_sin = 0.0;
    sum_cos = 0.0;
    sum_dc  = 0.0;
    for (int unsigned n = 0; n < count; n++) begin
      sum_sin += seq[start+n] * $sin(2.0 * Pi * freq * n);
      sum_cos += seq[start+n] * $cos(2.0 * Pi * freq * n);
      sum_dc += seq[start+n];
    end
    a = 2.0 * sum_sin / count;
    b = 2.0 * sum_cos / count;
    dc = sum_dc / count;
    residual = 0.0;
    signal = 0.0;
    for (int unsigned n = 0; n < count; n++) begin
      real fit;
      fit = a * $sin(2.0 * Pi * freq * n) + b * $cos(2.0 * Pi * freq * n);
      signal += fit * fit;
      total = seq[start+n] - fit - dc;
      residual += total * total;
    end
    return 10.0 * $log10(signal / residual);
  endfunction

  initial begin
    int  fd;
    int  got;
    real snr_front;
    real snr_rear;
    rst_n = 1'b0;
    outputs = 0;
    errors = 0;
    checks = 0;
    events = 0;
    front_index = 0;
    rear_index = 0;
    $readmemb("pdm.mem", pdm_bits);
    $readmemh("expected.mem", expected);
    fd = $fopen("params.txt", "r");
    if (fd == 0) $fatal(1, "params.txt missing, run gen.py first");
    got = $fscanf(fd, "%d %d %d %f %f", num_slots, snr_start, snr_window, front_freq, rear_freq);
    if (got != 5) $fatal(1, "params.txt unreadable");
    $fclose(fd);
    if (num_slots > MaxSlots || snr_start + snr_window > num_slots) $fatal(1, "bad parameters");

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (outputs == num_slots);
    @(posedge clk);

    snr_front = tone_snr(front_seq, snr_start, snr_window, front_freq);
    snr_rear  = tone_snr(rear_seq, snr_start, snr_window, rear_freq);
    $display("front SNR %0.1f dB, rear SNR %0.1f dB (limit %0.1f dB)", snr_front, snr_rear,
             MinSnrDb);
    checks++;
    if (snr_front < MinSnrDb || snr_rear < MinSnrDb) begin
      errors++;
      $error("tone SNR below %0.1f dB", MinSnrDb);
    end
    if (events != 0) begin
      errors++;
      $error("%0d unexpected events", events);
    end

    // The front microphone goes stuck, and a soft reset starts in the cycle in which
    // its flag change shows. The change came before the reset and is logged once.
    flag_records = 0;
    flag_lost = 0;
    @(negedge clk);
    health_on   = 1'b1;
    front_stuck = 1'b1;
    do @(negedge clk); while (!u_dut.mic_event);
    dp_rst_n = 1'b0;
    repeat (16) @(negedge clk);
    dp_rst_n = 1'b1;
    repeat (4) @(negedge clk);
    checks++;
    if (flag_records != 1 || flag_arg != EventArgW'(8'h41)) begin
      errors++;
      $error("flags change at the soft reset: %0d MicFlags records, arg 0x%0h, expected one 0x41",
             flag_records, flag_arg);
    end
    checks++;
    if (flag_lost != 0) begin
      errors++;
      $error("%0d events lost at the soft reset", flag_lost);
    end
    if (errors == 0 && checks > num_slots) begin
      $display("%0d samples per microphone bit-exact", num_slots);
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
