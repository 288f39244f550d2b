// Microphone health testbench: flags, exclusions and events against a behavioural model

module tb_mic_health;
  import blw_pkg::*;

  localparam int unsigned SlotLength = 64;
  localparam int unsigned BitsPerSlot = 4;
  localparam longint unsigned MaxCycles = 2_000_000;

  logic clk;
  logic rst_n;

  blw_map_if map ();

  logic front_bit_valid;
  logic front_bit;
  logic rear_bit_valid;
  logic rear_bit;
  logic sample_valid;
  logic signed [SampleW-1:0] front_sample;
  logic signed [SampleW-1:0] rear_sample;
  logic [1:0] excluded;
  logic event_valid;
  logic [EventArgW-1:0] event_arg;

  blw_mic_health u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .front_bit_valid_i(front_bit_valid),
      .front_bit_i      (front_bit),
      .rear_bit_valid_i (rear_bit_valid),
      .rear_bit_i       (rear_bit),
      .sample_valid_i   (sample_valid),
      .front_i          (front_sample),
      .rear_i           (rear_sample),
      .map              (map),
      .excluded_o       (excluded),
      .event_valid_o    (event_valid),
      .event_arg_o      (event_arg)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  map_fields_t fields;
  logic map_valid;

  always_comb begin
    map.valid = map_valid;
    map.bank = 1'b0;
    map.fields = fields;
    map.derived = '0;
    map.elec_disable = '0;
  end

  // Reference model
  typedef struct {
    logic last_bit;
    int unsigned stuck_run;
    int unsigned sat_run;
    int unsigned healthy;
    longint unsigned level;
    logic stuck;
    logic sat;
  } mic_t;

  mic_t mics[2];
  int unsigned mismatch_run;
  int unsigned mismatch_clear;
  logic mismatch;
  logic quiet_rear;
  logic [5:0] model_flags;
  logic [7:0] expected_events[$];
  int unsigned errors;
  int unsigned checks;
  int unsigned events_seen;
  int unsigned events_expected;

  function automatic int unsigned count_up(input int unsigned value);
    return (value == 16'hFFFF) ? value : value + 1;
  endfunction

  function automatic int unsigned coarse_log(input longint unsigned level);
    int unsigned msb;
    msb = 0;
    for (int unsigned b = 0; b < SampleW + 8; b++) if (level[b]) msb = b;
    return 16 * msb + int'(((level << 4) >> msb) & 15);
  endfunction

  task automatic model_bit(input int unsigned m, input logic value);
    if (value != mics[m].last_bit) mics[m].stuck_run = 0;
    else mics[m].stuck_run = count_up(mics[m].stuck_run);
    mics[m].last_bit = value;
  endtask

  task automatic model_sample(input int signed front_value, input int signed rear_value);
    logic stuck_cond[2];
    logic sat_cond[2];
    int unsigned levels[2];
    int unsigned distance;
    logic flagged;
    logic on;
    logic mismatch_cond;
    logic [5:0] flags;
    int signed values[2];
    values[0] = front_value;
    values[1] = rear_value;
    on = map_valid;
    flagged = mics[0].stuck || mics[0].sat || mics[1].stuck || mics[1].sat;
    for (int unsigned m = 0; m < 2; m++) begin
      int unsigned magnitude;
      magnitude = (values[m] < 0) ? -values[m] : values[m];
      mics[m].level = (mics[m].level - (mics[m].level >> 8) + magnitude) % (64'd1 << (SampleW + 8));
      levels[m] = coarse_log(mics[m].level);
      if (magnitude >= (int'(fields.mic_sat_level) << (SampleW - 17))) begin
        mics[m].sat_run = count_up(mics[m].sat_run);
        sat_cond[m] = on && fields.mic_sat_count != 0 && mics[m].sat_run >= fields.mic_sat_count;
      end else begin
        mics[m].sat_run = 0;
        sat_cond[m] = 1'b0;
      end
      stuck_cond[m] = on && fields.mic_stuck_clocks != 0
          && mics[m].stuck_run >= fields.mic_stuck_clocks;
    end
    distance = (levels[0] > levels[1]) ? levels[0] - levels[1] : levels[1] - levels[0];
    mismatch_cond = on && fields.mic_mismatch != 0 && !flagged && distance > fields.mic_mismatch;
    for (int unsigned m = 0; m < 2; m++) begin
      if (stuck_cond[m] || sat_cond[m]) begin
        mics[m].healthy = 0;
        mics[m].stuck |= stuck_cond[m];
        mics[m].sat |= sat_cond[m];
      end else begin
        mics[m].healthy = count_up(mics[m].healthy);
        if (mics[m].healthy >= fields.mic_recovery_hold) begin
          mics[m].stuck = 1'b0;
          mics[m].sat   = 1'b0;
        end
      end
    end
    if (mismatch_cond) begin
      mismatch_run   = count_up(mismatch_run);
      mismatch_clear = 0;
      if (!mismatch && mismatch_run >= fields.mic_mismatch_hold) begin
        mismatch   = 1'b1;
        quiet_rear = levels[1] < levels[0];
      end
    end else begin
      mismatch_run   = 0;
      mismatch_clear = count_up(mismatch_clear);
      if (mismatch_clear >= fields.mic_recovery_hold) mismatch = 1'b0;
    end
    flags = {
      mismatch && quiet_rear, mismatch, mics[1].sat, mics[1].stuck, mics[0].sat, mics[0].stuck
    };
    if (flags != model_flags) begin
      logic [1:0] excl;
      excl[0] = flags[0] || flags[1] || (flags[4] && !flags[5]);
      excl[1] = flags[2] || flags[3] || (flags[4] && flags[5]);
      expected_events.push_back({excl, flags});
      events_expected++;
    end
    model_flags = flags;
  endtask

  always @(posedge clk) begin
    if (rst_n && event_valid) begin
      checks++;
      if (expected_events.size() == 0) begin
        errors++;
        $error("unexpected event %02x", event_arg[7:0]);
      end else begin
        logic [7:0] want;
        want = expected_events.pop_front();
        if (event_arg !== EventArgW'(want)) begin
          errors++;
          $error("event %0d: %02x, expected %02x", events_seen, event_arg, want);
        end
      end
      $display("flags event %02x at %0t", event_arg[7:0], $time);
      events_seen++;
    end
  end

  // One slot: PDM bits for both microphones, then a sample pair
  task automatic run_slot(input int unsigned front_pattern, input int unsigned rear_pattern,
                          input int signed front_value, input int signed rear_value);
    for (int unsigned b = 0; b < BitsPerSlot; b++) begin
      logic fb;
      logic rb;
      fb = (front_pattern == 2) ? logic'($urandom_range(0, 1)) : logic'(front_pattern);
      rb = (rear_pattern == 2) ? logic'($urandom_range(0, 1)) : logic'(rear_pattern);
      front_bit_valid <= 1'b1;
      front_bit <= fb;
      model_bit(0, fb);
      @(posedge clk);
      front_bit_valid <= 1'b0;
      rear_bit_valid <= 1'b1;
      rear_bit <= rb;
      model_bit(1, rb);
      @(posedge clk);
      rear_bit_valid <= 1'b0;
      repeat (4) @(posedge clk);
    end
    sample_valid <= 1'b1;
    front_sample <= SampleW'(front_value);
    rear_sample  <= SampleW'(rear_value);
    model_sample(front_value, rear_value);
    @(posedge clk);
    sample_valid <= 1'b0;
    repeat (SlotLength - 6 * BitsPerSlot - 1) @(posedge clk);
    checks++;
    if (excluded !== {model_flags[2] || model_flags[3] || (model_flags[4] && model_flags[5]),
                      model_flags[0] || model_flags[1] || (model_flags[4] && !model_flags[5])}) begin
      errors++;
      $error("exclusion %b, model flags %b", excluded, model_flags);
    end
  endtask

  function automatic int signed tone(input int unsigned n, input real amplitude);
    return int'(amplitude * real'(1 << (SampleW - 1)) * $sin(2.0 * 3.14159265 * 0.05 * n));
  endfunction

  initial begin
    int unsigned n;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    map_valid = 1'b0;
    fields = '0;
    front_bit_valid = 1'b0;
    rear_bit_valid = 1'b0;
    front_bit = 1'b0;
    rear_bit = 1'b0;
    sample_valid = 1'b0;
    front_sample = '0;
    rear_sample = '0;
    for (int unsigned m = 0; m < 2; m++) mics[m] = '{default: 0};
    mismatch_run = 0;
    mismatch_clear = 0;
    mismatch = 1'b0;
    quiet_rear = 1'b0;
    model_flags = '0;
    errors = 0;
    checks = 0;
    events_seen = 0;
    events_expected = 0;
    n = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // No map: a stuck microphone is not flagged
    fields.mic_stuck_clocks = 16'd40;
    fields.mic_sat_level = 16'd50000;
    fields.mic_sat_count = 16'd5;
    fields.mic_mismatch = 8'd48;
    fields.mic_mismatch_hold = 16'd20;
    fields.mic_recovery_hold = 16'd30;
    repeat (20) begin
      run_slot(1, 2, tone(n, 0.1), tone(n, 0.1));
      n++;
    end

    // Front stuck, then recovers
    map_valid = 1'b1;
    repeat (40) begin
      run_slot(1, 2, tone(n, 0.1), tone(n, 0.1));
      n++;
    end
    repeat (60) begin
      run_slot(2, 2, tone(n, 0.1), tone(n, 0.1));
      n++;
    end

    // Rear saturated, then recovers
    repeat (30) begin
      run_slot(2, 2, tone(n, 0.1), (n % 2 == 0) ? (1 << (SampleW - 1)) - 1 : -(1 << (SampleW - 1)));
      n++;
    end
    repeat (60) begin
      run_slot(2, 2, tone(n, 0.1), tone(n, 0.1));
      n++;
    end

    // Dead front capsule with a toggling modulator: the front is the quieter one
    repeat (2000) begin
      run_slot(2, 2, tone(n, 0.001), tone(n, 0.3));
      n++;
    end
    repeat (1500) begin
      run_slot(2, 2, tone(n, 0.3), tone(n, 0.3));
      n++;
    end

    // Quiet rear, both stuck, then the map goes away
    repeat (2000) begin
      run_slot(2, 2, tone(n, 0.3), tone(n, 0.002));
      n++;
    end
    repeat (50) begin
      run_slot(0, 1, tone(n, 0.3), tone(n, 0.3));
      n++;
    end
    map_valid = 1'b0;
    repeat (40) begin
      run_slot(0, 1, tone(n, 0.3), tone(n, 0.3));
      n++;
    end
    repeat (10) @(posedge clk);

    checks++;
    if (events_seen != events_expected || expected_events.size() != 0) begin
      errors++;
      $error("%0d events, expected %0d", events_seen, events_expected);
    end
    if (events_expected < 8) begin
      errors++;
      $error("only %0d flag changes exercised", events_expected);
    end
    if (errors == 0 && checks > 0) begin
      $display("%0d slots and %0d flag events match the model", n, events_seen);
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
