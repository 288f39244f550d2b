// Event log: a 32-entry FIFO of timestamped records read by the host.
// One source is taken per cycle. Faults go first, except that a non-fault event that
// waits gets the cycle after a fault was taken, and each class serves its sources in
// turn from the one after its last grant, so no flood can hold a source off for more
// than 2 x NumSources - 1 cycles. The last FaultReserve entries only take fault records.
// Sources report the events they had to drop themselves on lost_i, and those are counted.
// Records sit in a two-port RAM, and the head record is read one cycle ahead.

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
                        EvFaultWatchdog, EvFaultAcMpo, EvFaultAcOverload, EvFaultAcRam,
                        EvFaultAcPath};
  endfunction

  // Arbitration
  localparam int unsigned SourceW = $clog2(NumSources);

  logic [NumSources-1:0] fault_req;
  logic [NumSources-1:0] other_req;
  logic [NumSources-1:0] class_req;
  logic [NumSources-1:0] grant;
  logic any_fault;
  logic any_other;
  logic serve_fault;
  logic granted;
  logic granted_fault;
  logic [SourceW-1:0] last_source;
  logic [SourceW-1:0] grant_index;
  logic [SourceW-1:0] last_fault_source_q;
  logic [SourceW-1:0] last_other_source_q;
  logic fault_served_q;
  event_t granted_evt;

  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      fault_req[s] = src_valid_i[s] && is_fault(src_evt_i[s].code);
      other_req[s] = src_valid_i[s] && !is_fault(src_evt_i[s].code);
    end
    any_fault   = |fault_req;
    any_other   = |other_req;
    serve_fault = any_fault && !(fault_served_q && any_other);
    class_req   = serve_fault ? fault_req : other_req;
    last_source = serve_fault ? last_fault_source_q : last_other_source_q;
  end

  // Rotating priority: the first request above the last grant, else the first one
  always_comb begin
    grant = '0;
    grant_index = '0;
    for (int s = NumSources - 1; s >= 0; s--) begin
      if (class_req[s]) begin
        grant = '0;
        grant[s] = 1'b1;
        grant_index = SourceW'(s);
      end
    end
    for (int s = NumSources - 1; s >= 0; s--) begin
      if (class_req[s] && (SourceW'(s) > last_source)) begin
        grant = '0;
        grant[s] = 1'b1;
        grant_index = SourceW'(s);
      end
    end
    granted = |grant;
    granted_fault = granted && serve_fault;
    granted_evt = src_evt_i[grant_index];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fault_served_q <= 1'b0;
      // Start each class's turn at source 0
      last_fault_source_q <= SourceW'(NumSources - 1);
      last_other_source_q <= SourceW'(NumSources - 1);
    end else begin
      fault_served_q <= granted_fault;
      if (granted_fault) begin
        last_fault_source_q <= grant_index;
      end
      if (granted && !serve_fault) begin
        last_other_source_q <= grant_index;
      end
    end
  end

  // Storage
  typedef struct packed {
    logic [TimestampW-1:0] time_stamp;
    event_t                evt;
  } record_t;

  localparam int unsigned RecordW = $bits(record_t);

  record_t            push_record;
  record_t            ram_record;
  record_t            head_record_q;
  record_t            head_record;
  record_t            unused_write_rdata;
  logic               head_from_reg_q;
  logic               head_write;
  logic               head_fetch;
  logic    [PtrW-1:0] write_ptr_q;
  logic    [PtrW-1:0] read_ptr_q;
  logic    [PtrW-1:0] next_read_ptr;
  logic    [  PtrW:0] count_q;
  logic    [    15:0] dropped_q;
  logic               room;
  logic               push;
  logic               pop;
  logic    [    16:0] dropped_sum;

  assign room = granted_fault ? (count_q < (PtrW + 1)'(Depth)) :
      (count_q < (PtrW + 1)'(Depth - FaultReserve));
  assign push = granted && room;
  assign pop = pop_i && (count_q != '0);
  assign dropped_sum = 17'(dropped_q) + 17'(lost_i) + 17'(granted && !room);
  assign push_record = '{time_stamp: timestamp_i, evt: granted_evt};

  // Head prefetch
  // The RAM answers a read in the next cycle, so a pop reads the record behind the
  // head in its own cycle, and the read data then holds the head until the next read.
  // A record pushed straight to the head is also kept in a register, because its RAM
  // write and a read of its address must not meet.
  assign next_read_ptr = read_ptr_q + PtrW'(pop);
  assign head_write = push && (count_q == (PtrW + 1)'(pop));
  assign head_fetch = pop && (count_q > (PtrW + 1)'(1));

  blw_ram_2p #(
      .Depth(Depth),
      .Width(RecordW)
  ) u_ram (
      .clk_i    (clk_i),
      .a_req_i  (push),
      .a_we_i   (1'b1),
      .a_addr_i (write_ptr_q),
      .a_wdata_i(push_record),
      .a_rdata_o(unused_write_rdata),
      .b_req_i  (head_fetch),
      .b_we_i   (1'b0),
      .b_addr_i (next_read_ptr),
      .b_wdata_i('0),
      .b_rdata_o(ram_record)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_from_reg_q <= 1'b0;
      head_record_q   <= '0;
    end else begin
      if (head_write) begin
        head_from_reg_q <= 1'b1;
        head_record_q   <= push_record;
      end else if (head_fetch) begin
        head_from_reg_q <= 1'b0;
      end
    end
  end

  assign head_record = head_from_reg_q ? head_record_q : ram_record;

  // Pointers and counts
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
      count_q   <= count_q + (PtrW + 1)'(push) - (PtrW + 1)'(pop);
      dropped_q <= dropped_sum[16] ? '1 : dropped_sum[15:0];
    end
  end

  assign src_ready_o  = grant;
  assign empty_o      = (count_q == '0);
  assign level_o      = count_q;
  assign dropped_o    = dropped_q;
  assign head_time_o  = empty_o ? '0 : head_record.time_stamp;
  assign head_evt_o   = empty_o ? '0 : head_record.evt;
  assign taken_o      = granted;
  assign taken_code_o = granted_evt.code;

endmodule
