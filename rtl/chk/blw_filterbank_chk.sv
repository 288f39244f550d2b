// Assertions on blw_filterbank

module blw_filterbank_chk
  import blw_pkg::*;
  import blw_fb_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       blk_rst_ni,
    input logic                       compute_tick_i,
    input logic                       running_i,
    input logic                       init_busy_i,
    input logic                       sample_valid_i,
    input logic                       tree_busy_i,
    input logic                       pass_start_i,
    input logic                       pass_busy_i,
    input logic                       out_valid_i,
    input logic                       out_ready_i,
    input logic       [    ChanW-1:0] out_chan_i,
    input logic                       out_last_i,
    input fb_result_t                 out_data_i,
    input logic                       host_req_i,
    input ram_id_e                    host_ram_i,
    input logic                       host_we_i,
    input logic       [CoefAddrW-1:0] host_addr_i,
    input logic                       host_gnt_i,
    input logic                       host_rvalid_i,
    input logic                       scrub_req_i,
    input logic                       scrub_we_i,
    input ram_id_e                    scrub_ram_i,
    input logic       [CoefAddrW-1:0] scrub_addr_i,
    input logic                       scrub_gnt_i,
    input logic                       scrub_rvalid_i,
    input logic                       hist_scrub_gnt_i,
    input logic       [HistAddrW-1:0] hist_scrub_addr_i,
    input logic                       hist_write_i,
    input logic       [HistAddrW-1:0] hist_write_addr_i,
    input logic                       mac_req_i,
    input logic                       tree_gnt_i,
    input logic                       hist_writeback_i,
    input logic                       coef_clear_i,
    input logic                       coef_writeback_i,
    input logic                       hold_i,
    input logic                       fit_busy_i,
    input logic                       fit_req_valid_i,
    input logic                       fit_req_ready_i,
    input logic       [FitIndexW-1:0] fit_req_index_i,
    input logic                       fit_rsp_valid_i,
    input logic       [  AfcMics-1:0] fit_path_valid_i,
    input logic       [  AfcMics-1:0] fit_path_written_i,
    input logic       [  AfcMics-1:0] fit_load_done_i,
    input logic                       mark_set_i,
    input logic       [FitIndexW-1:0] mark_index_i,
    input logic                       write_fit_i,
    input logic       [FitIndexW-1:0] write_index_i,
    input logic                       host_write_i,
    input logic                       event_valid_i,
    input logic                       event_ready_i,
    input event_t                     event_i
);

  localparam logic [ChanW-1:0] LastChan = ChanW'(NumChannels - 1);

  logic [ChanW-1:0] expected_chan_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expected_chan_q <= '0;
    end else if (out_valid_i && out_ready_i) begin
      expected_chan_q <= out_last_i ? '0 : out_chan_i + 1'b1;
    end
  end

  // Channel stream
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_i && !out_ready_i |=> out_valid_i && $stable(
      {out_chan_i, out_last_i, out_data_i}
  ))
  else $error("%m: result changed or dropped while waiting for ready");

  a_out_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i |-> out_chan_i == expected_chan_q)
  else $error("%m: channel %0d out of order, expected %0d", out_chan_i, expected_chan_q);

  a_out_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_i |-> out_last_i == (out_chan_i == LastChan))
  else $error("%m: last flag wrong on channel %0d", out_chan_i);

  // Passes
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_start_i |-> !pass_busy_i && !init_busy_i)
  else $error("%m: pass started while a pass or the sweep runs");

  // A tick that meets a busy pass starts nothing. It happens only when a pass
  // runs late, which the overrun rule outside reports.
  c_tick_in_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      compute_tick_i && running_i && !init_busy_i && pass_busy_i);

  a_sample_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sample_valid_i |-> !tree_busy_i)
  else $error("%m: sample arrived while the tree was still busy");

  a_mac_unopposed :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      mac_req_i |-> !coef_clear_i && !coef_writeback_i && !hist_writeback_i && !hold_i)
  else $error("%m: MAC read collides with a sweep or write-back");

  a_tree_outside_mac :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni) tree_gnt_i |-> !mac_req_i)
  else $error("%m: tree granted port a in a MAC read cycle");

  // Host port
  a_host_ram :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni) host_req_i |-> host_ram_i == RamCoef)
  else $error("%m: host request for a RAM other than the coefficients");

  a_host_idle :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni) host_gnt_i && !is_fit_word(
      host_addr_i
  ) |-> !running_i && !pass_busy_i && !init_busy_i && rst_ni)
  else $error("%m: host granted a filter tap while running, in a pass, sweeping or in reset");

  a_host_fit_idle :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni) host_gnt_i && is_fit_word(
      host_addr_i
  ) |-> !mac_req_i && !coef_writeback_i && !init_busy_i && !fit_busy_i && rst_ni)
  else $error("%m: host granted a fitted word in a MAC cycle, while sweeping or in reset");

  a_host_range :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      host_req_i |-> int'(host_addr_i) < CoefWords)
  else $error("%m: host address %0d beyond the coefficient RAM", host_addr_i);

  a_host_gnt_req :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni) host_gnt_i |-> host_req_i)
  else $error("%m: host grant without a request");

  a_host_answer :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      host_gnt_i && !host_we_i |-> ##2 host_rvalid_i)
  else $error("%m: host read not answered two cycles after its grant");

  // Scrub port
  a_scrub_read_only :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni) scrub_req_i |-> !scrub_we_i)
  else $error("%m: scrub write request; the scrub port takes reads only");

  a_scrub_answer :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni) scrub_gnt_i |-> ##2 scrub_rvalid_i)
  else $error("%m: scrub read not answered two cycles after its grant");

  a_scrub_idle :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      scrub_gnt_i |-> !pass_busy_i && !init_busy_i && rst_ni)
  else $error("%m: scrub granted in a pass, while sweeping or in reset");

  a_scrub_range :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      scrub_req_i && scrub_ram_i == RamCoef |-> int'(scrub_addr_i) < CoefWords)
  else $error("%m: scrub address %0d beyond the coefficient RAM", scrub_addr_i);

  a_scrub_fit_swept :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      scrub_gnt_i && scrub_ram_i == RamCoef && is_fit_word(
      scrub_addr_i
  ) |-> !fit_busy_i)
  else $error("%m: scrub read of a fitted word before the fitted paths were swept");

  // Canceller port. The grant takes only cycles the MAC leaves free, so a pass
  // keeps its schedule whatever the canceller asks.
  a_fit_mac_idle :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      fit_req_ready_i |-> !mac_req_i && !coef_writeback_i && !init_busy_i && !fit_busy_i && rst_ni)
  else $error("%m: canceller granted in a MAC cycle, while sweeping or in reset");

  a_fit_gnt_req :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni) fit_req_ready_i |-> fit_req_valid_i)
  else $error("%m: canceller grant without a request");

  a_fit_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fit_req_valid_i && fit_req_ready_i ##1 rst_ni |-> ##1 fit_rsp_valid_i)
  else $error("%m: canceller read not answered two cycles after its grant");

  a_fit_no_extra :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fit_rsp_valid_i |-> $past(
      fit_req_valid_i && fit_req_ready_i, 2
  ))
  else $error("%m: canceller response without a request two cycles before");

  // Bad marks and the path flags move only for their causes
  for (genvar mic = 0; mic < AfcMics; mic++) begin : g_mic
    a_path_invalid :
    assert property (@(posedge clk_i) disable iff (!blk_rst_ni) $fell(
        fit_path_valid_i[mic]
    ) |-> $past(
        mark_set_i && mark_index_i[FitIndexW-1] == 1'(mic)
    ))
    else $error("%m: path %0d invalid without a double error", mic);

    a_path_repaired :
    assert property (@(posedge clk_i) disable iff (!blk_rst_ni) $rose(
        fit_path_valid_i[mic]
    ) |-> $past(
        write_fit_i && write_index_i[FitIndexW-1] == 1'(mic)
    ))
    else $error("%m: path %0d valid again without a write", mic);

    a_written_set :
    assert property (@(posedge clk_i) disable iff (!blk_rst_ni) $rose(
        fit_path_written_i[mic]
    ) |-> $past(
        host_write_i && write_fit_i && write_index_i[FitIndexW-1] == 1'(mic)
    ))
    else $error("%m: path %0d marked written without a host write", mic);

    a_written_clear :
    assert property (@(posedge clk_i) disable iff (!blk_rst_ni) $fell(
        fit_path_written_i[mic]
    ) |-> $past(
        fit_load_done_i[mic]
    ))
    else $error("%m: path %0d written flag cleared without a load", mic);
  end

  a_tree_fit_quiet :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      event_valid_i && event_i.code == EvFaultRamDed && event_i.arg[EventArgW-1-:2] == RamCoef
      |-> !is_fit_word(
      event_i.arg[CoefAddrW-1:0]
  ))
  else $error("%m: electric fault for fitted word %0d", event_i.arg[CoefAddrW-1:0]);

  c_fit_in_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fit_req_ready_i && pass_busy_i);

  c_fit_wait_mac :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fit_req_valid_i && mac_req_i);

  c_host_fit_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) host_gnt_i && host_we_i && running_i
      && is_fit_word(
      host_addr_i
  ));

  c_written_in_load :
  cover property (@(posedge clk_i) disable iff (!blk_rst_ni)
      host_write_i && write_fit_i && fit_req_valid_i);

  a_scrub_tree :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      hist_scrub_gnt_i && hist_write_i |-> hist_scrub_addr_i != hist_write_addr_i)
  else $error("%m: scrub read of history word %0d while the tree writes it", hist_write_addr_i);

  // Events
  a_event_stable :
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      event_valid_i && !event_ready_i |=> event_valid_i && $stable(
      event_i
  ))
  else $error("%m: event changed or withdrawn before it was taken");

  c_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i && !out_ready_i);

  c_scrub_delayed :
  cover property (@(posedge clk_i) disable iff (!blk_rst_ni)
      scrub_req_i && !scrub_gnt_i && hist_write_i && !pass_busy_i && !init_busy_i);

