// AGC sample handshake, fixed latencies and the gain after a pairing

module blw_agc_chk
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 mic_valid_i,
    input logic                 own_valid_i,
    input logic                 out_valid_i,
    input logic                 choice_valid_i,
    input logic                 linked_i,
    input logic                 hold_larger_i,
    input logic                 hold_active_i,
    input logic [AgcAttenW-1:0] hold_i,
    input logic [AgcAttenW-1:0] hold_step_i,
    input logic                 agc_link_i,
    input logic                 gain_valid_i,
    input logic [     LogW-1:0] applied_gain_i
);

  localparam int unsigned Latency = 17;
  localparam int unsigned OwnLatency = 10;

  // Latencies
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mic_valid_i |=> !mic_valid_i [* Latency - 1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) mic_valid_i |-> ##Latency out_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) mic_valid_i |-> ##OwnLatency own_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_valid_i |-> choice_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) choice_valid_i |=> gain_valid_i);

  logic [Latency-1:0] mic_history;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mic_history <= '0;
    end else begin
      mic_history <= {mic_history[Latency-2:0], mic_valid_i};
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i |-> mic_history[Latency-1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    own_valid_i |-> mic_history[OwnLatency-1]);

  // Once a sample was paired or held, the next one that is not paired gets at most one
  // decay step less attenuation, so the gain never jumps up at the end of a pairing.
  logic                 kept_q;
  logic                 linked_now_q;
  logic                 agc_link_now_q;
  logic [AgcAttenW-1:0] step_now_q;
  logic                 prev_kept_q;
  logic [AgcAttenW-1:0] prev_applied_q;
  logic [AgcAttenW-1:0] prev_step_q;
  logic [AgcAttenW-1:0] applied;

  assign applied = AgcAttenW'(-applied_gain_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      kept_q <= 1'b0;
      linked_now_q <= 1'b0;
      agc_link_now_q <= 1'b0;
      step_now_q <= '0;
      prev_kept_q <= 1'b0;
      prev_applied_q <= '0;
      prev_step_q <= '0;
    end else begin
      if (choice_valid_i) begin
        kept_q <= linked_i || hold_larger_i;
        linked_now_q <= linked_i;
        agc_link_now_q <= agc_link_i;
        step_now_q <= (!linked_i && hold_larger_i) ? hold_step_i : '0;
      end
      if (gain_valid_i) begin
        prev_kept_q <= kept_q;
        prev_applied_q <= applied;
        prev_step_q <= step_now_q;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gain_valid_i && prev_kept_q && !linked_now_q && agc_link_now_q |->
      applied >= prev_applied_q - prev_step_q)
  else
    $error(
        "%m: applied attenuation %0d after %0d, more than the step of %0d below it",
        applied,
        prev_applied_q,
        prev_step_q
    );

  // Hold ends
  hold_reached_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    choice_valid_i && hold_active_i && !hold_larger_i && !linked_i && agc_link_i && hold_i != '0);
  hold_single_steps_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    choice_valid_i && hold_larger_i && hold_step_i == AgcAttenW'(1));

endmodule

bind blw_agc blw_agc_chk u_blw_agc_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .mic_valid_i   (mic.valid),
    .own_valid_i   (bin.own_valid),
    .out_valid_i   (out.valid),
    .choice_valid_i(atten_valid_q),
    .linked_i      (linked),
    .hold_larger_i (hold_larger),
    .hold_active_i (hold_active_q),
    .hold_i        (hold_q),
    .hold_step_i   (hold_step),
    .agc_link_i    (map.fields.agc_link),
    .gain_valid_i  (gain_in_valid_q),
    .applied_gain_i(applied_gain_q)
);
