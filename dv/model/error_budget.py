#!/usr/bin/env python3
"""Level error budget of the fixed-point chain against the double-precision model."""

import math
import pathlib
import sys

import numpy as np

# Word widths of the chain
LOG_FRAC = 12
LOG_LSB = 2.0**-LOG_FRAC
DB_PER_LOG2 = 20.0 * math.log10(2.0)

LOG2_TABLE_BITS = 6
LOG2_TABLE_FRAC = 16
LOG2_INTERP_BITS = 12

SMOOTH_EXTRA_FRAC = 8
ALPHA_FRAC = 16

NR_SLOPE_FRAC = 8
NR_SLOPE_MAX = 256

WIN_FRAC = 16
WIN_WIDTH_MAX = 65535

LOUD_FRAC = 15
LEVEL_SPAN_MAX = 255

# Filterbank results. The analytic filter passes half of a real tone, so a band-centre
# tone of amplitude A gives A * 2^(COEF_FRAC + TAP_GAIN_LOG2 - 1 - MAC_SHIFT). The results
# keep FB_OUT_FRAC fraction bits, which the envelope takes off again, so every magnitude
# below is counted in whole results, the envelope's unit.
SAMPLE_BITS = 24
COEF_FRAC = 15
TAP_GAIN_LOG2 = 2
FB_OUT_FRAC = 2
MAC_SHIFT = SAMPLE_BITS - 8 - FB_OUT_FRAC
FB_OUT_BITS = 29 + FB_OUT_FRAC
COEF_BITS = 16
TAPS = 128
STORED_TAPS = TAPS // 2
PRE_ADD_BITS = SAMPLE_BITS + 1
PRODUCT_BITS = COEF_BITS + PRE_ADD_BITS
MAC_ACC_BITS = SAMPLE_BITS + 24
RESULT_UNIT_SHIFT = MAC_SHIFT + FB_OUT_FRAC
FULL_SCALE_ENV = (SAMPLE_BITS - 1) + COEF_FRAC + TAP_GAIN_LOG2 - 1 - RESULT_UNIT_SHIFT

# The committed filters, whose gains carry the samples' rounding to the results
ROOT = pathlib.Path(__file__).resolve().parents[2]
COEF_FILE = ROOT / "dv" / "tests" / "cases" / "fb_coefs.hex"
STREAM_FILE = ROOT / "dv" / "tests" / "cases" / "fb_streams.hex"
PACKAGE_FILE = ROOT / "rtl" / "pkg" / "blw_coef_pkg.sv"
KNOWN_FAILURES_FILE = ROOT / "dv" / "tests" / "known_failures_budget.txt"
TREE_FRAC = 17
TREE_TAPS = 47
# The samples' rounding is noise, and its strict worst case (every rounding at half an LSB in the
# filter's own sign pattern) is hundreds of LSBs that no input reaches. We bound it by four times
# its RMS instead, which a Gaussian exceeds about once in 16,000 results.
SAMPLE_CREST = 4.0

# Checker bounds and targets
SLOPE_BOUND = 16.0
NR_SLOPE_BOUND = NR_SLOPE_MAX / 2.0**NR_SLOPE_FRAC
LEVEL_TARGET = 1.0
ENVELOPE_TARGET_DB = 0.5
SHARE = 1.0 / 3.0
INPUT_RANGE_DB = 70.0
SCORED_FLOOR = 38.0

# The smoother must pass 200 Hz at the highest frame rate (4000 frames per second).
ENV_CUTOFF_HZ = 200.0
FRAME_RATE_MAX = 4000.0


def round_half_up(value):
    return np.floor(value + 0.5)


def log2_table():
    points = np.arange(2**LOG2_TABLE_BITS + 1) / 2.0**LOG2_TABLE_BITS
    return round_half_up(np.log2(1.0 + points) * 2.0**LOG2_TABLE_FRAC)


