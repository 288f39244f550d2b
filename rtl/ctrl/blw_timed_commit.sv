// Timed commit: a passing map swaps only at the first compute tick at or after slot S.
// ARM and S are taken when the commit starts its check. At the verdict we reject S
// when the shared count is not valid or S lies too far off, accept it as late when S
// has just passed, and otherwise hold the swap until the shared count reaches S. A
// count jump or a lost count makes a waiting swap late, and the host can cancel it.

module blw_timed_commit
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        commit_start_i,
    input  logic                        arm_i,
    input  logic        [BinCountW-1:0] slot_i,
    input  logic                        check_done_i,
    input  logic                        check_accepted_i,
    input  logic                        electric_accepted_i,
    input  logic                        count_valid_i,
    input  logic        [BinCountW-1:0] shared_count_i,
    input  logic                        count_jump_i,
    input  logic                        compute_switch_i,
    input  logic                        cancel_i,
    output logic                        slot_reject_o,
    output logic        [          7:0] reject_index_o,
    output logic                        swap_allow_o,
    output logic                        cancel_o,
    output logic                        pending_o,
    output logic                        late_o,
    output logic                        cancelled_o,
    output logic                        done_o,
    output logic                        late_event_o,
    output timed_late_e                 late_reason_o,
    output logic                        cancel_event_o
);

  logic                 timed_q;
  logic [BinCountW-1:0] slot_q;
  logic                 pending_q;
  logic                 late_q;
  logic                 cancelled_q;
  logic                 count_valid_q;

  // Verdict on S, C being the shared count in the verdict cycle
  logic [BinCountW-1:0] ahead;
  logic                 in_window;
  logic                 just_passed;
  logic                 slot_ok;
  logic                 accept_timed;
  logic                 accept_late;

  assign ahead          = slot_q - shared_count_i;
  assign in_window      = (ahead < BinCountW'(TimedCommitWindow));
  assign just_passed    = (ahead >= BinCountW'(-TimedCommitWindow));
  assign slot_ok        = count_valid_i && (in_window || just_passed);

  // The slot rule ranks above the acoustic rules, so it is judged without them
  assign slot_reject_o  = timed_q && check_done_i && electric_accepted_i && !slot_ok;
  assign reject_index_o = count_valid_i ? 8'd0 : 8'd1;
  assign accept_timed   = timed_q && check_done_i && check_accepted_i && slot_ok;
  assign accept_late    = accept_timed && just_passed;

  // S or later: the count has gone at most half the count range past S
  logic [BinCountW-1:0] since;
  logic                 reached;

  assign since = shared_count_i - slot_q;
  assign reached = !since[BinCountW-1];

  assign swap_allow_o = !pending_q || late_q || reached;

  // Late and cancelled swaps
  // The cancel loses against the compute tick that swaps, which has already taken the
  // banks.
  logic count_lost;
  logic jump_late;
  logic lost_late;
  logic cancel;

  assign count_lost = count_valid_q && !count_valid_i;
  assign jump_late  = pending_q && !late_q && count_jump_i;
  assign lost_late  = pending_q && !late_q && count_lost;
  assign cancel     = cancel_i && pending_q && !compute_switch_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      timed_q       <= 1'b0;
      slot_q        <= '0;
      pending_q     <= 1'b0;
      late_q        <= 1'b0;
      cancelled_q   <= 1'b0;
      count_valid_q <= 1'b0;
    end else begin
      count_valid_q <= count_valid_i;

      if (commit_start_i) begin
        timed_q <= arm_i;
        slot_q  <= slot_i;
      end

      if (accept_timed) begin
        pending_q   <= 1'b1;
        late_q      <= accept_late;
        cancelled_q <= 1'b0;
      end else if (pending_q && (compute_switch_i || cancel)) begin
        pending_q <= 1'b0;
      end

      if (jump_late || lost_late) begin
        late_q <= 1'b1;
      end

      if (cancel) begin
        cancelled_q <= 1'b1;
      end
    end
  end

  // Events, the verdict's late swap first
  always_comb begin
    late_event_o  = accept_late || jump_late || lost_late;
    late_reason_o = TimedLateAtCheck;
    if (!accept_late) begin
      late_reason_o = jump_late ? TimedLateJump : TimedLateInvalid;
    end
  end

  assign cancel_event_o = cancel;
  assign cancel_o       = cancel;
  assign done_o         = pending_q && (compute_switch_i || cancel);
  assign pending_o      = pending_q;
  assign late_o         = late_q;
  assign cancelled_o    = cancelled_q;

endmodule
