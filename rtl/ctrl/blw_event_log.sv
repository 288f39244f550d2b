// Event log: a 32-entry FIFO of timestamped records read by the host.
// One source is taken per cycle, fault events ahead of all others and then the lowest
// source index. A taken event is always acknowledged, and it is dropped and counted
// when there is no room. The last FaultReserve entries only take fault records.
// Sources report the events they had to drop themselves on lost_i, and those
// are counted too.

module blw_event_log
  import blw_pkg::*;
#(
    parameter int unsigned NumSources = 16,
    parameter int unsigned Depth = 32,
    parameter int unsigned LostW = 7,
    localparam int unsigned PtrW = $clog2(Depth)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [TimestampW-1:0] timestamp_i,
    input  logic        [NumSources-1:0] src_valid_i,
    input  event_t                       src_evt_i   [NumSources],
    output logic        [NumSources-1:0] src_ready_o,
    input  logic        [     LostW-1:0] lost_i,
    input  logic                         pop_i,
    output logic                         empty_o,
    output logic        [        PtrW:0] level_o,
    output logic        [          15:0] dropped_o,
    output logic        [TimestampW-1:0] head_time_o,
    output event_t                       head_evt_o,
    output logic                         taken_o,
    output event_code_e                  taken_code_o
);

  localparam int unsigned FaultReserve = 4;

  function automatic logic is_fault(input event_code_e code);
    return code inside {EvFaultRamDed, EvFaultMapCrc, EvFaultLoudness, EvFaultFramer,
                        EvFaultWatchdog};
  endfunction

  // Arbitration
  logic [NumSources-1:0] fault_req;
  logic [NumSources-1:0] grant;
  logic any_fault;
  logic granted;
  event_t granted_evt;

  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      fault_req[s] = src_valid_i[s] && is_fault(src_evt_i[s].code);
    end
    any_fault = |fault_req;
    grant = '0;
    granted_evt = '0;
    for (int s = NumSources - 1; s >= 0; s--) begin
      if (any_fault ? fault_req[s] : src_valid_i[s]) begin
        grant = '0;
        grant[s] = 1'b1;
        granted_evt = src_evt_i[s];
      end
    end
    granted = |grant;
  end

  // Storage
  logic [TimestampW-1:0] time_q[Depth];
  event_t evt_q[Depth];
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW:0] count_q;
  logic [15:0] dropped_q;
  logic room;
  logic push;
  logic pop;
  logic [16:0] dropped_sum;

  assign room = any_fault ? (count_q < (PtrW + 1)'(Depth)) :
      (count_q < (PtrW + 1)'(Depth - FaultReserve));
  assign push = granted && room;
  assign pop = pop_i && (count_q != '0);
  assign dropped_sum = 17'(dropped_q) + 17'(lost_i) + 17'(granted && !room);

  always_ff @(posedge clk_i) begin
    if (push) begin
      time_q[write_ptr_q] <= timestamp_i;
      evt_q[write_ptr_q]  <= granted_evt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      dropped_q   <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + (PtrW + 1)'(push) - (PtrW + 1)'(pop);
      dropped_q <= dropped_sum[16] ? '1 : dropped_sum[15:0];
    end
  end

  assign src_ready_o  = grant;
  assign empty_o      = (count_q == '0);
  assign level_o      = count_q;
  assign dropped_o    = dropped_q;
  assign head_time_o  = empty_o ? '0 : time_q[read_ptr_q];
  assign head_evt_o   = empty_o ? '0 : evt_q[read_ptr_q];
  assign taken_o      = granted;
  assign taken_code_o = granted_evt.code;

endmodule