endmodule

bind blw_filterbank blw_filterbank_chk u_blw_filterbank_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .blk_rst_ni        (blk_rst_ni),
    .compute_tick_i    (tick.compute_tick),
    .running_i         (running_i),
    .init_busy_i       (init_busy),
    .sample_valid_i    (sample.valid),
    .tree_busy_i       (tree_busy),
    .pass_start_i      (pass_start),
    .pass_busy_i       (pass_busy),
    .out_valid_i       (out.valid),
    .out_ready_i       (out.ready),
    .out_chan_i        (out.chan),
    .out_last_i        (out.last),
    .out_data_i        (out.data),
    .host_req_i        (host.req),
    .host_ram_i        (host.ram),
    .host_we_i         (host.we),
    .host_addr_i       (host.addr),
    .host_gnt_i        (host.gnt),
    .host_rvalid_i     (host.rvalid),
    .scrub_req_i       (scrub.req),
    .scrub_we_i        (scrub.we),
    .scrub_ram_i       (scrub.ram),
    .scrub_addr_i      (scrub.addr),
    .scrub_gnt_i       (scrub.gnt),
    .scrub_rvalid_i    (scrub.rvalid),
    .hist_scrub_gnt_i  (hist_scrub_gnt),
    .hist_scrub_addr_i (hist_scrub_addr),
    .hist_write_i      (hist_write),
    .hist_write_addr_i (hist_write_addr),
    .mac_req_i         (mac_coef_req),
    .tree_gnt_i        (tree_gnt),
    .hist_writeback_i  (hist_writeback),
    .coef_clear_i      (coef_clear),
    .coef_writeback_i  (coef_writeback),
    .hold_i            (hold),
    .fit_busy_i        (fit_busy),
    .fit_req_valid_i   (fit.req_valid),
    .fit_req_ready_i   (fit.req_ready),
    .fit_req_index_i   (fit.req_index),
    .fit_rsp_valid_i   (fit.rsp_valid),
    .fit_path_valid_i  (fit.path_valid),
    .fit_path_written_i(fit.path_written),
    .fit_load_done_i   (fit.load_done),
    .mark_set_i        (u_fit.mark_set),
    .mark_index_i      (u_fit.error_index_q),
    .write_fit_i       (u_fit.write_fit),
    .write_index_i     (u_fit.write_index),
    .host_write_i      (host_write),
    .event_valid_i     (events.valid),
    .event_ready_i     (events.ready),
    .event_i           (events.evt)
);
