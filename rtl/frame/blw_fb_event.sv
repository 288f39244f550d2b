// Fault and correction events of the filterbank RAMs
//
// Every decoded read is checked. A double error on a MAC, tree or host read of
// a filter tap or history word queues a fault event (EvFaultRamDed) naming the
// RAM and word. A fitted-path word newly marked bad loads the path slot
// (EvAcPathError), and a corrected error on a MAC, canceller or tree read loads
// the correction slot (EvRamCorrected). The scrubber reports the errors of its
// own reads. Faults leave first, then path errors, then corrections, and the
// event on the port is held unchanged until it is taken. Errors that find the
// queue or their slot full, or that meet another of their kind in one cycle,
// are reported on event_lost_o.

module blw_fb_event
  import blw_pkg::*;
  import blw_fb_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          blk_rst_ni,
    input  logic                          coef_valid_i,
    input  read_source_e                  coef_source_i,
    input  logic         [ CoefAddrW-1:0] coef_addr_i,
    input  logic                          coef_single_i,
    input  logic                          coef_double_i,
    input  logic                          hist_a_valid_i,
    input  logic         [ HistAddrW-1:0] hist_a_addr_i,
    input  logic                          hist_a_single_i,
    input  logic                          hist_a_double_i,
    input  logic                          hist_b_valid_i,
    input  read_source_e                  hist_b_source_i,
    input  logic         [ HistAddrW-1:0] hist_b_addr_i,
    input  logic                          hist_b_single_i,
    input  logic                          hist_b_double_i,
    input  logic                          path_error_i,
    input  logic         [ FitIndexW-1:0] path_error_index_i,
    output logic                          event_valid_o,
    input  logic                          event_ready_i,
    output event_t                        event_o,
    output logic         [EventLostW-1:0] event_lost_o
);

  localparam int unsigned FaultDepth = 4;

  logic                              coef_fault_q;
  logic                              hist_a_fault_q;
  logic                              hist_b_fault_q;
  logic                              coef_fix_q;
  logic                              hist_a_fix_q;
  logic                              hist_b_fix_q;
  logic   [           CoefAddrW-1:0] coef_addr_q;
  logic   [           HistAddrW-1:0] hist_a_addr_q;
  logic   [           HistAddrW-1:0] hist_b_addr_q;
  logic                              fault;
  logic   [           EventArgW-1:0] fault_arg;
  logic   [           EventArgW-1:0] fix_arg;
  logic                              queue_full;
  logic                              queue_empty;
  logic   [           EventArgW-1:0] queue_arg;
  logic   [$clog2(FaultDepth+1)-1:0] queue_level;
  logic                              queue_pop;
  logic                              fix_valid;
  logic   [           EventArgW-1:0] fix_held_arg;
  logic                              fix_take;
  logic   [          EventLostW-1:0] fix_lost;
  logic                              out_valid_q;
  event_t                            out_q;
  logic                              out_free;

  // Errors of the reads decoded this cycle, registered first because the
  // decoders sit right behind the RAM outputs
  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      coef_fault_q   <= 1'b0;
      hist_a_fault_q <= 1'b0;
      hist_b_fault_q <= 1'b0;
      coef_fix_q     <= 1'b0;
      hist_a_fix_q   <= 1'b0;
      hist_b_fix_q   <= 1'b0;
      coef_addr_q    <= '0;
      hist_a_addr_q  <= '0;
      hist_b_addr_q  <= '0;
    end else begin
      coef_fault_q <= coef_valid_i && coef_double_i && (coef_source_i != ReadScrub) && !is_fit_word(
          coef_addr_i
      );
      hist_a_fault_q <= hist_a_valid_i && hist_a_double_i;
      hist_b_fault_q <= hist_b_valid_i && hist_b_double_i && (hist_b_source_i != ReadScrub);
      coef_fix_q     <= coef_valid_i && coef_single_i && !coef_double_i
          && ((coef_source_i == ReadMac) || (coef_source_i == ReadFit));
      hist_a_fix_q <= hist_a_valid_i && hist_a_single_i && !hist_a_double_i;
      hist_b_fix_q   <= hist_b_valid_i && hist_b_single_i && !hist_b_double_i
          && (hist_b_source_i == ReadMac);
      coef_addr_q <= coef_addr_i;
      hist_a_addr_q <= hist_a_addr_i;
      hist_b_addr_q <= hist_b_addr_i;
    end
  end

  assign fault = coef_fault_q || hist_a_fault_q || hist_b_fault_q;

  always_comb begin
    if (coef_fault_q) begin
      fault_arg = ram_event_arg(RamCoef, coef_addr_q);
    end else if (hist_b_fault_q) begin
      fault_arg = ram_event_arg(RamHist, CoefAddrW'(hist_b_addr_q));
    end else begin
      fault_arg = ram_event_arg(RamHist, CoefAddrW'(hist_a_addr_q));
    end
    if (coef_fix_q) begin
      fix_arg = ram_event_arg(RamCoef, coef_addr_q);
    end else if (hist_b_fix_q) begin
      fix_arg = ram_event_arg(RamHist, CoefAddrW'(hist_b_addr_q));
    end else begin
      fix_arg = ram_event_arg(RamHist, CoefAddrW'(hist_a_addr_q));
    end
  end

  // Fault queue. A burst of double errors beyond the queue is counted, not
  // logged word by word, since the first one has already set the sticky fault.
  blw_fifo #(
      .Width(EventArgW),
      .Depth(FaultDepth)
  ) u_fault_queue (
      .clk_i  (clk_i),
      .rst_ni (blk_rst_ni),
      .push_i (fault && (!queue_full || queue_pop)),
      .wdata_i(fault_arg),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .rdata_o(queue_arg),
      .empty_o(queue_empty),
      .level_o(queue_level)
  );

  // Path error slot
  logic                  path_valid;
  logic [ EventArgW-1:0] path_held_arg;
  logic                  path_take;
  logic [EventLostW-1:0] path_lost;

  assign path_take = out_free && queue_empty && path_valid;

  blw_event_hold #(
      .ArgW  (EventArgW),
      .CountW(EventLostW)
  ) u_path_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(EventLostW'(path_error_i)),
      .arg_i        (EventArgW'(path_error_index_i)),
      .take_i       (path_take),
      .held_o       (path_valid),
      .arg_o        (path_held_arg),
      .lost_o       (path_lost)
  );

  // Output register, faults first
  assign out_free  = !out_valid_q || event_ready_i;
  assign queue_pop = out_free && !queue_empty;

  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '{code: EvRamCorrected, arg: '0};
    end else begin
      if (out_free) begin
        if (!queue_empty) begin
          out_valid_q <= 1'b1;
          out_q       <= '{code: EvFaultRamDed, arg: queue_arg};
        end else if (path_valid) begin
          out_valid_q <= 1'b1;
          out_q       <= '{code: EvAcPathError, arg: path_held_arg};
        end else if (fix_valid) begin
          out_valid_q <= 1'b1;
          out_q       <= '{code: EvRamCorrected, arg: fix_held_arg};
        end else begin
          out_valid_q <= 1'b0;
        end
      end
    end
  end

  assign event_valid_o = out_valid_q;
  assign event_o       = out_q;

  // Lost errors
  logic [EventLostW-1:0] fault_count;
  logic [EventLostW-1:0] fix_count;
  logic                  fault_kept;

  assign fault_count = EventLostW'(coef_fault_q) + EventLostW'(hist_a_fault_q) +
      EventLostW'(hist_b_fault_q);
  assign fix_count = EventLostW'(coef_fix_q) + EventLostW'(hist_a_fix_q) + EventLostW'(hist_b_fix_q);
  assign fault_kept = fault && (!queue_full || queue_pop);

  // Correction slot, emptied when its event moves to the port
  assign fix_take = out_free && queue_empty && !path_valid && fix_valid;

  blw_event_hold #(
      .ArgW  (EventArgW),
      .CountW(EventLostW)
  ) u_fix_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(fix_count),
      .arg_i        (fix_arg),
      .take_i       (fix_take),
      .held_o       (fix_valid),
      .arg_o        (fix_held_arg),
      .lost_o       (fix_lost)
  );

  assign event_lost_o = fault_count - EventLostW'(fault_kept) + path_lost + fix_lost;

  logic unused_level;
  assign unused_level = ^queue_level;

endmodule
