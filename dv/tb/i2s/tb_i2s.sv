// I2S path testbench: receiver words, resampled auxiliary samples and slips against a model

module tb_i2s;
  import blw_pkg::*;

  localparam int unsigned SyncDelay = 3;
  localparam int unsigned NominalHalf = 20;
  // The first word's last edge then lands 60 cycles ahead of the read
  localparam int unsigned CodecStartPhase = 1921;
  localparam longint unsigned MaxCycles = 4_000_000;

  // Resampler model constants
  localparam int unsigned KernelPoints = 1025;
  localparam int unsigned StopCycles = 7680;
  localparam int unsigned StartCount = 48;
  localparam int unsigned FillTarget = 32;
  localparam int unsigned FillMin = 17;
  localparam int unsigned FillMax = 46;
  localparam longint FillScale = 1_677_722;
  localparam longint StepLimit = 64'sd1 << 22;
  localparam longint PosMask = (64'sd1 << 40) - 1;
  localparam int unsigned PassCycles = 72;
  localparam int unsigned SlipCycles = 3;

  logic clk;
  logic rst_n;
  logic dp_rst_n;
  logic front_rst_n;
  logic sck;
  logic ws;
  logic sd;

  blw_tick_if tick ();
  blw_map_if map ();
  blw_sample_if front ();
  blw_sample_if rear ();
  blw_sample_if aux ();
  blw_event_if evt ();
  blw_bin_if bin ();

  logic pdm_clk;
  logic [1:0] mic_excluded;
  logic rx_valid;
  logic signed [SampleW-1:0] rx_data;

  assign bin.adjust = blw_bin_pkg::AdjNone;
  assign bin.adjust_cycles = '0;
  assign front_rst_n = rst_n && dp_rst_n;

  // The timebase stays on the block reset, as in the top level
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
      .rst_ni        (front_rst_n),
      .blk_rst_ni    (front_rst_n),
      .tick          (tick),
      .pdm_data_i    (1'b0),
      .i2s_sck_i     (sck),
      .i2s_ws_i      (ws),
      .i2s_sd_i      (sd),
      .pdm_clk_o     (pdm_clk),
      .map           (map),
      .front         (front),
      .rear          (rear),
      .aux           (aux),
      .mic_excluded_o(mic_excluded),
      .events        (evt)
  );

  // The receiver alone, on the same pins, for its word timing
  blw_i2s_rx u_rx (
      .clk_i  (clk),
      .rst_ni (front_rst_n),
      .sck_i  (sck),
      .ws_i   (ws),
      .sd_i   (sd),
      .valid_o(rx_valid),
      .data_o (rx_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always_comb begin
    map.valid = 1'b0;
    map.bank = 1'b0;
    map.fields = '0;
    map.derived = '0;
    map.elec_disable = '0;
  end

  assign evt.ready = 1'b1;

  // Cycle n ends at the n-th rising edge, whichever process asks
  function automatic longint unsigned edge_index();
    return longint'(($time - 5) / 10);
  endfunction

  // Counters
  int unsigned errors;
  int unsigned checks;
  int unsigned reads;
  int unsigned nonzero_reads;
  int unsigned words_pushed;
  int unsigned starts;
  int unsigned codec_starts;
  int unsigned repeats;
  int unsigned drops;
  int unsigned push_on_read;
  int unsigned push_before_read;
  int unsigned saturated;

  // Resampler model, written from the unit description
  longint kernel[2*KernelPoints-1];
  logic signed [SampleW-1:0] push_value[longint unsigned];
  logic signed [SampleW-1:0] buffer[64];
  int unsigned count_w;
  int unsigned idle_t;
  int unsigned history;
  logic running;
  longint position;
  longint step;
  longint integral;
  logic signed [SampleW-1:0] out_y;
  logic signed [SampleW-1:0] pass_value;
  longint unsigned pass_done;
  logic pass_pending;
  longint unsigned slip_due;
  logic slip_pending;
  logic slip_arg;
  logic expected_slips[$];

  function automatic longint clamp_step(input longint value);
    if (value > StepLimit) return StepLimit;
    if (value < -StepLimit) return -StepLimit;
    return value;
  endfunction

  function automatic logic signed [SampleW-1:0] interpolate(input longint pos);
    int unsigned whole;
    int unsigned phase;
    longint blend;
    longint sum[2];
    longint base[2];
    longint value;
    whole = int'((pos >> 32) & 255);
    phase = int'((pos >> 26) & 63);
    blend = (pos >> 10) & 65535;
    for (int r = 0; r < 2; r++) begin
      sum[r] = 0;
      for (int k = 0; k < 32; k++) begin
        sum[r] += kernel[64*k+phase+r] * longint'(buffer[(whole+16-k)&63]);
      end
      base[r] = sum[r] >>> 10;
    end
    value = base[0] + (((base[1] - base[0]) * blend) >>> 16);
    value = (value + 32) >>> 6;
    if (value > 64'sd8388607) begin
      saturated++;
      return 24'sh7FFFFF;
    end
    if (value < -64'sd8388608) begin
      saturated++;
      return 24'sh800000;
    end
    return SampleW'(value);
  endfunction

  task automatic model_reset();
    count_w = 0;
    idle_t = StopCycles;
    history = 0;
    running = 1'b0;
    position = 0;
    step = 0;
    integral = 0;
    out_y = '0;
    pass_pending = 1'b0;
    slip_pending = 1'b0;
  endtask

  // Fill check and pass of a read at cycle n, on the position as it now stands
  task automatic check_and_pass(input longint unsigned n);
    int unsigned whole;
    int unsigned fill;
    longint fill_error;
    whole = int'((position >> 32) & 255);
    fill = (count_w - whole) & 255;
    fill_error = (longint'(fill) - longint'(FillTarget)) * (64'sd1 << 32)
        + longint'(idle_t) * FillScale - longint'(position & 64'hFFFF_FFFF);
    if (fill < FillMin || fill > FillMax) begin
      whole = (count_w - ((fill < FillMin) ? FillMin : FillMax)) & 255;
      position = (longint'(whole) << 32) | (position & 64'hFFFF_FFFF);
      slip_pending = 1'b1;
      slip_due = n + SlipCycles;
      slip_arg = (fill > FillMax);
    end else begin
      longint old_integral;
      old_integral = integral;
      step = clamp_step(old_integral + (fill_error >>> 10));
      integral = clamp_step(old_integral + (fill_error >>> 22));
    end
    pass_value = interpolate(position);
    pass_pending = 1'b1;
    pass_done = n + PassCycles;
  endtask

  always @(posedge clk) begin
    longint unsigned n;
    logic push;
    logic stopped;
    logic was_running;
    n = edge_index();
    if (!front_rst_n) begin
      model_reset();
    end else begin
      push = push_value.exists(n);
      stopped = (idle_t == StopCycles);
      was_running = running;

      // Receiver words
      checks++;
      if (rx_valid !== push || (push && rx_data !== push_value[n])) begin
        errors++;
        if (errors < 20) begin
          $error("cycle %0d: receiver push %b %0d, expected %b %0d", n, rx_valid, rx_data, push,
                 push ? push_value[n] : 0);
        end
      end

      // Slips
      if (stopped) slip_pending = 1'b0;
      if (slip_pending && n == slip_due) begin
        expected_slips.push_back(slip_arg);
        slip_pending = 1'b0;
      end

      // Reads
      if (aux.valid) begin
        reads++;
        checks++;
        if (aux.data !== out_y) begin
          errors++;
          if (errors < 20) $error("cycle %0d: aux %0d, expected %0d", n, aux.data, out_y);
        end
        if (out_y != 0) nonzero_reads++;
        if (push) push_on_read++;
        if (push_value.exists(n - 1)) push_before_read++;
        if (!stopped && running) begin
          position = (position + (64'sd1 << 32) + step) & PosMask;
          check_and_pass(n);
        end else if (!stopped && history == StartCount) begin
          position = longint'((count_w - FillTarget) & 255) << 32;
          step = 0;
          integral = 0;
          running = 1'b1;
          starts++;
          check_and_pass(n);
        end
      end

      // Output register
      if (stopped || !was_running) begin
        out_y = '0;
        if (stopped) pass_pending = 1'b0;
      end else if (pass_pending && n == pass_done) begin
        out_y = pass_value;
        pass_pending = 1'b0;
      end

      // Writes and codec activity
      if (stopped) begin
        history = push ? 1 : 0;
        running = 1'b0;
      end else if (push && !was_running && history != StartCount) begin
        history++;
      end
      if (push) begin
        buffer[count_w&63] = push_value[n];
        count_w = (count_w + 1) & 255;
        idle_t = 0;
        words_pushed++;
      end else if (!stopped) begin
        idle_t++;
      end
    end
  end

  // Events: only slips, in order, none lost
  always @(posedge clk) begin
    if (front_rst_n) begin
      if (evt.lost != '0) begin
        errors++;
        $error("events lost");
      end
      if (evt.valid) begin
        checks++;
        if (evt.evt.code != EvI2sSlip) begin
          errors++;
          $error("unexpected event code %0d", evt.evt.code);
        end else if (expected_slips.size() == 0) begin
          errors++;
          $error("cycle %0d: I2sSlip %0d without a slip in the model", edge_index(), evt.evt.arg);
        end else begin
          logic want;
          want = expected_slips.pop_front();
          if (evt.evt.arg != EventArgW'(want)) begin
            errors++;
            $error("cycle %0d: I2sSlip argument %0d, expected %0d", edge_index(), evt.evt.arg,
                   want);
          end
          if (want) drops++;
          else repeats++;
        end
      end
    end
  end

  // Codec: data and WS change after the falling edge, the MSB one bit after WS falls.
  // A codec that starts from idle raises SCK once before it drives anything, then
  // sends one bit with WS low ahead of its first frame. Half periods follow a
  // fractional length, so the codec can run a few hundred ppm off the slot.
  real half_rest;
  logic in_stream;
  int unsigned words_sent;
  longint unsigned reset_word;

  task automatic wait_half(input real half);
    int unsigned cycles;
    half_rest += half;
    cycles = int'($floor(half_rest));
    half_rest -= real'(cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic send_frames(input int unsigned frames, input real half);
    if (!in_stream) begin
      sck <= 1'b1;
      wait_half(half);
      sck <= 1'b0;
      ws  <= 1'b0;
      sd  <= 1'b0;
      wait_half(half);
      sck <= 1'b1;
      wait_half(half);
      codec_starts++;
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
        int unsigned bit_index;
        bit_index = b % 32;
        slot_word = (b < 32) ? {left, 8'h00} : {right, 8'h00};
        sck <= 1'b0;
        ws  <= (b >= 31 && b < 63);
        sd  <= slot_word[31-bit_index];
        // Datapath reset in the right slot, between two left words
        if (words_sent == reset_word && b == 40) begin
          dp_rst_n <= 1'b0;
          repeat (16) @(posedge clk);
          dp_rst_n <= 1'b1;
          half_rest -= 16.0;
        end
        wait_half(half);
        sck <= 1'b1;
        if (b == 23) begin
          push_value[edge_index()+SyncDelay] = SampleW'($signed(left));
        end
        wait_half(half);
      end
      words_sent++;
      in_stream = 1'b1;
    end
  endtask

  task automatic stop_codec(input int unsigned slots);
    sck <= 1'b0;
    in_stream = 1'b0;
    half_rest = 0.0;
    repeat (slots * SlotCycles) @(posedge clk);
  endtask

  initial begin
    int unsigned seed;
    int fd;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fd = $fopen("kernel.txt", "r");
    if (fd == 0) $fatal(1, "kernel.txt missing, run gen.py first");
    for (int unsigned j = 0; j < KernelPoints; j++) begin
      int value;
      if ($fscanf(fd, "%d", value) != 1) $fatal(1, "kernel.txt unreadable at point %0d", j);
      kernel[j] = longint'(value);
      kernel[2*(KernelPoints-1)-j] = longint'(value);
    end
    $fclose(fd);

    rst_n = 1'b0;
    dp_rst_n = 1'b1;
    sck = 1'b0;
    ws = 1'b1;
    sd = 1'b0;
    errors = 0;
    checks = 0;
    reads = 0;
    nonzero_reads = 0;
    words_pushed = 0;
    starts = 0;
    codec_starts = 0;
    repeats = 0;
    drops = 0;
    push_on_read = 0;
    push_before_read = 0;
    saturated = 0;
    words_sent = 0;
    half_rest = 0.0;
    in_stream = 1'b0;
    reset_word = 0;
    model_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Idle codec, then one slow by exactly one cycle a frame, which walks the
    // last edge of a word across the read cycle
    repeat (5 * SlotCycles) @(posedge clk);
    wait (int'(tick.slot_phase) == CodecStartPhase);
    send_frames(170, NominalHalf * (1.0 + 1.0 / 2560.0));

    // 300 ppm fast and slow
    send_frames(100, NominalHalf * (1.0 - 300e-6));
    send_frames(100, NominalHalf * (1.0 + 300e-6));

    // Twice the rate drops, half the rate repeats
    send_frames(60, NominalHalf / 2.0);
    send_frames(40, NominalHalf);
    send_frames(40, NominalHalf * 2.0);
    send_frames(40, NominalHalf);

    // Codec stops and returns
    stop_codec(6);
    send_frames(80, NominalHalf * (1.0 + 200e-6));

    // Datapath reset while the codec runs on
    reset_word = words_sent + 10;
    send_frames(90, NominalHalf * (1.0 - 200e-6));
    stop_codec(4);

    if (expected_slips.size() != 0) begin
      errors++;
      $error("%0d slips never reached the event port", expected_slips.size());
    end
    if (drops == 0 || repeats == 0 || push_on_read == 0 || push_before_read == 0 || starts < 3
        || saturated == 0 || nonzero_reads < 400) begin
      errors++;
      $error(
          "cases not reached: %0d drops, %0d repeats, %0d pushes in a read cycle, %0d just before, %0d starts, %0d saturated, %0d nonzero reads",
          drops, repeats, push_on_read, push_before_read, starts, saturated, nonzero_reads);
    end
    $display(
        "%0d words, %0d reads (%0d nonzero), %0d drops, %0d repeats, %0d starts of %0d codec starts",
        words_pushed, reads, nonzero_reads, drops, repeats, starts, codec_starts);
    $display("%0d pushes in a read cycle, %0d in the cycle before, %0d saturated outputs",
             push_on_read, push_before_read, saturated);
    if (errors == 0 && checks > 1000) begin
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
