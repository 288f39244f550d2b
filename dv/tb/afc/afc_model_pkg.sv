// Bit-true model of the feedback cancellers, written from the canceller's specification

package afc_model_pkg;

  localparam int Mics = 2;
  localparam int Taps = 64;
  localparam int RefDepth = 128;
  localparam longint SampleMax = (64'sd1 <<< 23) - 1;
  localparam longint SampleMin = -(64'sd1 <<< 23);

  typedef struct {
    bit active;
    bit adapt;
    bit freeze;
    bit mute;
    bit restart;
    bit map_valid;
    bit bank;
    bit [1:0] path_written;
    int bulk;
    int mu;
    int bound;
    int hold;
    int margin;
  } conditions_t;

  typedef struct {
    int code;
    int arg;
    int window;
  } model_event_t;

  function automatic longint sat24(longint value);
    if (value > SampleMax) return SampleMax;
    if (value < SampleMin) return SampleMin;
    return value;
  endfunction

  function automatic longint round_shift(longint value, int shift);
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int recip_table(int index);
    return int'($floor(32768.0 / (1.0 + (index + 0.5) / 16.0) + 0.5));
  endfunction

  // Mantissa of blw_exp2 for a fraction 0 .. 4095, from the library's definition
  function automatic longint exp2_mantissa(int fraction);
    longint point_low;
    longint point_high;
    longint value;
    int segment;
    int position;
    segment = fraction >> 6;
    position = fraction & 63;
    point_low = longint'($floor((2.0 ** 20) * (2.0 ** (real'(segment) / 64.0)) + 0.5));
    point_high = longint'($floor((2.0 ** 20) * (2.0 ** (real'(segment + 1) / 64.0)) + 0.5));
    value = point_low + (((point_high - point_low) * position) >>> 6);
    return (value + 16) >>> 5;
  endfunction

  class afc_model;
    longint taps[Mics][Taps];
    longint fitted[Mics][Taps];
    longint history[RefDepth];
    int write_index;
    longint estimate[Mics];
    longint mic_kept[Mics];
    longint estimate_kept[Mics];
    longint error_kept[Mics];
    longint estimate_power[Mics];
    longint mic_power[Mics];
    int run[Mics];
    bit path_ok[Mics];
    bit adapting[Mics];
    bit active_last;
    bit map_seen;
    bit bank_last;
    int sequence_count;
    // Loads asked for in the last sequence, applied at the next one
    bit load_asked[Mics];
    bit load_outcome_ok[Mics];
    longint load_words[Mics][Taps];
    model_event_t events[$];
    int guard_resets;
    int restarts;
    int faults;

    function new();
      reset();
    endfunction

    function void reset();
      for (int m = 0; m < Mics; m++) begin
        for (int k = 0; k < Taps; k++) begin
          taps[m][k] = 0;
          fitted[m][k] = 0;
          load_words[m][k] = 0;
        end
        estimate[m] = 0;
        mic_kept[m] = 0;
        estimate_kept[m] = 0;
        error_kept[m] = 0;
        estimate_power[m] = 0;
        mic_power[m] = 0;
        run[m] = 0;
        path_ok[m] = 0;
        adapting[m] = 0;
        load_asked[m] = 0;
        load_outcome_ok[m] = 0;
      end
      for (int i = 0; i < RefDepth; i++) history[i] = 0;
      write_index = 0;
      active_last = 0;
      map_seen = 0;
      bank_last = 0;
    endfunction

    function longint subtract(int m, longint mic, bit active);
      longint out;
      out = active ? sat24(mic - estimate[m]) : mic;
      mic_kept[m] = mic;
      estimate_kept[m] = estimate[m];
      error_kept[m] = out;
      return out;
    endfunction

    function longint regressor(int offset);
      return history[(write_index-offset+RefDepth)%RefDepth];
    endfunction

    // Events carry the number of references sent when the testbench sees them
    function void raise(int code, int arg, int window);
      model_event_t e;
      e.code = code;
      e.arg = arg;
      e.window = window;
      events.push_back(e);
    endfunction

    // One sequence. The caller fills load_words and load_outcome_ok for the loads
    // that ask_load reported, before the next call.
    function void run_sequence(longint reference, conditions_t c, output bit ask_load[Mics]);
      bit start;
      bit swap;
      bit request[Mics];
      bit base[Mics];
      bit update[Mics];
      bit power_reset[Mics];
      bit tap_reset[Mics];
      longint energy;
      int lead;
      longint recip;
      longint step;
      int gain_shift;
      int update_shift;
      longint gain[Mics];
      longint margin_mant;
      longint sum;
      longint limit;
      longint distance;
      bit hit;
      bit beyond;

      // Loads of the last sequence apply
      for (int m = 0; m < Mics; m++) begin
        if (load_asked[m]) begin
          if (load_outcome_ok[m]) begin
            for (int k = 0; k < Taps; k++) begin
              fitted[m][k] = load_words[m][k];
              taps[m][k]   = load_words[m][k];
            end
            path_ok[m] = 1;
            raise(8'h73, m, sequence_count + 1);
            restarts++;
          end else begin
            for (int k = 0; k < Taps; k++) begin
              fitted[m][k] = 0;
              taps[m][k]   = 0;
            end
            path_ok[m] = 0;
          end
          load_asked[m] = 0;
        end
      end

      // Requests and conditions
      start = c.active && !active_last;
      swap = c.map_valid && (!map_seen || c.bank != bank_last);
      active_last = c.active;
      map_seen = c.map_valid;
      bank_last = c.bank;
      for (int m = 0; m < Mics; m++) begin
        request[m] = start || c.restart || (swap && c.path_written[m]);
        base[m] = c.active && c.adapt && !c.freeze && !c.mute && path_ok[m] && !request[m];
        power_reset[m] = 0;
        tap_reset[m] = 0;
      end

      // Power guard
      margin_mant = exp2_mantissa(c.margin & 12'hFFF);
      for (int m = 0; m < Mics; m++) begin
        estimate_power[m] = estimate_power[m] - (estimate_power[m] >> 6)
            + ((estimate_kept[m] * estimate_kept[m]) >>> 22);
        mic_power[m] = mic_power[m] - (mic_power[m] >> 6) + ((mic_kept[m] * mic_kept[m]) >>> 22);
      end
      for (int m = 0; m < Mics; m++) begin
        hit = ((estimate_power[m] >> 8) << 15) > (((mic_power[m] >> 8) * margin_mant) << (c.margin >> 12));
        if (base[m] && hit && c.hold != 0 && run[m] + 1 >= c.hold) begin
          power_reset[m] = 1;
        end
        if (power_reset[m] || !base[m] || !hit) begin
          run[m] = 0;
        end else if (run[m] != 65535) begin
          run[m] = run[m] + 1;
        end
        if (power_reset[m] || !base[m]) begin
          estimate_power[m] = mic_power[m];
        end
        update[m] = base[m] && !power_reset[m];
        if (power_reset[m]) begin
          raise(8'h72, 2 | m, sequence_count + 1);
          guard_resets++;
        end
      end

      // Reference power and step
      energy = 64'sd1 <<< 30;
      for (int k = 0; k < Taps; k++) begin
        energy += regressor(c.bulk + k) * regressor(c.bulk + k);
      end
      lead = 0;
      for (int b = 0; b < 63; b++) begin
        if (energy[b]) lead = b;
      end
      recip = recip_table(int'((energy >> (lead - 4)) & 15));
      step = c.mu * recip;
      gain_shift = lead >> 1;
      update_shift = lead - gain_shift;
      for (int m = 0; m < Mics; m++) begin
        gain[m] = sat24(round_shift(step * error_kept[m], gain_shift));
      end

      // Update and tap-distance guard
      limit = longint'(c.bound) << 8;
      for (int m = 0; m < Mics; m++) begin
        if (update[m]) begin
          beyond = 0;
          for (int k = 0; k < Taps; k++) begin
            taps[m][k] =
                sat24(taps[m][k] + round_shift(gain[m] * regressor(c.bulk + k), update_shift));
            distance = taps[m][k] - fitted[m][k];
            if (distance > limit || distance < -limit) beyond = 1;
          end
          if (c.bound != 0 && beyond) begin
            tap_reset[m] = 1;
            raise(8'h72, m, sequence_count + 1);
            guard_resets++;
          end
        end
        adapting[m] = update[m];
      end

      // History and estimates
      history[write_index] = reference;
      write_index = (write_index + 1) % RefDepth;
      for (int m = 0; m < Mics; m++) begin
        sum = 64'sd1 <<< 22;
        for (int k = 0; k < Taps; k++) begin
          sum += taps[m][k] * regressor(c.bulk + k);
        end
        estimate[m] = sat24(sum >>> 23);
      end

      for (int m = 0; m < Mics; m++) begin
        if (power_reset[m] || tap_reset[m]) run[m] = 0;
        ask_load[m]   = request[m] || power_reset[m] || tap_reset[m];
        load_asked[m] = ask_load[m];
      end
      sequence_count++;
    endfunction

    // Outcome of a load asked in the last sequence, as the RAM gave it
    function void load_result(int m, bit ok, longint words[Taps]);
      load_outcome_ok[m] = ok;
      for (int k = 0; k < Taps; k++) load_words[m][k] = words[k];
      if (!ok) begin
        raise(8'h88, m, sequence_count);
        faults++;
      end
    endfunction
  endclass

endpackage
