module blw_event_log_formal
  import blw_pkg::*;
#(
    parameter int unsigned NumSources = 3,
    parameter int unsigned Depth = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic   [TimestampW-1:0] timestamp_i,
    input logic   [NumSources-1:0] src_valid_i,
    input event_t                  src_evt_i  [NumSources],
    input logic   [           2:0] lost_i,
    input logic                    pop_i,
    input logic                    track_i
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned FaultReserve = 4;
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);
  localparam logic [CountW-1:0] PlainLimit = CountW'(Depth - FaultReserve);

  logic        [NumSources-1:0] src_ready;
  logic                         empty;
  logic        [    CountW-1:0] level;
  logic        [          15:0] dropped;
  logic        [TimestampW-1:0] head_time;
  event_t                       head_evt;
  logic                         taken;
  event_code_e                  taken_code;

  blw_event_log #(
      .NumSources(NumSources),
      .Depth     (Depth),
      .LostW     (3)
  ) u_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .timestamp_i (timestamp_i),
      .src_valid_i (src_valid_i),
      .src_evt_i   (src_evt_i),
      .src_ready_o (src_ready),
      .lost_i      (lost_i),
      .pop_i       (pop_i),
      .empty_o     (empty),
      .level_o     (level),
      .dropped_o   (dropped),
      .head_time_o (head_time),
      .head_evt_o  (head_evt),
      .taken_o     (taken),
      .taken_code_o(taken_code)
  );

  function automatic logic is_fault(input logic [7:0] code);
    return code >= 8'h80 && code <= 8'h88;
  endfunction

  // Start in reset
  logic started_q = 1'b0;
  logic live_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    live_q    <= rst_ni;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Sources hold an event until it is taken
  logic   [NumSources-1:0] waiting_q;
  event_t                  held_q    [NumSources];

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSources; s++) begin
      waiting_q[s] <= rst_ni && src_valid_i[s] && !src_ready[s];
      held_q[s]    <= src_evt_i[s];
    end
  end

  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      if (rst_ni && waiting_q[s]) begin
        assume (src_valid_i[s] && src_evt_i[s] == held_q[s]);
      end
    end
  end

  // Arbitration model: faults first unless a fault was taken in the last cycle and
  // another event waits, and each class walks round from the source after its last grant
  logic   [NumSources-1:0] fault_valid;
  logic   [NumSources-1:0] other_valid;
  logic   [NumSources-1:0] class_valid;
  logic   [NumSources-1:0] model_grant;
  event_t                  model_evt;
  logic                    model_fault;
  logic                    model_taken;
  logic                    model_fault_last_q;
  logic   [           1:0] model_fault_turn_q;
  logic   [           1:0] model_other_turn_q;
  logic   [           1:0] model_turn;
  logic   [           1:0] model_index;

  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      fault_valid[s] = src_valid_i[s] && is_fault(src_evt_i[s].code);
      other_valid[s] = src_valid_i[s] && !is_fault(src_evt_i[s].code);
    end
    model_fault = fault_valid != '0 && !(model_fault_last_q && other_valid != '0);
    class_valid = model_fault ? fault_valid : other_valid;
    model_turn  = model_fault ? model_fault_turn_q : model_other_turn_q;
    model_grant = '0;
    model_evt   = '0;
    model_index = '0;
    for (int k = 0; k < NumSources; k++) begin
      logic [1:0] s;
      s = 2'((int'(model_turn) + k) % NumSources);
      if (model_grant == '0 && class_valid[s]) begin
        model_grant[s] = 1'b1;
        model_evt      = src_evt_i[s];
        model_index    = s;
      end
    end
    model_taken = src_valid_i != '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_fault_last_q <= 1'b0;
      model_fault_turn_q <= '0;
      model_other_turn_q <= '0;
    end else begin
      model_fault_last_q <= model_taken && model_fault;
      if (model_taken && model_fault) begin
        model_fault_turn_q <= 2'((int'(model_index) + 1) % NumSources);
      end
      if (model_taken && !model_fault) begin
        model_other_turn_q <= 2'((int'(model_index) + 1) % NumSources);
      end
    end
  end

  // Log model, with the last FaultReserve entries for fault records only
  logic [CountW-1:0] model_count_q;
  logic [      15:0] model_dropped_q;
  logic [      16:0] model_dropped_sum;
  logic              model_pop;
  logic              model_push;

  assign model_pop = pop_i && (model_count_q != '0);
  assign model_push = model_taken && (model_fault ? model_count_q < FullCount :
      model_count_q < PlainLimit);

  assign model_dropped_sum = {1'b0, model_dropped_q} + 17'(lost_i) +
      17'(model_taken && !model_push);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_count_q   <= '0;
      model_dropped_q <= '0;
    end else begin
      model_count_q <= model_count_q + CountW'(model_push) - CountW'(model_pop);
      model_dropped_q <= model_dropped_sum[16] ? 16'hFFFF : model_dropped_sum[15:0];
    end
  end

  // Last cycle, for the step properties
  logic              taken_q;
  logic              fault_q;
  logic [CountW-1:0] level_q;
  logic              pop_q;
  logic [      15:0] dropped_q;
  logic [       2:0] lost_q;

  always_ff @(posedge clk_i) begin
    taken_q   <= taken;
    fault_q   <= is_fault(taken_code);
    level_q   <= level;
    pop_q     <= pop_i && !empty;
    dropped_q <= dropped;
    lost_q    <= lost_i;
  end

  logic stored;
  logic drop_counted;

  assign stored = level == level_q + CountW'(1) - CountW'(pop_q);
  assign drop_counted = {1'b0, dropped} == {1'b0, dropped_q} + 17'(lost_q) + 17'd1 ||
      {1'b0, dropped_q} + 17'(lost_q) + 17'd1 > 17'hFFFF;

  // Tracked record and the records ahead of it
  logic                    tracking_q;
  logic                    done_q;
  logic   [TimestampW-1:0] time_q;
  event_t                  evt_q;
  logic   [    CountW-1:0] ahead_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      done_q     <= 1'b0;
      time_q     <= '0;
      evt_q      <= '0;
      ahead_q    <= '0;
    end else if (track_i && model_push && !tracking_q && !done_q) begin
      tracking_q <= 1'b1;
      time_q     <= timestamp_i;
      evt_q      <= model_evt;
      ahead_q    <= model_count_q - CountW'(model_pop);
    end else if (tracking_q && model_pop) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
        done_q     <= 1'b1;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Invariants on the log's own state, so that induction starts from reachable states
  logic [PtrW-1:0] tracked_slot;

  assign tracked_slot = u_log.read_ptr_q + ahead_q[PtrW-1:0];

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      pointers_a : assert (u_log.write_ptr_q == u_log.read_ptr_q + u_log.count_q[PtrW-1:0]);
      served_a : assert (u_log.fault_served_q == model_fault_last_q);
      fault_turn_a :
      assert (int'(model_fault_turn_q) == (int'(u_log.last_fault_source_q) + 1) % NumSources);
      other_turn_a :
      assert (int'(model_other_turn_q) == (int'(u_log.last_other_source_q) + 1) % NumSources);
      source_range_a :
      assert (int'(u_log.last_fault_source_q) < NumSources &&
          int'(u_log.last_other_source_q) < NumSources);
      tracked_slot_a :
      assert (!tracking_q || u_log.u_ram.g_flops.mem_q[tracked_slot] == {time_q, evt_q});
      head_record_a :
      assert (u_log.count_q == '0 ||
          u_log.head_record == u_log.u_ram.g_flops.mem_q[u_log.read_ptr_q]);
    end
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      grant_a : assert (src_ready == model_grant);
      taken_a : assert (taken == model_taken && (!taken || taken_code == model_evt.code));
      level_a : assert (level == model_count_q);
      empty_a : assert (empty == (level == '0));
      dropped_a : assert (dropped == model_dropped_q);
      in_log_a : assert (!tracking_q || ahead_q < level);
      head_a :
      assert (!(tracking_q && ahead_q == '0) || (head_time == time_q && head_evt == evt_q));
    end
    if (rst_ni && live_q) begin
      fault_kept_a : assert (!(taken_q && fault_q && level_q < FullCount) || stored);
      plain_reserve_a : assert (!(taken_q && !fault_q && level_q >= PlainLimit) || !stored);
      no_silent_loss_a : assert (!taken_q || stored || drop_counted);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      tracked_out_c : cover (done_q);
      reserve_used_c : cover (level == FullCount && head_evt.code == EvPulseDropped);
    end
  end

endmodule
