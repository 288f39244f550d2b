// Tap store of both feedback cancellers: adapted taps, fitted copies, the rounded
// tap update and the distance check against the fitted path. A load that ends is
// applied to all 64 taps of its microphone in one cycle.

module blw_afc_taps
  import blw_pkg::*;
#(
    parameter int unsigned UpdateW = 34
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Multiplier operand
    input  logic                         read_mic_i,
    input  logic        [AfcTapIdxW-1:0] read_tap_i,
    output logic signed [   AfcTapW-1:0] read_value_o,
    // Update, already shifted by one bit less than its rounding shift
    input  logic                         update_valid_i,
    input  logic                         update_mic_i,
    input  logic        [AfcTapIdxW-1:0] update_tap_i,
    input  logic signed [   UpdateW-1:0] update_i,
    input  logic        [          15:0] bound_i,
    output logic                         distance_hit_o,
    output logic                         distance_mic_o,
    // Fitted copy, written by the loader
    input  logic                         fit_write_i,
    input  logic                         fit_mic_i,
    input  logic        [AfcTapIdxW-1:0] fit_tap_i,
    input  logic signed [   AfcTapW-1:0] fit_value_i,
    input  logic        [   AfcMics-1:0] apply_ok_i,
    input  logic        [   AfcMics-1:0] apply_fail_i,
    // Host read-back
    input  logic        [  AfcTapIdxW:0] tap_index_i,
    output logic signed [   AfcTapW-1:0] tap_value_o
);

  localparam int unsigned SumW = UpdateW + 1;
  localparam int unsigned DistW = AfcTapW + 1;
  localparam int unsigned BoundShift = 8;

  typedef logic signed [AfcTapW-1:0] tap_t;

  tap_t taps_q[AfcMics][AfcTaps];
  tap_t fitted_q[AfcMics][AfcTaps];

  logic signed [SumW-1:0] update_sum;
  tap_t tap_new;
  logic check_valid_q;
  logic check_mic_q;
  tap_t check_tap_q;
  tap_t check_fit_q;
  logic signed [DistW-1:0] distance;
  logic signed [DistW-1:0] limit;
  tap_t tap_value_q;

  assign read_value_o = taps_q[read_mic_i][read_tap_i];

  // Rounded update
  // The lowest bit of the pre-shifted update is the rounding half and rides on the
  // adder as its carry in.
  assign update_sum = SumW'(taps_q[update_mic_i][update_tap_i]) + SumW'(update_i >>> 1)
      + SumW'($signed(
      {1'b0, update_i[0]}
  ));

  always_comb begin
    if (update_sum > SumW'(2 ** (AfcTapW - 1) - 1)) begin
      tap_new = {1'b0, {(AfcTapW - 1) {1'b1}}};
    end else if (update_sum < -SumW'(2 ** (AfcTapW - 1))) begin
      tap_new = {1'b1, {(AfcTapW - 1) {1'b0}}};
    end else begin
      tap_new = update_sum[AfcTapW-1:0];
    end
  end

  // Taps and fitted copies
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned m = 0; m < AfcMics; m++) begin
        for (int unsigned k = 0; k < AfcTaps; k++) begin
          taps_q[m][k]   <= '0;
          fitted_q[m][k] <= '0;
        end
      end
    end else begin
      if (update_valid_i) begin
        taps_q[update_mic_i][update_tap_i] <= tap_new;
      end
      if (fit_write_i) begin
        fitted_q[fit_mic_i][fit_tap_i] <= fit_value_i;
      end
      for (int unsigned m = 0; m < AfcMics; m++) begin
        if (apply_ok_i[m]) begin
          for (int unsigned k = 0; k < AfcTaps; k++) begin
            taps_q[m][k] <= fitted_q[m][k];
          end
        end else if (apply_fail_i[m]) begin
          for (int unsigned k = 0; k < AfcTaps; k++) begin
            taps_q[m][k]   <= '0;
            fitted_q[m][k] <= '0;
          end
        end
      end
    end
  end

  // Distance check
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_mic_q   <= 1'b0;
      check_tap_q   <= '0;
      check_fit_q   <= '0;
    end else begin
      check_valid_q <= update_valid_i;
      check_mic_q   <= update_mic_i;
      check_tap_q   <= tap_new;
      check_fit_q   <= fitted_q[update_mic_i][update_tap_i];
    end
  end

  assign distance = DistW'(check_tap_q) - DistW'(check_fit_q);
  assign limit = DistW'({bound_i, BoundShift'(0)});
  assign distance_hit_o = check_valid_q && (bound_i != '0)
      && ((distance > limit) || (distance < -limit));
  assign distance_mic_o = check_mic_q;

  // Read-back
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tap_value_q <= '0;
    end else begin
      tap_value_q <= taps_q[tap_index_i[AfcTapIdxW]][tap_index_i[AfcTapIdxW-1:0]];
    end
  end

  assign tap_value_o = tap_value_q;

endmodule
