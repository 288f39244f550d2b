// Slot length, held and skipped phases and the bit-to-frame delay of the timebase

module blw_slot_bound_formal_chk
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         stimulating_i,
    input logic                         slot_tick_i,
    input logic        [SlotPhaseW-1:0] slot_phase_i,
    input bin_adjust_e                  adjust_i,
    input logic        [  BinStepW-1:0] adjust_cycles_i
);

  localparam int unsigned CountW = 13;
  localparam logic [SlotPhaseW-1:0] LastPhase = SlotPhaseW'(SlotCycles - 1);

  // Phase steps
  logic [SlotPhaseW-1:0] last_phase_q;
  logic                  last_valid_q;
  logic                  last_stimulating_q;
  logic                  repeated;
  logic                  advanced;
  logic                  skipped;
  logic                  held_phase;

  always_ff @(posedge clk_i) begin
    last_phase_q       <= slot_phase_i;
    last_valid_q       <= rst_ni;
    last_stimulating_q <= stimulating_i;
  end

  assign repeated = last_valid_q && slot_phase_i == last_phase_q;
  assign advanced = !last_valid_q || slot_phase_i == last_phase_q + 1'b1
      || (last_phase_q == LastPhase && slot_phase_i == '0);
  assign skipped = last_valid_q && slot_phase_i == last_phase_q + SlotPhaseW'(2);
  assign held_phase = slot_phase_i == BinExtendPhase0 || slot_phase_i == BinExtendPhase1
      || slot_phase_i == BinExtendPhase2;

  // Slot record
  logic        [  CountW-1:0] cycles_q;
  bin_adjust_e                request_q;
  logic        [BinStepW-1:0] request_cycles_q;
  logic                       tick_stimulating_q;
  logic        [  CountW-1:0] step_held_q;
  logic        [         1:0] extend_held_q;
  logic                       skip_seen_q;
  logic                       step_cut_q;
  logic                       seen_slot_q;
  logic        [  CountW-1:0] step_request;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycles_q           <= '0;
      request_q          <= AdjNone;
      request_cycles_q   <= '0;
      tick_stimulating_q <= 1'b0;
      step_held_q        <= '0;
      extend_held_q      <= '0;
      skip_seen_q        <= 1'b0;
      step_cut_q         <= 1'b0;
      seen_slot_q        <= 1'b0;
    end else if (slot_tick_i) begin
      cycles_q           <= CountW'(1);
      request_q          <= adjust_i;
      request_cycles_q   <= adjust_cycles_i;
      tick_stimulating_q <= stimulating_i;
      step_held_q        <= '0;
      extend_held_q      <= '0;
      skip_seen_q        <= 1'b0;
      step_cut_q         <= 1'b0;
      seen_slot_q        <= 1'b1;
    end else begin
      cycles_q <= cycles_q + 1'b1;
      if (repeated && slot_phase_i == LastPhase) begin
        step_held_q <= step_held_q + 1'b1;
      end
      if (repeated && slot_phase_i != LastPhase) begin
        extend_held_q <= extend_held_q + 1'b1;
      end
      if (skipped) begin
        skip_seen_q <= 1'b1;
      end
      if (slot_phase_i == LastPhase && stimulating_i) begin
        step_cut_q <= 1'b1;
      end
    end
  end

  assign step_request = (request_q == AdjStep && !tick_stimulating_q) ?
      CountW'(request_cycles_q) : '0;

  // Slot length
  slot_length_min_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_tick_i && seen_slot_q |-> cycles_q >= CountW'(SlotCyclesMin))
  else $error("%m: slot of %0d cycles", cycles_q);

  slot_length_stimulating_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_tick_i && seen_slot_q && tick_stimulating_q |-> cycles_q <= CountW'(SlotCyclesMax))
  else $error("%m: stimulating slot of %0d cycles", cycles_q);

  slot_length_plain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_tick_i && seen_slot_q && request_q == AdjNone |-> cycles_q == CountW'(SlotCycles))
  else $error("%m: slot with no request lasted %0d cycles", cycles_q);

  slot_length_sum_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_tick_i && seen_slot_q |-> cycles_q == CountW'(SlotCycles) + CountW'(extend_held_q)
      + step_held_q - CountW'(skip_seen_q))
  else $error("%m: slot length differs from its held and skipped phases");

  slot_extend_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_tick_i && seen_slot_q |->
      extend_held_q == ((request_q == AdjExtend) ? request_cycles_q[1:0] : 2'd0))
  else $error("%m: %0d extra cycles for the request", extend_held_q);

  slot_shorten_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_tick_i && seen_slot_q |-> skip_seen_q == (request_q == AdjShorten))
  else $error("%m: skipped phase does not match the request");

  slot_step_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_tick_i && seen_slot_q |-> step_held_q <= step_request)
  else $error("%m: step held %0d cycles for a request of %0d", step_held_q, step_request);

  slot_step_whole_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_tick_i && seen_slot_q && !step_cut_q |-> step_held_q == step_request)
  else $error("%m: step held %0d cycles for a request of %0d", step_held_q, step_request);

  // Slot phase
  slot_phase_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advanced || (repeated && (held_phase || slot_phase_i == LastPhase))
      || (skipped && slot_phase_i == BinShortenPhase + 1'b1))
  else $error("%m: phase %0d after %0d", slot_phase_i, last_phase_q);

  slot_extend_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      repeated && slot_phase_i != LastPhase |=> !repeated)
  else $error("%m: phase %0d held twice", slot_phase_i);

  slot_extend_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      repeated && slot_phase_i != LastPhase |-> request_q == AdjExtend)
  else $error("%m: phase %0d held without a pull-in or tracking request", slot_phase_i);

  slot_step_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      repeated && slot_phase_i == LastPhase |-> request_q == AdjStep && !last_stimulating_q)
  else $error("%m: last phase held without a step or while stimulating");

  slot_skip_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skipped |-> request_q == AdjShorten)
  else $error("%m: phase skipped without a shorten request");

  // Last PDM bit to frame start
  logic [CountW-1:0] delay_q;
  logic [CountW-1:0] delay_held_q;
  logic              delay_run_q;
  logic              delay_stimulating_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      delay_q             <= '0;
      delay_held_q        <= '0;
      delay_run_q         <= 1'b0;
      delay_stimulating_q <= 1'b0;
    end else if (slot_phase_i == SlotPhaseW'(LastBitPhase)) begin
      delay_q             <= CountW'(1);
      delay_held_q        <= '0;
      delay_run_q         <= 1'b1;
      delay_stimulating_q <= tick_stimulating_q;
    end else if (delay_run_q) begin
      delay_q <= delay_q + 1'b1;
      if (repeated) begin
        delay_held_q <= delay_held_q + 1'b1;
      end
      if (slot_phase_i == SlotPhaseW'(FrameStartPhase)) begin
        delay_run_q <= 1'b0;
      end
    end
  end

  slot_delay_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      delay_run_q && slot_phase_i == SlotPhaseW'(FrameStartPhase) |->
      delay_q == CountW'(BitToFrameCycles) + delay_held_q)
  else $error("%m: %0d cycles from the last bit to the frame start", delay_q);

  slot_delay_stimulating_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      delay_run_q && delay_stimulating_q && slot_phase_i == SlotPhaseW'(FrameStartPhase) |->
      delay_q == CountW'(BitToFrameCycles))
  else $error("%m: %0d cycles from the last bit to the frame start", delay_q);

endmodule

bind blw_timebase blw_slot_bound_formal_chk u_slot_bound_formal_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .stimulating_i  (stimulating_i),
    .slot_tick_i    (tick.slot_tick),
    .slot_phase_i   (tick.slot_phase),
    .adjust_i       (bin.adjust),
    .adjust_cycles_i(bin.adjust_cycles)
);
