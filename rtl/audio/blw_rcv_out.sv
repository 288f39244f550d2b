// Receiver output: interpolation by 128, the MPO comparator and the sigma-delta
// modulator that drives rcv_pdm_o, with rcv_en_o for the class-D driver. The comparator
// checks every interpolated sample against the map's MPO, and against the larger of
// the old and new MPO for ten slots after a change. Overloads of the modulator are
// counted per slot and become a fault when they repeat within the map's window. The
// overload count behind the event arguments runs on the block reset, like AC_COUNTS.

module blw_rcv_out
  import blw_pkg::*;
  import blw_rcv_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              blk_rst_ni,
           blw_tick_if.dst    tick,
           blw_map_if.unit    map,
           blw_sample_if.rx   rcv_sample,
           blw_ac_ctrl_if.rcv ac_ctrl,
           blw_event_if.src   events,
    output logic              rcv_pdm_o,
    output logic              rcv_en_o
);

  localparam int unsigned MpoHoldSlots = 10;
  localparam int unsigned HoldW = $clog2(MpoHoldSlots + 1);
  localparam int unsigned BoundW = SampleW;
  localparam int unsigned WindowW = 16;
  localparam int unsigned SinceW = WindowW + 1;
  localparam int unsigned CountW = 16;

  logic active;
  logic muted;

  logic rcv_en_q;

  logic [AcMpoW-1:0] mpo_q;
  logic [AcMpoW-1:0] held_mpo_q;
  logic [HoldW-1:0] hold_left_q;
  logic [AcMpoW-1:0] mpo_limit;
  logic [BoundW-1:0] bound;

  logic interp_valid;
  logic signed [SampleW-1:0] interp_data;
  logic check_q;
  logic [BoundW-1:0] magnitude_q;
  logic armed_q;
  logic excess;
  logic fault_mpo_q;
  logic [EventArgW-1:0] mpo_arg_q;

  logic modulator_bit;
  logic sdm_overload;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SampleW-1:0] modulator_input;
  /* verilator lint_on UNUSEDSIGNAL */
  logic overload_seen_q;
  logic overload_slot;
  logic [SinceW-1:0] since_q;
  logic since_valid_q;
  logic [SinceW-1:0] since_next;
  logic [WindowW-1:0] window;
  logic repeat_fault;
  logic [CountW-1:0] overload_count_q;
  logic overload_q;
  logic fault_overload_q;

  assign active = map.valid && map.fields.ac.enable;
  assign muted  = active && ac_ctrl.rcv_mute;

  // Driver enable
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !active) begin
      rcv_en_q <= 1'b0;
    end else if (tick.slot_tick) begin
      rcv_en_q <= !ac_ctrl.rcv_mute;
    end
  end

  // Interpolator and modulator
  blw_rcv_interp u_interp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (!active || muted),
      .slot_tick_i   (tick.slot_tick),
      .rise_en_i     (tick.pdm_rise_en),
      .sample_valid_i(rcv_sample.valid),
      .sample_i      (rcv_sample.data),
      .valid_o       (interp_valid),
      .data_o        (interp_data)
  );

  blw_rcv_sdm u_sdm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (!active),
      .mute_i        (muted),
      .rise_en_i     (tick.pdm_rise_en),
      .sample_valid_i(interp_valid),
      .sample_i      (interp_data),
      .input_o       (modulator_input),
      .bit_o         (modulator_bit),
      .overload_o    (sdm_overload)
  );

  // MPO through a swap
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !active) begin
      mpo_q       <= '0;
      held_mpo_q  <= '0;
      hold_left_q <= '0;
    end else if (map.fields.ac.mpo != mpo_q) begin
      mpo_q       <= map.fields.ac.mpo;
      held_mpo_q  <= mpo_limit;
      hold_left_q <= HoldW'(MpoHoldSlots);
    end else if (tick.slot_tick && hold_left_q != '0) begin
      hold_left_q <= hold_left_q - 1'b1;
    end
  end

  assign mpo_limit = (hold_left_q != '0 && held_mpo_q > mpo_q) ? held_mpo_q : mpo_q;
  assign bound = {1'b0, mpo_limit, AcMpoShift'(0)};

  // Comparator
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !active) begin
      check_q     <= 1'b0;
      magnitude_q <= '0;
    end else begin
      check_q <= interp_valid;
      if (interp_valid) begin
        magnitude_q <= interp_data[SampleW-1] ? BoundW'(-interp_data) : BoundW'(interp_data);
      end
    end
  end

  assign excess = check_q && armed_q && (magnitude_q > bound);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !active) begin
      armed_q     <= 1'b1;
      fault_mpo_q <= 1'b0;
      mpo_arg_q   <= '0;
    end else begin
      fault_mpo_q <= excess;
      if (excess) begin
        mpo_arg_q <= EventArgW'(magnitude_q);
      end
      if (tick.slot_tick) begin
        armed_q <= 1'b1;
      end else if (excess) begin
        armed_q <= 1'b0;
      end
    end
  end

  // Overloads per slot
  // An overload reported in the cycle of the slot tick still belongs to the slot that ends.
  assign overload_slot = tick.slot_tick && (overload_seen_q || sdm_overload);
  assign since_next = (since_q == '1) ? since_q : since_q + 1'b1;

  always_comb begin
    if (map.fields.ac.ovl_window == '0) begin
      window = WindowW'(1);
    end else begin
      window = map.fields.ac.ovl_window;
    end
  end

  assign repeat_fault = overload_slot && since_valid_q && (since_next <= SinceW'(window));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !active) begin
      overload_seen_q  <= 1'b0;
      since_q          <= '0;
      since_valid_q    <= 1'b0;
      overload_q       <= 1'b0;
      fault_overload_q <= 1'b0;
    end else begin
      overload_q       <= overload_slot;
      fault_overload_q <= repeat_fault;
      if (tick.slot_tick) begin
        overload_seen_q <= 1'b0;
        if (overload_slot) begin
          since_q       <= '0;
          since_valid_q <= 1'b1;
        end else begin
          since_q <= since_next;
        end
      end else if (sdm_overload) begin
        overload_seen_q <= 1'b1;
      end
    end
  end

  // Overload count for the event arguments
  // The count must equal AC_COUNTS.OVERLOADS, so it sits on the block reset and is kept
  // through a soft reset and while the path is off. It steps at exactly the edges that set
  // overload_q, so each AcOverload and FaultAcOverload carries the count including its own
  // overload, also one whose strobe falls in the first cycle of a soft reset.
  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      overload_count_q <= '0;
    end else if (rst_ni && active && overload_slot && overload_count_q != '1) begin
      overload_count_q <= overload_count_q + 1'b1;
    end
  end

  // Events
  // The three strobes are registers that the datapath reset clears, so in reset they can
  // be high in its first cycle only, with a cause found before it. They raise there, as
  // AC_FAULT and AC_COUNTS count them.
  logic event_free;
  logic mpo_pending;
  logic fault_overload_pending;
  logic overload_pending;
  logic mpo_move;
  logic fault_overload_move;
  logic overload_move;
  logic mpo_lost;
  logic fault_overload_lost;
  logic overload_lost;
  logic [EventArgW-1:0] mpo_event_arg;
  logic [EventArgW-1:0] fault_overload_arg;
  logic [EventArgW-1:0] overload_arg;
  logic event_valid_q;
  event_t event_q;

  assign event_free = !event_valid_q || events.ready;
  assign mpo_move = event_free && mpo_pending;
  assign fault_overload_move = event_free && !mpo_pending && fault_overload_pending;
  assign overload_move = event_free && !mpo_pending && !fault_overload_pending && overload_pending;

  blw_event_hold #(
      .ArgW  (EventArgW),
      .CountW(1)
  ) u_mpo_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(fault_mpo_q),
      .arg_i        (mpo_arg_q),
      .take_i       (mpo_move),
      .held_o       (mpo_pending),
      .arg_o        (mpo_event_arg),
      .lost_o       (mpo_lost)
  );

  blw_event_hold #(
      .ArgW  (EventArgW),
      .CountW(1)
  ) u_fault_overload_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(fault_overload_q),
      .arg_i        (EventArgW'(overload_count_q)),
      .take_i       (fault_overload_move),
      .held_o       (fault_overload_pending),
      .arg_o        (fault_overload_arg),
      .lost_o       (fault_overload_lost)
  );

  blw_event_hold #(
      .ArgW  (EventArgW),
      .CountW(1)
  ) u_overload_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(overload_q),
      .arg_i        (EventArgW'(overload_count_q)),
      .take_i       (overload_move),
      .held_o       (overload_pending),
      .arg_o        (overload_arg),
      .lost_o       (overload_lost)
  );

  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      event_valid_q <= 1'b0;
      event_q <= '{code: EvAcOverload, arg: '0};
    end else begin
      if (mpo_move) begin
        event_valid_q <= 1'b1;
        event_q <= '{code: EvFaultAcMpo, arg: mpo_event_arg};
      end else if (fault_overload_move) begin
        event_valid_q <= 1'b1;
        event_q <= '{code: EvFaultAcOverload, arg: fault_overload_arg};
      end else if (overload_move) begin
        event_valid_q <= 1'b1;
        event_q <= '{code: EvAcOverload, arg: overload_arg};
      end else if (event_free) begin
        event_valid_q <= 1'b0;
      end
    end
  end

  assign events.valid = event_valid_q;
  assign events.evt = event_q;
  assign events.lost  = EventLostW'(mpo_lost) + EventLostW'(fault_overload_lost)
      + EventLostW'(overload_lost);

  // Outputs
  assign ac_ctrl.rcv_enabled = rcv_en_q;
  assign ac_ctrl.fault_mpo = fault_mpo_q;
  assign ac_ctrl.fault_overload = fault_overload_q;
  assign ac_ctrl.overload = overload_q;

  assign rcv_pdm_o = modulator_bit;
  assign rcv_en_o = rcv_en_q;

endmodule