def fixed_log2(power):
    """blw_log2 on an unsigned integer: normalize, table, linear interpolation, Q6.12."""
    power = np.asarray(power, dtype=np.float64)
    exponent = np.frexp(power)[1] - 1.0
    mantissa_bits = LOG2_TABLE_BITS + LOG2_INTERP_BITS
    # Mantissa below the leading one, truncated to the bits the unit keeps
    scaled = np.floor(power * 2.0 ** (mantissa_bits - exponent)) - 2.0**mantissa_bits
    index = np.floor(scaled / 2.0**LOG2_INTERP_BITS).astype(np.int64)
    frac = scaled - index * 2.0**LOG2_INTERP_BITS
    table = log2_table()
    delta = table[index + 1] - table[index]
    interp = table[index] + np.floor(delta * frac / 2.0**LOG2_INTERP_BITS)
    shift = LOG2_TABLE_FRAC - LOG_FRAC
    frac_part = round_half_up(interp / 2.0**shift)
    return exponent * 2.0**LOG_FRAC + frac_part


def log2_error():
    """Worst envelope error of 0.5 * log2(re^2 + im^2) in log2 units."""
    rng = np.random.default_rng(1)
    exponents = rng.integers(20, 2 * FB_OUT_BITS - 1, size=400000)
    mantissas = 1.0 + rng.random(400000)
    power = np.floor(mantissas * 2.0**exponents)
    grid = 2.0**40 + np.arange(0, 2**40, 2**21, dtype=np.float64)
    power = np.concatenate([power, grid])
    code = fixed_log2(power)
    envelope = np.floor(code / 2.0)
    exact = 0.5 * np.log2(power)
    return np.max(np.abs(envelope * LOG_LSB - exact))


def smoother_alpha_min():
    alpha = 1.0 - math.exp(-2.0 * math.pi * ENV_CUTOFF_HZ / FRAME_RATE_MAX)
    return math.floor(alpha * 2.0**ALPHA_FRAC) / 2.0**ALPHA_FRAC


def smoother_error(alpha):
    """Worst distance between the fixed-point and the exact one-pole smoother.

    The state keeps SMOOTH_EXTRA_FRAC bits below the envelope LSB and the
    update truncates, so the recursion stalls inside a dead band below
    one state LSB over alpha; the output then drops the extra bits.
    """
    state_lsb = LOG_LSB * 2.0**-SMOOTH_EXTRA_FRAC
    alpha_code = round(alpha * 2.0**ALPHA_FRAC)
    rng = np.random.default_rng(2)
    steps = 4000
    inputs = np.cumsum(rng.normal(0.0, 0.05, size=steps)) + 10.0
    inputs = np.floor(inputs / LOG_LSB) * LOG_LSB
    state = int(round(inputs[0] / state_lsb))
    exact = inputs[0]
    worst = 0.0
    for value in inputs:
        target = int(round(value / state_lsb))
        state += (alpha_code * (target - state)) >> ALPHA_FRAC
        exact += alpha_code / 2.0**ALPHA_FRAC * (value - exact)
        output = (state >> SMOOTH_EXTRA_FRAC) * LOG_LSB
        worst = max(worst, abs(output - exact))
    bound = state_lsb / alpha + LOG_LSB
    return max(worst, bound)


def nr_product_error():
    """Rounding of nr_slope * (snr - knee) back to the envelope LSB, half up."""
    return 0.5 * LOG_LSB


def window_error():
    """Truncation of the Q0.16 window fraction, as a level error at the slope bound."""
    width_db = WIN_WIDTH_MAX * LOG_LSB * DB_PER_LOG2
    return SLOPE_BOUND * width_db * 2.0**-WIN_FRAC


def table_error():
    """Floor in the loudness table interpolation, as a level error."""
    return LEVEL_SPAN_MAX * 2.0**-LOUD_FRAC


def mac_rounding_db(magnitude, sample_bound=0.0, result_frac=FB_OUT_FRAC):
    """Worst envelope error in dB from rounding re and im to the result LSB and from the samples' rounding."""
    offset = math.sqrt(0.5) * 2.0**-result_frac + sample_bound
    if magnitude <= offset:
        return math.inf
    return 20.0 * math.log10(magnitude / (magnitude - offset))


