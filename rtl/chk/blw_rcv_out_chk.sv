// Mute, MPO, output and event invariants of the receiver output

module blw_rcv_out_chk
  import blw_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      slot_tick_i,
    input logic                      active_i,
    input logic                      muted_i,
    input logic signed [SampleW-1:0] modulator_input_i,
    input logic                      interp_valid_i,
    input logic signed [SampleW-1:0] interp_data_i,
    input logic        [ AcMpoW-1:0] mpo_i,
    input logic        [ AcMpoW-1:0] mpo_limit_i,
    input logic                      armed_i,
    input logic                      fault_mpo_i,
    input logic                      overload_i,
    input logic                      fault_overload_i,
    input logic                      event_valid_i,
    input logic                      event_ready_i,
    input event_t                    event_i,
    input logic                      rcv_pdm_i,
    input logic                      rcv_en_i
);

  logic [SampleW-1:0] magnitude;
  logic over_bound;

  assign magnitude  = interp_data_i[SampleW-1] ? SampleW'(-interp_data_i) : SampleW'(interp_data_i);
  assign over_bound = magnitude > {1'b0, mpo_limit_i, AcMpoShift'(0)};

  // Mute reaches the modulator in one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) muted_i |=> modulator_input_i == '0);

  // Both outputs low while off and during reset
  assert property (@(posedge clk_i) !rst_ni |=> !rcv_pdm_i && !rcv_en_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active_i |=> !rcv_pdm_i && !rcv_en_i);

  // The driver enable moves on the slot tick, or drops when the path goes off
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(rcv_en_i) |-> $past(slot_tick_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      rcv_en_i
  ) |-> $past(
      slot_tick_i
  ) || $past(
      !active_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_tick_i && muted_i |=> !rcv_en_i);

  // The comparator bound never falls below the map's MPO
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_i |-> mpo_limit_i >= mpo_i);

  // Every sample above the bound is reported, unless its slot already reported one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_i && interp_valid_i && over_bound ##1 armed_i && $stable(
      mpo_limit_i
  ) && active_i |=> fault_mpo_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_mpo_i |-> $past(
      interp_valid_i, 2
  ) && ($past(
      over_bound, 2
  ) || $past(
      slot_tick_i, 2
  )));

  // A repeated overload is an overload
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_overload_i |-> overload_i);

  // Event handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_valid_i && !event_ready_i |=> event_valid_i && $stable(
      event_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_valid_i |-> event_i.code inside {EvAcOverload, EvFaultAcOverload, EvFaultAcMpo});

  // Cover points
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_mpo_i);
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_overload_i);
  cover property (@(posedge clk_i) disable iff (!rst_ni) overload_i && !fault_overload_i);
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && mpo_limit_i > mpo_i);
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(muted_i) && active_i);

endmodule

bind blw_rcv_out blw_rcv_out_chk u_blw_rcv_out_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .slot_tick_i      (tick.slot_tick),
    .active_i         (active),
    .muted_i          (muted),
    .modulator_input_i(modulator_input),
    .interp_valid_i   (interp_valid),
    .interp_data_i    (interp_data),
    .mpo_i            (mpo_q),
    .mpo_limit_i      (mpo_limit),
    .armed_i          (armed_q),
    .fault_mpo_i      (fault_mpo_q),
    .overload_i       (overload_q),
    .fault_overload_i (fault_overload_q),
    .event_valid_i    (events.valid),
    .event_ready_i    (events.ready),
    .event_i          (events.evt),
    .rcv_pdm_i        (rcv_pdm_o),
    .rcv_en_i         (rcv_en_o)
);
