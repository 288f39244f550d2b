// Multirate complex filterbank: half-band tree, history and coefficient RAMs,
// shared MAC
//
// The tree stores the 24k, 12k and 6k streams in the history RAM at every
// 24 kHz sample. On each compute tick while running we latch the newest write
// index and let the MAC walk all 24 channels, 64 conjugate tap pairs each on
// both history ports, sending one rounded complex result per channel. Tree
// writes and scrub accesses use the cycles the MAC leaves free, and so do the
// host and the canceller on the fitted feedback paths at the top of the
// coefficient RAM. After a reset both RAMs (the history RAM alone after a soft
// datapath reset) are swept with zero codewords before any pass, host or scrub
// access.

module blw_filterbank
  import blw_pkg::*;
  import blw_fb_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      blk_rst_ni,
           blw_tick_if.dst                            tick,
           blw_sample_if.rx                           sample,
           blw_chan_if.tx                             out,
           blw_mem_if.rsp_side                        host,
           blw_mem_if.rsp_side                        scrub,
           blw_fit_if.ram                             fit,
    input  logic               [NumChannels-1:0][1:0] stream_sel_i,
    input  logic                                      running_i,
    output logic                                      init_busy_o,
    output logic                                      pass_busy_o,
           blw_event_if.src                           events
);

  // Sweep
  logic                            hist_clear;
  logic         [   HistAddrW-1:0] hist_clear_addr;
  logic                            coef_clear;
  logic         [   CoefAddrW-1:0] coef_clear_addr;
  logic                            init_busy;

  // Tree
  logic                            tree_req;
  logic                            tree_we;
  logic         [   HistAddrW-1:0] tree_addr;
  logic         [     SampleW-1:0] tree_wdata;
  logic                            tree_gnt;
  logic         [   RingAddrW-1:0] write_index;
  logic                            tree_busy;

  // MAC
  logic                            pass_start;
  logic                            pass_busy;
  stream_e      [ NumChannels-1:0] streams;
  logic                            mac_coef_req;
  logic         [CoefRamAddrW-1:0] mac_coef_addr;
  logic                            mac_hist_req;
  logic         [   HistAddrW-1:0] mac_hist_near_addr;
  logic         [   HistAddrW-1:0] mac_hist_far_addr;
  logic                            writeback_hold;
  logic                            hold;

  // Fitted paths
  logic                            fit_busy;
  logic                            fit_clear;
  logic         [   CoefAddrW-1:0] fit_clear_addr;
  logic                            fit_clear_gnt;
  logic                            fit_req;
  logic         [   CoefAddrW-1:0] fit_addr;
  logic                            fit_gnt;
  logic                            host_write;
  logic                            path_error;
  logic         [   FitIndexW-1:0] path_error_index;

  // Coefficient RAM
  logic                            coef_host_req;
  logic                            coef_host_gnt;
  logic                            coef_scrub_req;
  logic                            coef_scrub_gnt;
  logic                            coef_writeback;
  logic         [   CoefAddrW-1:0] coef_writeback_addr;
  logic         [   CoefDataW-1:0] coef_writeback_data;
  logic                            coef_write;
  logic         [   CoefAddrW-1:0] coef_write_addr;
  logic                            coef_read_valid;
  read_source_e                    coef_read_source;
  logic         [   CoefAddrW-1:0] coef_read_addr;
  logic         [   CoefDataW-1:0] coef_read_data;
  logic                            coef_read_single;
  logic                            coef_read_double;

  // History RAM
  logic                            hist_scrub_req;
  logic         [   HistAddrW-1:0] hist_scrub_addr;
  logic                            hist_scrub_gnt;
  logic                            hist_writeback;
  logic         [   HistAddrW-1:0] hist_writeback_addr;
  logic         [     SampleW-1:0] hist_writeback_data;
  logic                            hist_write;
  logic         [   HistAddrW-1:0] hist_write_addr;
  logic                            hist_a_valid;
  logic         [   HistAddrW-1:0] hist_a_addr;
  logic         [     SampleW-1:0] hist_a_data;
  logic                            hist_a_single;
  logic                            hist_a_double;
  logic                            hist_b_valid;
  read_source_e                    hist_b_source;
  logic         [   HistAddrW-1:0] hist_b_addr;
  logic         [     SampleW-1:0] hist_b_data;
  logic                            hist_b_single;
  logic                            hist_b_double;

  blw_fb_init u_init (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .blk_rst_ni  (blk_rst_ni),
      .hist_clear_o(hist_clear),
      .hist_addr_o (hist_clear_addr),
      .coef_clear_o(coef_clear),
      .coef_addr_o (coef_clear_addr),
      .busy_o      (init_busy)
  );

  assign init_busy_o = init_busy;

  blw_fb_tree u_tree (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (!hist_clear),
      .sample_valid_i(sample.valid),
      .sample_i      (sample.data),
      .req_o         (tree_req),
      .we_o          (tree_we),
      .addr_o        (tree_addr),
      .wdata_o       (tree_wdata),
      .gnt_i         (tree_gnt),
      .rdata_i       (hist_a_data),
      .write_index_o (write_index),
      .busy_o        (tree_busy)
  );

  // Pass start and pointer latch
  assign pass_start = tick.compute_tick && running_i && !init_busy && !pass_busy;

  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      streams[chan] = stream_e'(stream_sel_i[chan]);
    end
  end

  // The MAC stalls on hold, which is the scrub write-back cycle. Testbenches
  // force it to make a pass run late.
  assign hold = writeback_hold;

  blw_fb_mac u_mac (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (pass_start),
      .newest_i        (write_index - 1'b1),
      .stream_sel_i    (streams),
      .hold_i          (hold),
      .coef_req_o      (mac_coef_req),
      .coef_addr_o     (mac_coef_addr),
      .hist_req_o      (mac_hist_req),
      .hist_near_addr_o(mac_hist_near_addr),
      .hist_far_addr_o (mac_hist_far_addr),
      .coef_data_i     (coef_read_data),
      .hist_near_data_i(hist_a_data),
      .hist_far_data_i (hist_b_data),
      .out_valid_o     (out.valid),
      .out_ready_i     (out.ready),
      .out_chan_o      (out.chan),
      .out_last_o      (out.last),
      .out_data_o      (out.data),
      .busy_o          (pass_busy)
  );

  assign pass_busy_o = pass_busy;

  blw_fb_coef u_coef (
      .clk_i           (clk_i),
      .blk_rst_ni      (blk_rst_ni),
      .clear_i         (coef_clear),
      .clear_addr_i    (coef_clear_addr),
      .writeback_i     (coef_writeback),
      .writeback_addr_i(coef_writeback_addr),
      .writeback_data_i(coef_writeback_data),
      .mac_req_i       (mac_coef_req),
      .mac_addr_i      (mac_coef_addr),
      .fit_clear_i     (fit_clear),
      .fit_clear_addr_i(fit_clear_addr),
      .fit_clear_gnt_o (fit_clear_gnt),
      .host_req_i      (coef_host_req),
      .host_we_i       (host.we),
      .host_addr_i     (host.addr),
      .host_wdata_i    (host.wdata),
      .host_gnt_o      (coef_host_gnt),
      .fit_req_i       (fit_req),
      .fit_addr_i      (fit_addr),
      .fit_gnt_o       (fit_gnt),
      .scrub_req_i     (coef_scrub_req),
      .scrub_addr_i    (scrub.addr),
      .scrub_gnt_o     (coef_scrub_gnt),
      .write_o         (coef_write),
      .write_addr_o    (coef_write_addr),
      .read_valid_o    (coef_read_valid),
      .read_source_o   (coef_read_source),
      .read_addr_o     (coef_read_addr),
      .read_data_o     (coef_read_data),
      .read_single_o   (coef_read_single),
      .read_double_o   (coef_read_double)
  );

  blw_fb_hist u_hist (
      .clk_i           (clk_i),
      .blk_rst_ni      (blk_rst_ni),
      .clear_i         (hist_clear),
      .clear_addr_i    (hist_clear_addr),
      .tree_req_i      (tree_req),
      .tree_we_i       (tree_we),
      .tree_addr_i     (tree_addr),
      .tree_wdata_i    (tree_wdata),
      .tree_gnt_o      (tree_gnt),
      .writeback_i     (hist_writeback),
      .writeback_addr_i(hist_writeback_addr),
      .writeback_data_i(hist_writeback_data),
      .mac_req_i       (mac_hist_req),
      .mac_near_addr_i (mac_hist_near_addr),
      .mac_far_addr_i  (mac_hist_far_addr),
      .scrub_req_i     (hist_scrub_req),
      .scrub_addr_i    (hist_scrub_addr),
      .scrub_gnt_o     (hist_scrub_gnt),
      .write_o         (hist_write),
      .write_addr_o    (hist_write_addr),
      .a_valid_o       (hist_a_valid),
      .a_addr_o        (hist_a_addr),
      .a_data_o        (hist_a_data),
      .a_single_o      (hist_a_single),
      .a_double_o      (hist_a_double),
      .b_valid_o       (hist_b_valid),
      .b_source_o      (hist_b_source),
      .b_addr_o        (hist_b_addr),
      .b_data_o        (hist_b_data),
      .b_single_o      (hist_b_single),
      .b_double_o      (hist_b_double)
  );

  blw_fb_access u_access (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .blk_rst_ni           (blk_rst_ni),
      .init_busy_i          (init_busy),
      .hist_clear_i         (hist_clear),
      .running_i            (running_i),
      .pass_busy_i          (pass_busy),
      .fit_busy_i           (fit_busy),
      .host_req_i           (host.req),
      .host_addr_i          (host.addr),
      .host_gnt_o           (host.gnt),
      .host_rvalid_o        (host.rvalid),
      .host_rdata_o         (host.rdata),
      .host_corrected_o     (host.corrected),
      .host_uncorrectable_o (host.uncorrectable),
      .scrub_req_i          (scrub.req),
      .scrub_we_i           (scrub.we),
      .scrub_ram_i          (scrub.ram),
      .scrub_addr_i         (scrub.addr),
      .scrub_gnt_o          (scrub.gnt),
      .scrub_rvalid_o       (scrub.rvalid),
      .scrub_rdata_o        (scrub.rdata),
      .scrub_corrected_o    (scrub.corrected),
      .scrub_uncorrectable_o(scrub.uncorrectable),
      .coef_host_req_o      (coef_host_req),
      .coef_host_gnt_i      (coef_host_gnt),
      .coef_scrub_req_o     (coef_scrub_req),
      .coef_scrub_gnt_i     (coef_scrub_gnt),
      .coef_writeback_o     (coef_writeback),
      .coef_writeback_addr_o(coef_writeback_addr),
      .coef_writeback_data_o(coef_writeback_data),
      .coef_write_i         (coef_write),
      .coef_write_addr_i    (coef_write_addr),
      .coef_read_valid_i    (coef_read_valid),
      .coef_read_source_i   (coef_read_source),
      .coef_read_data_i     (coef_read_data),
      .coef_read_single_i   (coef_read_single),
      .coef_read_double_i   (coef_read_double),
      .hist_scrub_req_o     (hist_scrub_req),
      .hist_scrub_addr_o    (hist_scrub_addr),
      .hist_scrub_gnt_i     (hist_scrub_gnt),
      .hist_writeback_o     (hist_writeback),
      .hist_writeback_addr_o(hist_writeback_addr),
      .hist_writeback_data_o(hist_writeback_data),
      .hist_write_i         (hist_write),
      .hist_write_addr_i    (hist_write_addr),
      .hist_read_data_i     (hist_b_data),
      .hist_read_single_i   (hist_b_single),
      .hist_read_double_i   (hist_b_double),
      .writeback_hold_o     (writeback_hold)
  );

  assign host_write = coef_host_gnt && host.we;

  blw_fb_fit u_fit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .blk_rst_ni        (blk_rst_ni),
      .init_busy_i       (init_busy),
      .req_valid_i       (fit.req_valid),
      .req_ready_o       (fit.req_ready),
      .req_index_i       (fit.req_index),
      .rsp_valid_o       (fit.rsp_valid),
      .rsp_tap_o         (fit.rsp_tap),
      .rsp_ded_o         (fit.rsp_ded),
      .path_valid_o      (fit.path_valid),
      .path_written_o    (fit.path_written),
      .load_done_i       (fit.load_done),
      .clear_o           (fit_clear),
      .clear_addr_o      (fit_clear_addr),
      .clear_gnt_i       (fit_clear_gnt),
      .coef_req_o        (fit_req),
      .coef_addr_o       (fit_addr),
      .coef_gnt_i        (fit_gnt),
      .host_write_i      (host_write),
      .coef_write_i      (coef_write),
      .coef_write_addr_i (coef_write_addr),
      .coef_read_valid_i (coef_read_valid),
      .coef_read_source_i(coef_read_source),
      .coef_read_addr_i  (coef_read_addr),
      .coef_read_data_i  (coef_read_data),
      .coef_read_double_i(coef_read_double),
      .busy_o            (fit_busy),
      .path_error_o      (path_error),
      .path_error_index_o(path_error_index)
  );

  blw_fb_event u_event (
      .clk_i             (clk_i),
      .blk_rst_ni        (blk_rst_ni),
      .coef_valid_i      (coef_read_valid),
      .coef_source_i     (coef_read_source),
      .coef_addr_i       (coef_read_addr),
      .coef_single_i     (coef_read_single),
      .coef_double_i     (coef_read_double),
      .hist_a_valid_i    (hist_a_valid),
      .hist_a_addr_i     (hist_a_addr),
      .hist_a_single_i   (hist_a_single),
      .hist_a_double_i   (hist_a_double),
      .hist_b_valid_i    (hist_b_valid),
      .hist_b_source_i   (hist_b_source),
      .hist_b_addr_i     (hist_b_addr),
      .hist_b_single_i   (hist_b_single),
      .hist_b_double_i   (hist_b_double),
      .path_error_i      (path_error),
      .path_error_index_i(path_error_index),
      .event_valid_o     (events.valid),
      .event_ready_i     (events.ready),
      .event_o           (events.evt),
      .event_lost_o      (events.lost)
  );

  // The host port reaches the coefficient RAM only, whatever host.ram says
  logic unused_inputs;
  assign unused_inputs = ^{host.ram, tree_busy, tick.pdm_clk, tick.pdm_fall_en, tick.pdm_rise_en,
      tick.slot_tick, tick.slot_phase, tick.chip_en, tick.bit_en, tick.bt_sample_en,
      tick.playout_tick, tick.slot_count, tick.frame_count};

endmodule
