// Reserve, drop accounting, arbitration and order of the event log

module blw_event_log_formal_chk
  import blw_pkg::*;
#(
    parameter int unsigned NumSources = 16,
    parameter int unsigned Depth = 32,
    parameter int unsigned LostW = 7,
    parameter int unsigned PtrW = $clog2(Depth)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic        [TimestampW-1:0] timestamp_i,
    input logic        [NumSources-1:0] src_valid_i,
    input event_t                       src_evt_i   [NumSources],
    input logic        [NumSources-1:0] src_ready_o,
    input logic        [     LostW-1:0] lost_i,
    input logic                         pop_i,
    input logic                         empty_o,
    input logic        [        PtrW:0] level_o,
    input logic        [          15:0] dropped_o,
    input logic        [TimestampW-1:0] head_time_o,
    input event_t                       head_evt_o,
    input logic                         taken_o,
    input event_code_e                  taken_code_o
);

  localparam int unsigned FaultReserve = 4;
  localparam int unsigned CountW = PtrW + 1;

  typedef struct packed {
    logic [TimestampW-1:0] time_stamp;
    event_t                evt;
  } record_t;

  function automatic logic is_fault(input logic [7:0] code);
    return code inside {EvFaultRamDed, EvFaultMapCrc, EvFaultLoudness, EvFaultFramer,
                        EvFaultWatchdog, EvFaultAcMpo, EvFaultAcOverload, EvFaultAcRam,
                        EvFaultAcPath};
  endfunction

  // Arbitration model: the classes alternate while both wait, and each class walks
  // its sources round from the one after its last grant
  logic        [NumSources-1:0] fault_valid;
  logic        [NumSources-1:0] other_valid;
  logic        [NumSources-1:0] class_valid;
  logic        [NumSources-1:0] expected_grant;
  event_t                       expected_evt;
  logic                         expect_fault;
  logic                         fault_last_q;
  int unsigned                  fault_turn_q;
  int unsigned                  other_turn_q;
  int unsigned                  turn;

  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      fault_valid[s] = src_valid_i[s] && is_fault(src_evt_i[s].code);
      other_valid[s] = src_valid_i[s] && !is_fault(src_evt_i[s].code);
    end
    expect_fault = (fault_valid != '0) && !(fault_last_q && (other_valid != '0));
    class_valid = expect_fault ? fault_valid : other_valid;
    turn = expect_fault ? fault_turn_q : other_turn_q;
    expected_grant = '0;
    expected_evt = '0;
    for (int k = 0; k < NumSources; k++) begin
      int unsigned s;
      s = (turn + k) % NumSources;
      if (expected_grant == '0 && class_valid[s]) begin
        expected_grant[s] = 1'b1;
        expected_evt      = src_evt_i[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fault_last_q <= 1'b0;
      fault_turn_q <= 0;
      other_turn_q <= 0;
    end else begin
      fault_last_q <= expect_fault;
      for (int s = 0; s < NumSources; s++) begin
        if (expected_grant[s] && expect_fault) begin
          fault_turn_q <= (s + 1) % NumSources;
        end
        if (expected_grant[s] && !expect_fault) begin
          other_turn_q <= (s + 1) % NumSources;
        end
      end
    end
  end

  // Shadow log, oldest record at entry 0
  record_t              shadow_q       [Depth];
  logic    [CountW-1:0] shadow_count_q;
  logic                 shadow_pop;
  logic                 shadow_push;
  logic                 taken_fault;

  assign taken_fault = expect_fault;
  assign shadow_pop = pop_i && (shadow_count_q != '0);
  assign shadow_push = (src_valid_i != '0) && (taken_fault ?
      (int'(shadow_count_q) < Depth) : (int'(shadow_count_q) < Depth - FaultReserve));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_count_q <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (shadow_pop) begin
          shadow_q[i] <= (i + 1 < Depth) ? shadow_q[i+1] : shadow_q[i];
        end
      end
      if (shadow_push) begin
        shadow_q[int'(shadow_count_q)-int'(shadow_pop)] <= '{timestamp_i, expected_evt};
      end
      shadow_count_q <= shadow_count_q + CountW'(shadow_push) - CountW'(shadow_pop);
    end
  end

  // Whether the record taken in the last cycle went into the log
  logic              popped;
  logic [CountW-1:0] level_q;
  logic              popped_q;
  logic              stored;

  assign popped = pop_i && !empty_o;

  always_ff @(posedge clk_i) begin
    level_q  <= level_o;
    popped_q <= popped;
  end

  assign stored = level_o == level_q + CountW'(1) - CountW'(popped_q);

  log_grant_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) src_ready_o == expected_grant)
  else $error("%m: grant %b, expected %b", src_ready_o, expected_grant);

  log_fault_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_o && is_fault(
      taken_code_o
  ) && int'(level_o) < Depth |=> stored)
  else $error("%m: fault record not stored with room in the log");

  log_plain_reserve_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_o && !is_fault(
      taken_code_o
  ) && int'(level_o) >= Depth - FaultReserve |=> !stored)
  else $error("%m: plain record stored in a reserved entry");

  log_no_silent_loss_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_o |=> stored ||
      17'(dropped_o) == 17'($past(
      dropped_o
  )) + 17'($past(
      lost_i
  )) + 17'd1 || dropped_o == '1)
  else $error("%m: event neither stored nor counted as dropped");

  log_lost_counted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> 17'(dropped_o) == 17'($past(
      dropped_o
  )) + 17'($past(
      lost_i
  )) + 17'($past(
      taken_o
  ) && !stored) || dropped_o == '1)
  else $error("%m: events lost at their sources not counted");

  log_level_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_o == shadow_count_q)
  else $error("%m: level %0d, expected %0d", level_o, shadow_count_q);

  log_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !empty_o |-> head_time_o == shadow_q[0].time_stamp && head_evt_o == shadow_q[0].evt)
  else $error("%m: head record out of order");

endmodule

bind blw_event_log blw_event_log_formal_chk #(
    .NumSources(NumSources),
    .Depth     (Depth),
    .LostW     (LostW)
) u_blw_event_log_formal_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .timestamp_i (timestamp_i),
    .src_valid_i (src_valid_i),
    .src_evt_i   (src_evt_i),
    .src_ready_o (src_ready_o),
    .lost_i      (lost_i),
    .pop_i       (pop_i),
    .empty_o     (empty_o),
    .level_o     (level_o),
    .dropped_o   (dropped_o),
    .head_time_o (head_time_o),
    .head_evt_o  (head_evt_o),
    .taken_o     (taken_o),
    .taken_code_o(taken_code_o)
);
