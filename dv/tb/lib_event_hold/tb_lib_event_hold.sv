// Event place against its own model under random raises, takes and resets

module tb_lib_event_hold;

  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned TrafficCycles = 20000;
  localparam int unsigned ArgW = 8;
  localparam int unsigned CountW = 3;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic        rst_n;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycles = 0;
  int unsigned kept_total = 0;
  int unsigned lost_total = 0;
  int unsigned taken_total = 0;
  int unsigned raise_percent;
  int unsigned take_percent;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  logic [CountW-1:0] raise_count;
  logic [  ArgW-1:0] arg;
  logic              take;
  logic              held;
  logic [  ArgW-1:0] held_arg;
  logic [CountW-1:0] lost;

  blw_event_hold #(
      .ArgW  (ArgW),
      .CountW(CountW)
  ) u_hold (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .raise_count_i(raise_count),
      .arg_i        (arg),
      .take_i       (take),
      .held_o       (held),
      .arg_o        (held_arg),
      .lost_o       (lost)
  );

  // Model: the first event into an empty place stays until it is taken
  bit              model_held;
  logic [ArgW-1:0] model_arg;

  // Stimulus: up to three events in a cycle, takes only of a held event
  always @(negedge clk) begin
    arg = ArgW'($urandom);
    raise_count = '0;
    if ($urandom_range(99) < raise_percent) begin
      raise_count = ($urandom_range(9) == 0) ? CountW'($urandom_range(3, 2)) : CountW'(1);
    end
    take = model_held && ($urandom_range(99) < take_percent);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned want_lost;
      bit kept;
      checks++;
      if (held !== model_held || (model_held && held_arg !== model_arg)) begin
        errors++;
        $error("held %b arg %h, model %b %h", held, held_arg, model_held, model_arg);
      end
      kept = (raise_count != 0) && (!model_held || take);
      want_lost = int'(raise_count) - int'(kept);
      if (int'(lost) != want_lost) begin
        errors++;
        $error("lost %0d, expected %0d for %0d events", lost, want_lost, raise_count);
      end
      kept_total += int'(kept);
      lost_total += want_lost;
      taken_total += int'(take);
      if (kept) begin
        model_held = 1'b1;
        model_arg  = arg;
      end else if (take) begin
        model_held = 1'b0;
      end
    end else begin
      model_held = 1'b0;
    end
  end

  initial begin
    rst_n = 1'b0;
    raise_percent = 30;
    take_percent = 50;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Sparse events, bursts against a slow taker, and a reset in the middle of traffic
    for (int phase = 0; phase < 8; phase++) begin
      case (phase % 4)
        0: begin
          raise_percent = 10;
          take_percent  = 90;
        end
        1: begin
          raise_percent = 90;
          take_percent  = 10;
        end
        2: begin
          raise_percent = 100;
          take_percent  = 100;
        end
        default: begin
          raise_percent = 40;
          take_percent  = 40;
        end
      endcase
      repeat (TrafficCycles / 8) @(posedge clk);
      if (phase == 4) begin
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    @(posedge clk);
    $display("event hold: %0d checks, %0d kept, %0d taken, %0d lost, %0d errors", checks,
             kept_total, taken_total, lost_total, errors);
    if (errors == 0 && checks > 0 && kept_total > 0 && lost_total > 0 && taken_total > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
