// Fitted feedback path reads, canceller to the coefficient RAM

interface blw_fit_if;
  import blw_pkg::*;

  localparam int unsigned IndexW = $clog2(FitPathWords);

  // Requests are taken in MAC-idle cycles, responses come back in request order
  logic                       req_valid;
  logic                       req_ready;
  logic [IndexW-1:0]          req_index;
  logic                       rsp_valid;
  logic signed [AfcTapW-1:0]  rsp_tap;
  logic                       rsp_ded;
  // Per microphone, no word of the path holds a known double-bit error
  logic [AfcMics-1:0]         path_valid;
  // Per microphone, the host wrote a word of the path since the last load
  logic [AfcMics-1:0]         path_written;
  logic [AfcMics-1:0]         load_done;

  modport afc(
      output req_valid,
      input req_ready,
      output req_index,
      input rsp_valid,
      input rsp_tap,
      input rsp_ded,
      input path_valid,
      input path_written,
      output load_done
  );

  modport ram(
      input req_valid,
      output req_ready,
      input req_index,
      output rsp_valid,
      output rsp_tap,
      output rsp_ded,
      output path_valid,
      output path_written,
      input load_done
  );
endinterface
