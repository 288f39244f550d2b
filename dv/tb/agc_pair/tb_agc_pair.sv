// AGC pairing testbench: two sides exchange frames with losses, against a model

module tb_agc_pair;
  import blw_pkg::*;
  import blw_bin_pkg::*;

  localparam int Sides = 2;
  localparam int SlotLength = 48;
  localparam int FramePhase = 8;
  localparam int OwnPhase = 20;
  localparam int ArrivePhase = 30;
  localparam int ArriveSlots = 2;
  localparam int EnablePhase = 4;
  localparam int CheckPhase = 2;
  localparam int NumSlots = 6000;
  localparam int K = BinAgcPairDelay;
  localparam int CodeTop = (1 << BinAttenW) - 1;
  localparam int AttenTop = AgcAttenMax;
  localparam longint MaxCycles = longint'(NumSlots + 20) * SlotLength;

  typedef struct {
    int code;
    bit linked;
  } frame_t;

  logic                    clk;
  logic                    rst_n;

  logic                    enable       [Sides];
  logic                    slot_tick;
  logic [   BinIndexW-1:0] shared_low;
  logic                    own_valid;
  logic [   AgcAttenW-1:0] own_atten    [Sides];
  logic [   BinAttenW-1:0] own_code     [Sides];
  logic                    frame_start  [Sides];
  logic [BinCountLowW-1:0] frame_count;
  logic                    frame_linked [Sides];
  logic                    remote_valid [Sides];
  logic                    remote_linked[Sides];
  logic [BinCountLowW-1:0] remote_count;
  logic [   BinAttenW-1:0] remote_code  [Sides];
  logic [   BinIndexW-1:0] sample_index [Sides];
  logic                    link_active  [Sides];
  logic [   AgcAttenW-1:0] linked_atten [Sides];
  logic [   AgcAttenW-1:0] remote_atten [Sides];

  for (genvar x = 0; x < Sides; x++) begin : g_side
    blw_bin_agc_pair u_dut (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .enable_i       (enable[x]),
        .slot_tick_i    (slot_tick),
        .shared_low_i   (shared_low),
        .own_valid_i    (own_valid),
        .own_atten_i    (own_atten[x]),
        .own_code_o     (own_code[x]),
        .frame_start_i  (frame_start[x]),
        .frame_count_i  (frame_count),
        .frame_linked_i (frame_linked[x]),
        .remote_valid_i (remote_valid[x]),
        .remote_linked_i(remote_linked[x]),
        .remote_count_i (remote_count),
        .remote_code_i  (remote_code[x]),
        .sample_index_o (sample_index[x]),
        .link_active_o  (link_active[x]),
        .linked_atten_o (linked_atten[x]),
        .remote_atten_o (remote_atten[x])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Link code, written again from the specification
  function automatic int encode(int atten);
    int code;
    code = (atten + 63) / 64;
    return code > CodeTop ? CodeTop : code;
  endfunction

  function automatic int decode(int code);
    return code == CodeTop ? AttenTop : code * 64;
  endfunction

  function automatic int larger(int first, int second);
    return first > second ? first : second;
  endfunction

  // Model state
  int     atten_of        [Sides] [int];
  frame_t sent            [Sides] [int];
  bit     own_usable      [Sides] [int];
  bit     received        [Sides] [int];
  frame_t far_previous    [Sides];
  bit     model_pair      [Sides];
  int     model_value     [Sides];
  bit     decided         [Sides];
  bit     repeated        [Sides];
  frame_t far_used        [Sides];
  bit     linked_now      [Sides];

  int     errors;
  int     pairs;
  int     equal_checks;
  int     bound_checks;
  int     bound_worst;
  int     state_hidden;
  int     starts_together;
  int     repeats;
  bit     paired_before   [Sides];

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $display("ERROR: %s", text);
  endfunction

  // Decision of one side at the tick that starts slot j
  function automatic void model_tick(int x, int j);
    int c;
    frame_t own;
    frame_t far;
    c = j - (K - 1);
    decided[x] = own_usable[x].exists(c);
    model_pair[x] = 0;
    repeated[x] = 0;
    if (!decided[x]) return;
    own = sent[x][c];
    if (received[x].exists(c)) begin
      far = sent[1-x][c];
    end else begin
      far = far_previous[x];
      repeated[x] = 1;
      repeats++;
    end
    far_previous[x] = far;
    far_used[x] = far;
    model_pair[x] = own.linked && far.linked;
    model_value[x] = decode(larger(own.code, far.code));
  endfunction

  // The two sides against each other, as the specification promises
  function automatic void compare_sides(int j);
    int c;
    int lost_side;
    int difference;
    int allowed;
    c = j - (K - 1);
    if (!decided[0] || !decided[1]) return;
    if (!repeated[0] && !repeated[1]) begin
      equal_checks++;
      if (model_pair[0] != model_pair[1]) begin
        fail($sformatf("sample %0d paired on one side only with every frame good", j));
      end
      if (model_pair[0] && model_pair[1] && model_value[0] != model_value[1]) begin
        fail(
            $sformatf(
            "sample %0d linked %0d and %0d with every frame good", j, model_value[0], model_value[1]
            ));
      end
    end else if (repeated[0] != repeated[1]) begin
      lost_side = repeated[0] ? 0 : 1;
      if (far_used[lost_side].linked != sent[1-lost_side][c].linked) begin
        state_hidden++;
      end else begin
        bound_checks++;
        if (model_pair[0] != model_pair[1]) begin
          fail($sformatf("sample %0d paired on one side only after a lost frame", j));
        end else if (model_pair[0]) begin
          difference = model_value[0] - model_value[1];
          if (difference < 0) difference = -difference;
          allowed = decode(far_used[lost_side].code) - decode(sent[1-lost_side][c].code);
          if (allowed < 0) allowed = -allowed;
          if (difference > bound_worst) bound_worst = difference;
          if (difference > allowed) begin
            fail($sformatf(
                 "sample %0d differs by %0d after a lost frame, bound %0d", j, difference, allowed
                 ));
          end
        end
      end
    end
  endfunction

  // The design against the model, a few cycles after the tick
  function automatic void check_side(int x, int j);
    if (sample_index[x] !== BinIndexW'(j)) begin
      fail($sformatf("side %0d sample index %0d in slot %0d", x, sample_index[x], j));
    end
    if (link_active[x] !== model_pair[x]) begin
      fail($sformatf("side %0d slot %0d: pairing %b, model %b", x, j, link_active[x], model_pair[x]
           ));
    end else if (model_pair[x]) begin
      pairs++;
      if (linked_atten[x] !== AgcAttenW'(model_value[x])) begin
        fail($sformatf(
             "side %0d slot %0d: linked %0d, model %0d", x, j, linked_atten[x], model_value[x]));
      end
    end
  endfunction

  // Stimulus
  function automatic int next_atten(int atten);
    int value;
    if ($urandom_range(60, 0) == 0) return $urandom_range(AttenTop, 0);
    if ($urandom_range(80, 0) == 0) return AttenTop;
    value = atten + $signed($urandom_range(6000, 0)) - 3000;
    if (value < 0) value = 0;
    if (value > AttenTop) value = AttenTop;
    return value;
  endfunction

  function automatic bit disabled_in(int x, int s);
    if (x == 0) return s >= 1500 && s < 1530;
    return s >= 2600 && s < 2612;
  endfunction

  // After a side is enabled again, the far frames of the two counts before its first own
  // frame arrive but are never read. Losing the frame sixteen counts later, with both
  // sides linked, shows whether that old entry is retired in time.
  function automatic bit forced_drop(int x, int c);
    if (x == 0) return c == 1528 + 16 || c == 1529 + 16;
    return c == 2610 + 16 || c == 2611 + 16;
  endfunction

  function automatic bit forced_link(int s);
    return (s >= 1534 && s < 1560) || (s >= 2616 && s < 2640);
  endfunction

  initial begin
    int drop_run[Sides];
    rst_n = 1'b0;
    slot_tick = 1'b0;
    own_valid = 1'b0;
    shared_low = '0;
    frame_count = '0;
    remote_count = '0;
    errors = 0;
    pairs = 0;
    equal_checks = 0;
    bound_checks = 0;
    bound_worst = 0;
    state_hidden = 0;
    starts_together = 0;
    repeats = 0;
    for (int x = 0; x < Sides; x++) begin
      enable[x] = 1'b1;
      own_atten[x] = '0;
      frame_start[x] = 1'b0;
      frame_linked[x] = 1'b0;
      remote_valid[x] = 1'b0;
      remote_linked[x] = 1'b0;
      remote_code[x] = '0;
      far_previous[x] = '{code: 0, linked: 0};
      atten_of[x][0] = 0;
      linked_now[x] = 0;
      paired_before[x] = 0;
      drop_run[x] = 0;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int s = 1; s <= NumSlots; s++) begin
      for (int phase = 0; phase < SlotLength; phase++) begin
        slot_tick <= phase == 0;
        own_valid <= phase == OwnPhase;
        for (int x = 0; x < Sides; x++) begin
          frame_start[x]  <= 1'b0;
          remote_valid[x] <= 1'b0;
        end

        if (phase == 0) begin
          shared_low <= BinIndexW'(s - 1);
          for (int x = 0; x < Sides; x++) model_tick(x, s);
          compare_sides(s);
        end

        if (phase == CheckPhase) begin
          for (int x = 0; x < Sides; x++) check_side(x, s);
          if (model_pair[0] && model_pair[1] && !paired_before[0] && !paired_before[1]) begin
            starts_together++;
          end
          for (int x = 0; x < Sides; x++) paired_before[x] = model_pair[x];
        end

        // A disabled side forgets every frame it had
        if (phase == EnablePhase) begin
          for (int x = 0; x < Sides; x++) begin
            enable[x] <= !disabled_in(x, s);
            if (disabled_in(x, s)) begin
              own_usable[x].delete();
              received[x].delete();
              far_previous[x] = '{code: 0, linked: 0};
            end
          end
        end

        // Linking starts and stops on each side at its own slots
        if (phase == FramePhase) begin
          frame_count <= BinCountLowW'(s);
          for (int x = 0; x < Sides; x++) begin
            if ($urandom_range(45, 0) == 0) linked_now[x] = !linked_now[x];
            if (forced_link(s)) linked_now[x] = 1;
            if (!disabled_in(x, s)) begin
              frame_start[x]  <= 1'b1;
              frame_linked[x] <= linked_now[x];
              sent[x][s] = '{code: encode(atten_of[x][s-1]), linked: linked_now[x]};
              own_usable[x][s] = 1;
            end
          end
        end

        if (phase == OwnPhase) begin
          for (int x = 0; x < Sides; x++) begin
            atten_of[x][s] = next_atten(atten_of[x][s-1]);
            own_atten[x] <= AgcAttenW'(atten_of[x][s]);
          end
        end

        // Far frames, with single losses and short runs of them
        if (phase == ArrivePhase) begin
          remote_count <= BinCountLowW'(s - ArriveSlots);
          for (int x = 0; x < Sides; x++) begin
            int c;
            c = s - ArriveSlots;
            if (drop_run[x] == 0 && !forced_link(s) && $urandom_range(99, 0) < 6) begin
              drop_run[x] = $urandom_range(6, 0) == 0 ? 3 : 1;
            end
            if (sent[1-x].exists(c) && !disabled_in(1 - x, c) && !disabled_in(x, s)) begin
              if (drop_run[x] > 0 || forced_drop(x, c)) begin
                if (drop_run[x] > 0) drop_run[x]--;
              end else begin
                remote_valid[x]  <= 1'b1;
                remote_linked[x] <= sent[1-x][c].linked;
                remote_code[x]   <= BinAttenW'(sent[1-x][c].code);
                received[x][c] = 1;
              end
            end
          end
        end

        @(posedge clk);
      end
    end

    $display("pairs %0d, samples compared with good frames %0d, after one lost frame %0d", pairs,
             equal_checks, bound_checks);
    $display("largest difference after a lost frame %0d, lost frames with another state %0d",
             bound_worst, state_hidden);
    $display("far values repeated %0d, pairings started on both sides together %0d", repeats,
             starts_together);
    if (pairs < 1000 || equal_checks < 1000 || bound_checks < 50 || starts_together < 20 ||
        bound_worst == 0) begin
      fail("the run did not reach the cases it is meant to cover");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

endmodule