def hex_lines(path):
    return [line for line in path.read_text().splitlines() if line.strip() and not line.startswith("//")]


def committed_filters():
    """Stored taps of every channel, their streams and the tree taps."""
    words = [int(line, 16) for line in hex_lines(COEF_FILE)]
    streams = [int(line) for line in hex_lines(STREAM_FILE)]
    text = PACKAGE_FILE.read_text()
    body = text[text.index("TreeHb[TreeHbTaps]"):]
    body = body[:body.index("};")]
    tree = []
    for item in body[body.index("{") + 1:].split(","):
        magnitude = int(item.strip().split("'sd")[1])
        tree.append(-magnitude if item.strip().startswith("-") else magnitude)
    if len(words) != 24 * STORED_TAPS or len(streams) != 24 or len(tree) != TREE_TAPS:
        raise ValueError("expected %d words, 24 streams and %d tree taps" % (24 * STORED_TAPS, TREE_TAPS))

    def signed16(value):
        return ((value & 0xFFFF) ^ 0x8000) - 0x8000

    stored = np.array([complex(signed16(w), signed16(w >> 16)) for w in words]).reshape(24, STORED_TAPS)
    return stored, streams, np.array(tree, dtype=np.float64) / 2.0**TREE_FRAC


def dilate(taps, stride):
    out = np.zeros(len(taps) * stride - (stride - 1), dtype=np.asarray(taps).dtype)
    out[::stride] = taps
    return out


def sample_rounding(stored, streams, tree):
    """Result error of every channel from rounding x24, x12 and x6 to integers.

    Each rounding leaves at most half a sample LSB, so its worst case at the result is half the
    L1 norm of the path from that stream to the result. Taken as independent uniform noise its
    variance is a twelfth of the sum of squares. The first decimator stage rounds 3 bits finer
    than the sample and is left out. Figures are in whole results.
    """
    worst = np.zeros(24)
    rms = np.zeros(24)
    kinds = np.zeros(24, dtype=np.int64)
    tree12 = dilate(tree, 2)
    for chan in range(24):
        stream = 0 if streams[chan] & 3 == 3 else streams[chan] & 3
        taps = np.concatenate([stored[chan], np.conj(stored[chan][::-1])]) / 2.0**RESULT_UNIT_SHIFT
        band = dilate(taps, 1 << stream)
        if stream == 0:
            paths = [band]
        elif stream == 1:
            paths = [np.convolve(tree, band), band]
        else:
            paths = [np.convolve(np.convolve(tree, tree12), band), np.convolve(tree12, band), band]
        worst[chan] = sum(0.5 * np.sum(np.abs(path)) for path in paths)
        rms[chan] = math.sqrt(sum(np.sum(np.abs(path) ** 2) for path in paths) / 12.0)
        kinds[chan] = stream
    return worst, rms, kinds


def mac_headroom():
    """Largest accumulator magnitude of a channel against the accumulator range.

    Each of the 64 cycles adds a stored tap of at most 2^15 in magnitude times a
    pre-added pair of at most 2^18 (the sum of two -2^17 samples).
    """
    largest = STORED_TAPS * 2**(COEF_BITS - 1) * 2**(SAMPLE_BITS)
    return largest, 2**(MAC_ACC_BITS - 1) - 1


