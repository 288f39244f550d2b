// Flat-port shell around the canceller's fitted-path loader for the equivalence proof

module afc_load_flat
  import blw_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [   AfcMics-1:0] request_i,
    input  logic        [   AfcMics-1:0] apply_i,
    output logic        [   AfcMics-1:0] loading_o,
    output logic        [   AfcMics-1:0] ended_o,
    output logic        [   AfcMics-1:0] ok_o,
    output logic                         fail_o,
    output logic                         fail_mic_o,
    output logic                         fit_write_o,
    output logic                         fit_mic_o,
    output logic        [AfcTapIdxW-1:0] fit_tap_o,
    output logic signed [   AfcTapW-1:0] fit_value_o,
    output logic                         req_valid_o,
    input  logic                         req_ready_i,
    output logic        [$clog2(FitPathWords)-1:0] req_index_o,
    input  logic                         rsp_valid_i,
    input  logic signed [   AfcTapW-1:0] rsp_tap_i,
    input  logic                         rsp_ded_i,
    input  logic        [   AfcMics-1:0] path_valid_i,
    input  logic        [   AfcMics-1:0] path_written_i,
    output logic        [   AfcMics-1:0] load_done_o
);

  blw_fit_if fit ();

  assign req_valid_o       = fit.req_valid;
  assign fit.req_ready     = req_ready_i;
  assign req_index_o       = fit.req_index;
  assign fit.rsp_valid     = rsp_valid_i;
  assign fit.rsp_tap       = rsp_tap_i;
  assign fit.rsp_ded       = rsp_ded_i;
  assign fit.path_valid    = path_valid_i;
  assign fit.path_written  = path_written_i;
  assign load_done_o       = fit.load_done;

  blw_afc_load u_load (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .request_i  (request_i),
      .apply_i    (apply_i),
      .loading_o  (loading_o),
      .ended_o    (ended_o),
      .ok_o       (ok_o),
      .fail_o     (fail_o),
      .fail_mic_o (fail_mic_o),
      .fit_write_o(fit_write_o),
      .fit_mic_o  (fit_mic_o),
      .fit_tap_o  (fit_tap_o),
      .fit_value_o(fit_value_o),
      .fit        (fit)
  );

endmodule
