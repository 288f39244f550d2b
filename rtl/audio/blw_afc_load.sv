// Fitted-path loader of the feedback cancellers. It reads the 64 words of one
// microphone through the coefficient RAM's fit port, writes them into the tap
// store's fitted copy as they come, and reports the outcome, which the sequencer
// applies at its next start. A microphone whose outcome waits is not loaded again
// until then, so the fitted copy never changes under a pending apply.

module blw_afc_load
  import blw_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic          [   AfcMics-1:0] request_i,
    input  logic          [   AfcMics-1:0] apply_i,
    output logic          [   AfcMics-1:0] loading_o,
    output logic          [   AfcMics-1:0] ended_o,
    output logic          [   AfcMics-1:0] ok_o,
    output logic                           fail_o,
    output logic                           fail_mic_o,
    output logic                           fit_write_o,
    output logic                           fit_mic_o,
    output logic          [AfcTapIdxW-1:0] fit_tap_o,
    output logic signed   [   AfcTapW-1:0] fit_value_o,
           blw_fit_if.afc                  fit
);

  localparam int unsigned CountW = AfcTapIdxW + 1;

  typedef enum logic {
    LoadIdle,
    LoadRead
  } load_state_e;

  load_state_e state_q;
  logic mic_q;
  logic [CountW-1:0] sent_q;
  logic [AfcTapIdxW-1:0] received_q;
  logic bad_q;
  logic [AfcMics-1:0] pending_q;
  logic [AfcMics-1:0] ended_q;
  logic [AfcMics-1:0] ok_q;
  logic [AfcMics-1:0] done_q;
  logic fail_q;
  logic fail_mic_q;

  logic [AfcMics-1:0] startable;
  logic start;
  logic start_mic;
  logic last_response;
  logic response_bad;

  // Mic 0 first, never over an outcome that waits for its apply
  assign startable = pending_q & ~ended_q;
  assign start = (state_q == LoadIdle) && (startable != '0);
  assign start_mic = !startable[0];

  assign last_response = (state_q == LoadRead) && fit.rsp_valid
      && (received_q == AfcTapIdxW'(AfcTaps - 1));
  assign response_bad = bad_q || fit.rsp_ded;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= LoadIdle;
      mic_q <= 1'b0;
      sent_q <= '0;
      received_q <= '0;
      bad_q <= 1'b0;
      pending_q <= '0;
      ended_q <= '0;
      ok_q <= '0;
      done_q <= '0;
      fail_q <= 1'b0;
      fail_mic_q <= 1'b0;
    end else begin
      done_q <= '0;
      fail_q <= 1'b0;

      // Start, or refuse at once on a path already marked bad
      if (start) begin
        mic_q <= start_mic;
        sent_q <= '0;
        received_q <= '0;
        bad_q <= 1'b0;
        if (fit.path_valid[start_mic]) begin
          state_q <= LoadRead;
        end else begin
          ended_q[start_mic] <= 1'b1;
          ok_q[start_mic] <= 1'b0;
          done_q[start_mic] <= 1'b1;
          fail_q <= 1'b1;
          fail_mic_q <= start_mic;
        end
      end

      // Requests and responses
      if (state_q == LoadRead) begin
        if (fit.req_valid && fit.req_ready) begin
          sent_q <= sent_q + 1'b1;
        end
        if (fit.rsp_valid) begin
          received_q <= received_q + 1'b1;
          bad_q <= response_bad;
        end
        if (last_response) begin
          state_q <= LoadIdle;
          ended_q[mic_q] <= 1'b1;
          ok_q[mic_q] <= !response_bad;
          done_q[mic_q] <= 1'b1;
          fail_q <= response_bad;
          fail_mic_q <= mic_q;
        end
      end

      // Apply, then new requests
      for (int unsigned m = 0; m < AfcMics; m++) begin
        if (apply_i[m]) begin
          ended_q[m] <= 1'b0;
        end
        if (start && (start_mic == m[0])) begin
          pending_q[m] <= request_i[m];
        end else if (request_i[m]) begin
          pending_q[m] <= 1'b1;
        end
      end
    end
  end

  assign fit.req_valid = (state_q == LoadRead) && (sent_q < CountW'(AfcTaps));
  assign fit.req_index = {mic_q, sent_q[AfcTapIdxW-1:0]};
  assign fit.load_done = done_q;

  assign fit_write_o = (state_q == LoadRead) && fit.rsp_valid;
  assign fit_mic_o = mic_q;
  assign fit_tap_o = received_q;
  assign fit_value_o = fit.rsp_tap;

  assign loading_o = pending_q | ((state_q == LoadRead) ? (AfcMics'(1) << mic_q) : '0);
  assign ended_o = ended_q;
  assign ok_o = ok_q;
  assign fail_o = fail_q;
  assign fail_mic_o = fail_mic_q;

endmodule