def pre_add_mismatches(trials=4000):
    """Channels whose paired sum differs from the full 128-tap sum of the mirrored taps.

    Integer arithmetic throughout, on random taps and samples with the extreme values
    mixed in, among them an imaginary tap of -2^15 whose mirror is +2^15.
    """
    rng = np.random.default_rng(3)
    lo, hi = -(1 << (COEF_BITS - 1)), (1 << (COEF_BITS - 1)) - 1
    s_lo, s_hi = -(1 << (SAMPLE_BITS - 1)), (1 << (SAMPLE_BITS - 1)) - 1
    mismatches = 0
    for trial in range(trials):
        re = [int(v) for v in rng.integers(lo, hi + 1, STORED_TAPS)]
        im = [int(v) for v in rng.integers(lo, hi + 1, STORED_TAPS)]
        x = [int(v) for v in rng.integers(s_lo, s_hi + 1, TAPS)]
        if trial % 4 == 0:
            re = [lo] * STORED_TAPS
            im = [lo] * STORED_TAPS
            x = [s_lo if n % 2 else s_hi for n in range(TAPS)] if trial % 8 else [s_lo] * TAPS
        full_re = full_im = 0
        for n in range(TAPS):
            j = n if n < STORED_TAPS else TAPS - 1 - n
            sign = 1 if n < STORED_TAPS else -1
            full_re += re[j] * x[n]
            full_im += sign * im[j] * x[n]
        pair_re = pair_im = 0
        for j in range(STORED_TAPS):
            near, far = x[j], x[TAPS - 1 - j]
            total, diff = near + far, near - far
            assert -(1 << (PRE_ADD_BITS - 1)) <= total < (1 << (PRE_ADD_BITS - 1))
            assert -(1 << (PRE_ADD_BITS - 1)) <= diff < (1 << (PRE_ADD_BITS - 1))
            pair_re += re[j] * total
            pair_im += im[j] * diff
        mismatches += (pair_re != full_re) or (pair_im != full_im)
    return mismatches, trials


def read_known_failures(path):
    """Rows "check-name reason" of the budget's known failures, '#' lines are comments."""
    known = {}
    if not path.exists():
        return known
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def report(checks, known):
    """Prints one line per check and returns the exit status.

    A listed check that fails is reported with its reason and does not fail the run. An unlisted
    failure, or a listed name that is no check, does.
    """
    status = 0
    known_failed = 0
    print()
    for name, passed, figure in checks:
        if passed and name in known:
            print("PASS %s (listed as a known failure)" % name)
        elif passed:
            print("PASS %s" % name)
        elif name in known:
            print("KNOWN FAILURE %s: %s (%s)" % (name, known[name], figure))
            known_failed += 1
        else:
            print("FAIL %s (%s)" % (name, figure))
            status = 1
    names = {name for name, _, _ in checks}
    for name in sorted(set(known) - names):
        print("FAIL %s: listed as a known failure, but there is no such check" % name)
        status = 1
    if status:
        print("RESULT: FAIL")
    elif known_failed:
        print("RESULT: PASS, %d known failure%s not counted" % (known_failed, "" if known_failed == 1 else "s"))
    else:
        print("RESULT: PASS")
    return status


