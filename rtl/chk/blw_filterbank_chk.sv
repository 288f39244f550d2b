// Assertions on blw_filterbank

module blw_filterbank_chk
  import blw_pkg::*;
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
    input logic                       host_gnt_i,
    input logic                       host_rvalid_i,
    input logic                       scrub_req_i,
    input logic                       scrub_we_i,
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
  assert property (@(posedge clk_i) disable iff (!blk_rst_ni)
      host_gnt_i |-> !running_i && !pass_busy_i && !init_busy_i && rst_ni)
  else $error("%m: host granted while running, in a pass, sweeping or in reset");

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
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .blk_rst_ni       (blk_rst_ni),
    .compute_tick_i   (tick.compute_tick),
    .running_i        (running_i),
    .init_busy_i      (init_busy),
    .sample_valid_i   (sample.valid),
    .tree_busy_i      (tree_busy),
    .pass_start_i     (pass_start),
    .pass_busy_i      (pass_busy),
    .out_valid_i      (out.valid),
    .out_ready_i      (out.ready),
    .out_chan_i       (out.chan),
    .out_last_i       (out.last),
    .out_data_i       (out.data),
    .host_req_i       (host.req),
    .host_ram_i       (host.ram),
    .host_we_i        (host.we),
    .host_gnt_i       (host.gnt),
    .host_rvalid_i    (host.rvalid),
    .scrub_req_i      (scrub.req),
    .scrub_we_i       (scrub.we),
    .scrub_gnt_i      (scrub.gnt),
    .scrub_rvalid_i   (scrub.rvalid),
    .hist_scrub_gnt_i (hist_scrub_gnt),
    .hist_scrub_addr_i(hist_scrub_addr),
    .hist_write_i     (hist_write),
    .hist_write_addr_i(hist_write_addr),
    .mac_req_i        (mac_coef_req),
    .tree_gnt_i       (tree_gnt),
    .hist_writeback_i (hist_writeback),
    .coef_clear_i     (coef_clear),
    .coef_writeback_i (coef_writeback),
    .hold_i           (hold),
    .event_valid_i    (events.valid),
    .event_ready_i    (events.ready),
    .event_i          (events.evt)
);
