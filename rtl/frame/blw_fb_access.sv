// Host and scrub ports of the filterbank RAMs
//
// The host reaches the filter taps only while no pass can run, and the fitted
// paths at any time once they are swept, in the cycles the MAC leaves free.
// Reads are answered two cycles after the grant. The scrubber reads one word
// of either RAM at a time; two cycles after the grant it gets the corrected
// word, and a corrected single error is written back in that same cycle unless
// another writer stored to the word in between. Both ports sit on the block
// reset so that a soft datapath reset never strands a transfer.

module blw_fb_access
  import blw_pkg::*;
  import blw_fb_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         blk_rst_ni,
    input  logic                         init_busy_i,
    input  logic                         hist_clear_i,
    input  logic                         running_i,
    input  logic                         pass_busy_i,
    input  logic                         fit_busy_i,
    // host port
    input  logic                         host_req_i,
    input  logic         [CoefAddrW-1:0] host_addr_i,
    output logic                         host_gnt_o,
    output logic                         host_rvalid_o,
    output logic         [CoefDataW-1:0] host_rdata_o,
    output logic                         host_corrected_o,
    output logic                         host_uncorrectable_o,
    // scrub port
    input  logic                         scrub_req_i,
    input  logic                         scrub_we_i,
    input  ram_id_e                      scrub_ram_i,
    input  logic         [CoefAddrW-1:0] scrub_addr_i,
    output logic                         scrub_gnt_o,
    output logic                         scrub_rvalid_o,
    output logic         [CoefDataW-1:0] scrub_rdata_o,
    output logic                         scrub_corrected_o,
    output logic                         scrub_uncorrectable_o,
    // coefficient RAM
    output logic                         coef_host_req_o,
    input  logic                         coef_host_gnt_i,
    output logic                         coef_scrub_req_o,
    input  logic                         coef_scrub_gnt_i,
    output logic                         coef_writeback_o,
    output logic         [CoefAddrW-1:0] coef_writeback_addr_o,
    output logic         [CoefDataW-1:0] coef_writeback_data_o,
    input  logic                         coef_write_i,
    input  logic         [CoefAddrW-1:0] coef_write_addr_i,
    input  logic                         coef_read_valid_i,
    input  read_source_e                 coef_read_source_i,
    input  logic         [CoefDataW-1:0] coef_read_data_i,
    input  logic                         coef_read_single_i,
    input  logic                         coef_read_double_i,
    // history RAM
    output logic                         hist_scrub_req_o,
    output logic         [HistAddrW-1:0] hist_scrub_addr_o,
    input  logic                         hist_scrub_gnt_i,
    output logic                         hist_writeback_o,
    output logic         [HistAddrW-1:0] hist_writeback_addr_o,
    output logic         [  SampleW-1:0] hist_writeback_data_o,
    input  logic                         hist_write_i,
    input  logic         [HistAddrW-1:0] hist_write_addr_i,
    input  logic         [  SampleW-1:0] hist_read_data_i,
    input  logic                         hist_read_single_i,
    input  logic                         hist_read_double_i,
    // keeps the MAC off the write-back cycle
    output logic                         writeback_hold_o
);

  typedef enum logic [1:0] {
    ScrubIdle,
    ScrubRead,
    ScrubAnswer
  } scrub_state_e;

  logic                         host_open;
  logic                         scrub_open;
  logic                         host_rvalid_q;
  logic         [CoefDataW-1:0] host_rdata_q;
  logic                         host_single_q;
  logic                         host_double_q;
  scrub_state_e                 scrub_state_q;
  ram_id_e                      scrub_ram_q;
  logic         [CoefAddrW-1:0] scrub_addr_q;
  logic         [CoefDataW-1:0] scrub_data_q;
  logic                         scrub_single_q;
  logic                         scrub_double_q;
  logic                         scrub_touched_q;
  logic                         scrub_touched;
  logic                         writeback;

  // Host requests
  assign host_open = rst_ni && !init_busy_i && (is_fit_word(
      host_addr_i
  ) ? !fit_busy_i : (!running_i && !pass_busy_i));
  assign coef_host_req_o = host_req_i && host_open;
  assign host_gnt_o = coef_host_gnt_i;

  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      host_rvalid_q <= 1'b0;
      host_rdata_q  <= '0;
      host_single_q <= 1'b0;
      host_double_q <= 1'b0;
    end else begin
      host_rvalid_q <= coef_read_valid_i && (coef_read_source_i == ReadHost);
      if (coef_read_valid_i && (coef_read_source_i == ReadHost)) begin
        host_rdata_q  <= coef_read_data_i;
        host_single_q <= coef_read_single_i;
        host_double_q <= coef_read_double_i;
      end
    end
  end

  assign host_rvalid_o = host_rvalid_q;
  assign host_rdata_o = host_rdata_q;
  assign host_corrected_o = host_single_q;
  assign host_uncorrectable_o = host_double_q;

  // Scrub requests, reads only
  assign scrub_open = rst_ni && !init_busy_i && !pass_busy_i && (scrub_state_q == ScrubIdle)
      && !scrub_we_i && !(fit_busy_i && (scrub_ram_i == RamCoef) && is_fit_word(
      scrub_addr_i
  ));
  assign coef_scrub_req_o = scrub_req_i && scrub_open && (scrub_ram_i == RamCoef);
  assign hist_scrub_req_o = scrub_req_i && scrub_open && (scrub_ram_i == RamHist);
  assign hist_scrub_addr_o = scrub_addr_i[HistAddrW-1:0];
  assign scrub_gnt_o = coef_scrub_gnt_i || hist_scrub_gnt_i;

  // A store by anyone else between the read and the write-back
  assign scrub_touched = (scrub_ram_q == RamCoef)
      ? (coef_write_i && coef_write_addr_i == scrub_addr_q)
      : (hist_write_i && hist_write_addr_i == scrub_addr_q[HistAddrW-1:0]);

  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      scrub_state_q   <= ScrubIdle;
      scrub_ram_q     <= RamCoef;
      scrub_addr_q    <= '0;
      scrub_data_q    <= '0;
      scrub_single_q  <= 1'b0;
      scrub_double_q  <= 1'b0;
      scrub_touched_q <= 1'b0;
    end else begin
      unique case (scrub_state_q)
        ScrubIdle: begin
          if (scrub_gnt_o) begin
            scrub_state_q <= ScrubRead;
            scrub_ram_q <= scrub_ram_i;
            scrub_addr_q  <= (scrub_ram_i == RamCoef) ? scrub_addr_i
                : CoefAddrW'(scrub_addr_i[HistAddrW-1:0]);
          end
        end
        ScrubRead: begin
          scrub_state_q   <= ScrubAnswer;
          scrub_touched_q <= scrub_touched;
          // A double error in a fitted path is no electric fault. We mark the
          // word and log it ourselves, so the scrubber is not told.
          if (scrub_ram_q == RamCoef) begin
            scrub_data_q   <= coef_read_data_i;
            scrub_single_q <= coef_read_single_i;
            scrub_double_q <= coef_read_double_i && !is_fit_word(scrub_addr_q);
          end else begin
            scrub_data_q   <= CoefDataW'(hist_read_data_i);
            scrub_single_q <= hist_read_single_i;
            scrub_double_q <= hist_read_double_i;
          end
        end
        default: begin
          scrub_state_q <= ScrubIdle;
        end
      endcase
    end
  end

  assign scrub_rvalid_o = (scrub_state_q == ScrubAnswer);
  assign scrub_rdata_o = scrub_data_q;
  assign scrub_corrected_o = scrub_single_q;
  assign scrub_uncorrectable_o = scrub_double_q;

  // Write-back in the answer cycle. A history write-back is dropped while the
  // history sweep runs, because the sweep owns port a and zeroes the word anyway.
  assign writeback = (scrub_state_q == ScrubAnswer) && scrub_single_q && !scrub_double_q
      && !scrub_touched_q;
  assign coef_writeback_o = writeback && (scrub_ram_q == RamCoef);
  assign coef_writeback_addr_o = scrub_addr_q;
  assign coef_writeback_data_o = scrub_data_q;
  assign hist_writeback_o = writeback && (scrub_ram_q == RamHist) && rst_ni && !hist_clear_i;
  assign hist_writeback_addr_o = scrub_addr_q[HistAddrW-1:0];
  assign hist_writeback_data_o = scrub_data_q[SampleW-1:0];
  assign writeback_hold_o = coef_writeback_o || hist_writeback_o;

endmodule