def main():
    try:
        known = read_known_failures(KNOWN_FAILURES_FILE)
    except OSError as error:
        print("RESULT: FAIL, the known failures are not readable (%s)" % error)
        return 1
    try:
        stored, streams, tree = committed_filters()
    except (OSError, ValueError, IndexError) as error:
        print("RESULT: FAIL, the committed filters are not readable (%s)" % error)
        return 1
    sample_worst, sample_rms, sample_stream = sample_rounding(stored, streams, tree)
    sample_bound = SAMPLE_CREST * float(sample_rms.max())

    amplification = 1.0 + 2.0 * NR_SLOPE_BOUND
    steps_per_log2 = SLOPE_BOUND * DB_PER_LOG2
    alpha = smoother_alpha_min()

    envelope_log2 = log2_error()
    smoother_log2 = smoother_error(alpha)
    envelope_total_log2 = envelope_log2 + smoother_log2

    rows = [
        ("log2 table, interpolation and halving", envelope_log2 * amplification * steps_per_log2),
        ("envelope smoother", smoother_log2 * amplification * steps_per_log2),
        ("noise-reduction gain product", nr_product_error() * steps_per_log2),
        ("window fraction Q0.16", window_error()),
        ("loudness table interpolation", table_error()),
        ("level rounding (same rule as the model)", 0.0),
    ]
    log_total = sum(value for _, value in rows)
    budget = SHARE * LEVEL_TARGET
    checks = [("log_chain", log_total <= budget,
               "log-domain chain %.4f steps against %.4f" % (log_total, budget))]

    print("Level error budget at %.0f steps/dB and noise-reduction slope %.2f dB/dB"
          % (SLOPE_BOUND, NR_SLOPE_BOUND))
    print("envelope error reaches the level %.1f times (1 + 2 x slope)" % amplification)
    print("smoother alpha at 200 Hz and 4000 frames/s: %.4f" % alpha)
    print()
    print("%-44s %10s" % ("contribution", "steps"))
    for name, value in rows:
        print("%-44s %10.4f" % (name, value))
    print("%-44s %10.4f" % ("total without filterbank rounding", log_total))
    print("%-44s %10.4f" % ("budget (a third of a step)", budget))

    # Rounding of the samples in the decimator and the tree, carried to the results by the filters
    print()
    print("samples: %d bits, rounded at the decimator output and at x12 and x6 of the tree" % SAMPLE_BITS)
    for stream, name in enumerate(("24k", "12k", "6k")):
        chosen = sample_stream == stream
        if chosen.any():
            print("  %s channels: result error %.3f to %.3f LSB RMS, strict worst case %.1f to %.1f LSB"
                  % (name, sample_rms[chosen].min(), sample_rms[chosen].max(),
                     sample_worst[chosen].min(), sample_worst[chosen].max()))
    print("  the budget takes %.0f times the largest RMS, %.2f LSB" % (SAMPLE_CREST, sample_bound))

    # Rounding at the filterbank takes what is left of the level budget
    offset = math.sqrt(0.5) * 2.0**-FB_OUT_FRAC + sample_bound
    range_log2 = INPUT_RANGE_DB / DB_PER_LOG2
    env_bottom = FULL_SCALE_ENV - range_log2
    margin_steps = budget - log_total
    print()
    print("filterbank results: %d bits after a shift by %d, %d of them fraction bits, a full-scale"
          " tone at envelope %.1f" % (FB_OUT_BITS, MAC_SHIFT, FB_OUT_FRAC, FULL_SCALE_ENV))
    if margin_steps > 0.0:
        margin_db = margin_steps / (amplification * SLOPE_BOUND)
        magnitude_min = offset / (1.0 - 10.0 ** (-margin_db / 20.0))
        env_min = math.log2(magnitude_min)
        print("rounding of the samples and of re and im takes the remaining %.4f steps" % margin_steps)
        print("when the filter output magnitude is at least %.0f (envelope %.2f, %.1f dB below"
              " a full-scale tone)" % (magnitude_min, env_min,
                                       (FULL_SCALE_ENV - env_min) * DB_PER_LOG2))
    for env in sorted({8.0, 10.0, env_bottom, 14.0, 17.0, 20.0, FULL_SCALE_ENV}):
        level = mac_rounding_db(2.0**env, sample_bound) * amplification * SLOPE_BOUND
        state = "within" if log_total + level <= budget else "over"
        print("  envelope %5.2f: rounding %.4f steps, total %.4f (%s)"
              % (env, level, log_total + level, state))

    # The whole input range, from a full-scale tone down by INPUT_RANGE_DB
    sweep = np.linspace(env_bottom, FULL_SCALE_ENV, 2001)
    worst_rounding = max(mac_rounding_db(2.0**env, sample_bound) for env in sweep) * amplification * SLOPE_BOUND
    range_ok = log_total + worst_rounding <= budget
    print("over %.0f dB below a full-scale tone (envelope %.2f to %.2f) the rounding takes at"
          " most %.4f steps, total %.4f (%s)"
          % (INPUT_RANGE_DB, env_bottom, FULL_SCALE_ENV, worst_rounding,
             log_total + worst_rounding, "within" if range_ok else "over"))
    # The same bound for other result fraction widths, which is how FB_OUT_FRAC was chosen
    for frac in range(4):
        other = max(mac_rounding_db(2.0**env, sample_bound, frac) for env in sweep) * amplification * SLOPE_BOUND
        print("  with %d result fraction bit%s: total %.4f at the bottom of the range (%s)"
              % (frac, "" if frac == 1 else "s", log_total + other,
                 "within" if log_total + other <= budget else "over"))
    if margin_steps > 0.0:
        range_figure = ("level error at the slope bound up to %.2f steps against %.2f, within it only down to"
                        " %.1f dB below a full-scale tone" % (log_total + worst_rounding, budget,
                                                              (FULL_SCALE_ENV - env_min) * DB_PER_LOG2))
    else:
        range_figure = "no margin left for the filterbank rounding"
    checks.append(("level_range", range_ok, range_figure))

    # Envelope target, a third of 0.5 dB
    envelope_db = envelope_total_log2 * DB_PER_LOG2
    envelope_budget = SHARE * ENVELOPE_TARGET_DB
    env_margin = envelope_budget - envelope_db
    envelope_ok = env_margin > 0.0
    print()
    print("envelope error without filterbank rounding: %.4f dB (budget %.4f dB)"
          % (envelope_db, envelope_budget))
    if envelope_ok:
        magnitude_env = offset / (1.0 - 10.0 ** (-env_margin / 20.0))
        needed = math.log2(magnitude_env) + range_log2
        envelope_ok = FULL_SCALE_ENV >= needed
        print("envelope budget holds for a filter output magnitude of at least %.1f (envelope %.2f)"
              % (magnitude_env, math.log2(magnitude_env)))
        print("so a %.0f dB input range needs a full-scale tone at envelope %.2f or more (have %.1f)"
              % (INPUT_RANGE_DB, needed, FULL_SCALE_ENV))
        envelope_figure = "needs a full-scale envelope of %.2f, have %.1f" % (needed, FULL_SCALE_ENV)
        # The accuracy tests also score channels far from the tone, down to this filter output
        floor_db = envelope_db + mac_rounding_db(SCORED_FLOOR, sample_bound)
        print("at the accuracy tests' scoring floor, a filter output of %.0f (envelope %.2f), the bound"
              " is %.4f dB, which is %s the third of the target" % (SCORED_FLOOR, math.log2(SCORED_FLOOR), floor_db,
                                                                 "within" if floor_db <= envelope_budget else "beyond"))
    else:
        envelope_figure = "log-domain envelope error %.4f dB against %.4f" % (envelope_db, envelope_budget)
    checks.append(("envelope_range", envelope_ok, envelope_figure))

    # Filterbank MAC: conjugate taps paired by a pre-add, which must not round
    largest, acc_max = mac_headroom()
    headroom_ok = largest <= acc_max
    mismatches, trials = pre_add_mismatches()
    print()
    print("filterbank MAC: %d stored taps per channel, pre-add %d bits, products %d bits"
          % (STORED_TAPS, PRE_ADD_BITS, PRODUCT_BITS))
    print("largest channel sum 2^%.0f against the %d-bit accumulator's 2^%d (%s)"
          % (math.log2(largest), MAC_ACC_BITS, MAC_ACC_BITS - 1,
             "fits" if headroom_ok else "overflows"))
    print("paired sums against the full 128-tap sums of the mirrored taps: %d of %d channels"
          " differ, so the pre-add adds no error to the budget" % (mismatches, trials)
          if mismatches == 0 else
          "paired sums against the full 128-tap sums: %d of %d channels differ" % (mismatches, trials))
    checks.append(("mac_headroom", headroom_ok,
                   "largest sum 2^%.0f against 2^%d" % (math.log2(largest), MAC_ACC_BITS - 1)))
    checks.append(("pre_add", mismatches == 0, "%d of %d channels differ" % (mismatches, trials)))

    return report(checks, known)


if __name__ == "__main__":
    sys.exit(main())
