// Cycle model of the receiver output, written from its specification

module tb_rcv_model
  import blw_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      blk_rst_ni,
    input  logic                      slot_tick_i,
    input  logic                      rise_en_i,
    input  logic                      sample_valid_i,
    input  logic signed [SampleW-1:0] sample_i,
    input  logic                      active_i,
    input  logic                      mute_i,
    input  logic        [ AcMpoW-1:0] mpo_i,
    input  logic        [       15:0] ovl_window_i,
    output logic                      pdm_o,
    output logic                      en_o,
    output logic                      interp_valid_o,
    output logic signed [SampleW-1:0] interp_data_o,
    output logic signed [SampleW-1:0] modulator_input_o,
    output logic                      fault_mpo_o,
    output logic        [SampleW-1:0] mpo_magnitude_o,
    output logic                      overload_o,
    output logic                      fault_overload_o,
    output logic        [       15:0] overload_count_o,
    output logic        [ AcMpoW-1:0] mpo_limit_o
);

  // Constants as the specification gives them
  localparam longint HbTap[3] = '{78738, -16405, 3203};
  localparam longint Feedback[4][3] = '{
      '{159383552, 167772160, 176160768},
      '{9400696, 9895470, 10390243},
      '{8322858, 8760903, 9198948},
      '{4137239, 4354988, 4572738}
  };
  localparam longint Limit[4] = '{
      (longint'(1) << 32) - 1,
      (longint'(1) << 27) - 1,
      (longint'(1) << 27) - 1,
      (longint'(1) << 24) - 1
  };
  localparam int Shift[3] = '{8, 3, 3};
  localparam int BitDelay = 5;
  localparam int OverDelay = 5;
  localparam int HoldSlots = 10;

  function automatic longint sat24(longint v);
    if (v > 8388607) return 8388607;
    if (v < -8388608) return -8388608;
    return v;
  endfunction

  // Interpolator state
  longint held;
  bit fresh;
  longint hist[6];
  longint last_odd;
  logic signed [39:0] comb_prev[4];
  logic signed [39:0] z[4];
  logic signed [39:0] s[4];
  int index;
  bit pend;
  longint u_pend;
  bit pend_next;
  longint u_next;

  // Modulator state
  longint x[4];
  bit y;
  int length;
  longint in_reg;
  bit bit_line[BitDelay];
  bit over_line[OverDelay];

  // Comparator and MPO
  int mpo_taken;
  int held_mpo;
  int hold_left;
  bit check_pend;
  longint check_mag;
  bit armed;

  // Overloads
  bit seen;
  int since;
  bit since_valid;

  function automatic int limit();
    return (hold_left != 0 && held_mpo > mpo_taken) ? held_mpo : mpo_taken;
  endfunction

  task automatic clear_interp();
    held  = 0;
    fresh = 0;
    foreach (hist[i]) hist[i] = 0;
    last_odd = 0;
    foreach (comb_prev[i]) comb_prev[i] = '0;
    foreach (z[i]) z[i] = '0;
    foreach (s[i]) s[i] = '0;
    pend = 0;
    u_pend = 0;
    pend_next = 0;
    u_next = 0;
  endtask

  task automatic clear_modulator();
    foreach (x[i]) x[i] = 0;
    y = 0;
    length = 20;
    in_reg = 0;
    foreach (bit_line[i]) bit_line[i] = 0;
    foreach (over_line[i]) over_line[i] = 0;
  endtask

  task automatic clear_checks();
    mpo_taken = 0;
    held_mpo = 0;
    hold_left = 0;
    check_pend = 0;
    check_mag = 0;
    armed = 1;
    seen = 0;
    since = 0;
    since_valid = 0;
  endtask

  // One slot of the half-band, linear stage and combs
  task automatic run_slot(longint take);
    longint v0;
    longint v1;
    longint w[4];
    logic signed [39:0] c;
    logic signed [39:0] d;
    for (int i = 5; i > 0; i--) hist[i] = hist[i-1];
    hist[0] = take;
    v0 = HbTap[0] * (hist[2] + hist[3]) + HbTap[1] * (hist[1] + hist[4])
        + HbTap[2] * (hist[0] + hist[5]);
    v0 = sat24((v0 + (longint'(1) << 16)) >>> 17);
    v1 = hist[2];
    w[0] = (v0 + last_odd + 1) >>> 1;
    w[1] = v0;
    w[2] = (v1 + v0 + 1) >>> 1;
    w[3] = v1;
    last_odd = v1;
    for (int j = 0; j < 4; j++) begin
      c = 40'(w[j]);
      for (int k = 0; k < 4; k++) begin
        d = c - comb_prev[k];
        comb_prev[k] = c;
        c = d;
      end
      z[j] = c;
    end
  endtask

  // One modulator update, closing the bit that ends now
  task automatic close_bit(output bit over);
    int weight;
    int sign;
    longint next[4];
    weight = (length <= 19) ? 0 : (length >= 21) ? 2 : 1;
    sign = y ? 1 : -1;
    next[0] = x[0] + 20 * in_reg + longint'(weight - 1) * in_reg - sign * Feedback[0][weight];
    for (int j = 1; j < 4; j++) begin
      next[j] = x[j] + (x[j-1] >>> Shift[j-1]) - sign * Feedback[j][weight];
    end
    over = 0;
    for (int j = 0; j < 4; j++) begin
      if (next[j] > Limit[j] || next[j] < -Limit[j]) over = 1;
    end
    for (int j = 0; j < 4; j++) x[j] = over ? 0 : next[j];
    y = (x[3] >= 0);
  endtask

  initial begin
    clear_interp();
    clear_modulator();
    clear_checks();
    index = 0;
    pdm_o = 0;
    en_o = 0;
    interp_valid_o = 0;
    interp_data_o = 0;
    modulator_input_o = 0;
    fault_mpo_o = 0;
    mpo_magnitude_o = 0;
    overload_o = 0;
    fault_overload_o = 0;
    overload_count_o = 0;
    mpo_limit_o = 0;
  end

  always @(posedge clk_i) begin
    bit muted;
    bit clear;
    bit over;
    bit over_now;
    bit overload_slot;
    bit excess;
    longint take;
    longint delivered;
    bit deliver;
    int window;
    int next_since;
    if (!rst_ni) begin
      clear_interp();
      clear_modulator();
      clear_checks();
      index = 0;
      en_o <= 0;
      pdm_o <= 0;
      interp_valid_o <= 0;
      interp_data_o <= 0;
      modulator_input_o <= 0;
      fault_mpo_o <= 0;
      overload_o <= 0;
      fault_overload_o <= 0;
      mpo_limit_o <= 0;
    end else begin
      muted = active_i && mute_i;
      clear = !active_i || muted;

      // Driver enable
      if (!active_i) en_o <= 0;
      else if (slot_tick_i) en_o <= !mute_i;

      // Values that leave this cycle's registers
      over_now  = over_line[OverDelay-1];
      deliver   = pend;
      delivered = u_pend;

      // Interpolator
      if (clear) begin
        clear_interp();
      end else begin
        take = fresh ? held : 0;
        if (sample_valid_i) begin
          held  = sample_i;
          fresh = 1;
        end else if (slot_tick_i) begin
          fresh = 0;
        end
        pend = pend_next;
        u_pend = u_next;
        pend_next = 0;
        if (slot_tick_i) run_slot(take);
        if (rise_en_i) begin
          logic signed [39:0] e;
          logic signed [39:0] old[4];
          e = ((index % 32) == 4) ? z[index/32] : '0;
          old = s;
          s[0] = old[0] + e;
          for (int k = 1; k < 4; k++) s[k] = old[k] + old[k-1];
          u_next = sat24((longint'(s[3]) + (longint'(1) << 14)) >>> 15);
          pend_next = 1;
        end
      end
      if (slot_tick_i) index = 0;
      else if (rise_en_i) index = (index + 1) % 128;
      interp_valid_o <= deliver && !clear;
      if (clear) interp_data_o <= 0;
      else if (deliver) interp_data_o <= delivered;

      // Modulator
      if (!active_i) begin
        clear_modulator();
        pdm_o <= 0;
      end else begin
        pdm_o <= bit_line[BitDelay-1];
        for (int i = BitDelay - 1; i > 0; i--) bit_line[i] = bit_line[i-1];
        for (int i = OverDelay - 1; i > 0; i--) over_line[i] = over_line[i-1];
        over_line[0] = 0;
        if (rise_en_i) begin
          close_bit(over);
          over_line[0] = over;
        end
        bit_line[0] = y;
        if (rise_en_i) length = 1;
        else if (length != 21) length++;
      end
      // The input register takes what the interpolator delivered before this edge
      if (!active_i || muted) in_reg = 0;
      else if (interp_valid_o) in_reg = interp_data_o;
      modulator_input_o <= in_reg;

      // Comparator
      excess = 0;
      if (!active_i) begin
        clear_checks();
      end else begin
        excess = check_pend && armed && (check_mag > (longint'(limit()) << 7));
        if (excess) mpo_magnitude_o <= check_mag;
        check_pend = interp_valid_o;
        if (interp_valid_o) begin
          check_mag = (interp_data_o < 0) ? -longint'(interp_data_o) : longint'(interp_data_o);
        end
        if (slot_tick_i) armed = 1;
        else if (excess) armed = 0;
        if (int'(mpo_i) != mpo_taken) begin
          if (!(hold_left != 0 && held_mpo > mpo_taken)) held_mpo = mpo_taken;
          mpo_taken = mpo_i;
          hold_left = HoldSlots;
        end else if (slot_tick_i && hold_left != 0) begin
          hold_left--;
        end
      end
      fault_mpo_o <= excess;
      mpo_limit_o <= active_i ? limit() : 0;

      // Overloads
      overload_slot = 0;
      if (active_i) begin
        overload_slot = slot_tick_i && (seen || over_now);
        window = (ovl_window_i == 0) ? 1 : ovl_window_i;
        next_since = (since == 131071) ? since : since + 1;
        fault_overload_o <= overload_slot && since_valid && next_since <= window;
        if (slot_tick_i) begin
          seen = 0;
          if (overload_slot) begin
            since = 0;
            since_valid = 1;
          end else begin
            since = next_since;
          end
        end else if (over_now) begin
          seen = 1;
        end
        if (overload_slot && overload_count_o != 16'hffff) overload_count_o <= overload_count_o + 1;
      end else begin
        fault_overload_o <= 0;
      end
      overload_o <= overload_slot;
    end

    // Like AC_COUNTS, the count is cleared by the block reset alone
    if (!blk_rst_ni) overload_count_o <= 0;
  end

endmodule
