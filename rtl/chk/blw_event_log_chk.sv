// Event log FIFO, arbitration and source handshakes

module blw_event_log_chk
  import blw_pkg::*;
#(
    parameter int unsigned NumSources = 16,
    parameter int unsigned Depth = 32,
    parameter int unsigned PtrW = $clog2(Depth),
    parameter logic [NumSources-1:0] SwitchingPorts = '0
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic   [NumSources-1:0] src_valid_i,
    input event_t                  src_evt_i     [NumSources],
    input logic   [NumSources-1:0] src_ready_o,
    input logic   [NumSources-1:0] fault_req,
    input logic                    any_fault,
    input logic                    any_other,
    input logic                    granted_fault,
    input logic                    fault_served_q,
    input logic   [        PtrW:0] count_q,
    input logic                    push,
    input logic                    pop
);

  localparam int unsigned FaultReserve = 4;

  // Level
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= (PtrW + 1)'(Depth));

  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == $past(
      count_q
  ) + (PtrW + 1)'($past(
      push
  )) - (PtrW + 1)'($past(
      pop
  )));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && !granted_fault |-> count_q < (PtrW + 1)'(Depth - FaultReserve));

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0);

  // One source at a time, faults first unless one was just taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(src_ready_o));

  assert property (@(posedge clk_i) disable iff (!rst_ni) (src_ready_o & ~src_valid_i) == '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni) src_valid_i != '0 |-> src_ready_o != '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      any_fault && !(fault_served_q && any_other) |-> (src_ready_o & ~fault_req) == '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_served_q && any_other |-> (src_ready_o & fault_req) == '0);

  // Every source stays valid until it is taken. A registered port also keeps its event,
  // while a port in SwitchingPorts may offer a lower place that arrives while it waits.
  for (genvar s = 0; s < NumSources; s++) begin : g_source
    logic   waiting_q;
    logic   fault_q;
    event_t evt_q;
    logic   class_changed;

    always_ff @(posedge clk_i) begin
      waiting_q <= src_valid_i[s] && !src_ready_o[s];
      fault_q   <= fault_req[s];
      evt_q     <= src_evt_i[s];
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_q |-> src_valid_i[s]);

    if (!SwitchingPorts[s]) begin : g_stable
      assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_q |-> src_evt_i[s] == evt_q);
    end

    // Bounded wait, whatever the other sources do. A switch between the fault and the
    // other class starts a new wait, because the new event joins the other rotation.
    localparam int unsigned WaitLimit = 2 * NumSources - 1;
    int unsigned wait_q;

    assign class_changed = SwitchingPorts[s] && waiting_q && (fault_req[s] != fault_q);

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !src_valid_i[s] || src_ready_o[s]) begin
        wait_q <= 0;
      end else if (class_changed) begin
        wait_q <= 1;
      end else begin
        wait_q <= wait_q + 1;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= WaitLimit);
  end

endmodule

// The supervisor, binaural link and acoustic path (sources 6, 7 and 9 of the control
// unit) drive their ports straight from their places, lowest pending place first.
bind blw_event_log blw_event_log_chk #(
    .NumSources    (NumSources),
    .Depth         (Depth),
    .SwitchingPorts(NumSources'(24'h00_02C0))
) u_blw_event_log_chk (.*);
