#!/usr/bin/env python3
"""Design the receiver output's interpolator and modulator and write their constants.

Usage: gen_rcv_tables.py [OUTPUT.sv]   (default rtl/pkg/blw_rcv_pkg.sv)
       gen_rcv_tables.py --report      (figures quoted in the receiver document)

The first half-band stage is an 11-tap equiripple design. The second stage is a
linear interpolator and the last a fourth-order CIC, both with positive taps, so
the worst-case overshoot of the whole interpolator is that of the composite
polyphase filter, which we compute from the quantized taps. The modulator's noise
transfer function has four zeros at DC and Butterworth poles placed so that its
DC loop gain is an exact power of two once the first integrator counts cycles.
The other modules import this file for the same figures.
"""

import math
import sys
from pathlib import Path

import numpy as np
from scipy import optimize, signal

ROOT = Path(__file__).resolve().parent.parent
DEFAULT_OUT = ROOT / "rtl" / "pkg" / "blw_rcv_pkg.sv"

SAMPLE_W = 24
FULL_SCALE = 1 << (SAMPLE_W - 1)
PDM_DIV = 20
INTERP = 128

# First half-band, 24 to 48 kHz
HB_K = 2
HB_TAPS = 4 * HB_K + 3
HB_PASS = 0.12
HB_COEF_W = 18
HB_COEF_FRAC = 17

# CIC, 96 kHz to 3.072 MHz
CIC_ORDER = 4
CIC_RATE = 32
CIC_SHIFT = (CIC_ORDER - 1) * 5
CIC_W = SAMPLE_W + CIC_SHIFT + 1

# Modulator: the first integrator counts cycles, the others bits
SDM_ORDER = 4
SDM_LOOP_SHIFT = 14
SDM_SHIFTS = (8, 3, 3)
SDM_LENGTHS = (19, 20, 21)
SDM_LIMIT_MARGIN = 2.0


def halfband_taps():
    """Quantized taps of the even branch with the interpolation gain of 2 folded in."""
    h = signal.remez(HB_TAPS, [0, HB_PASS, 0.5 - HB_PASS, 0.5], [1, 0], fs=1, maxiter=200)
    half = [2.0 * h[HB_TAPS // 2 - 1 - 2 * j] for j in range(HB_K + 1)]
    taps = [int(np.floor(v * 2**HB_COEF_FRAC + 0.5)) for v in half]
    # The branch must sum to exactly one, so we put the rounding residue on the
    # largest tap.
    taps[0] += (2**HB_COEF_FRAC - 2 * sum(taps)) // 2
    assert 2 * sum(taps) == 2**HB_COEF_FRAC
    return taps


def halfband_full(taps):
    """Full 48 kHz impulse response (gain 2), centre tap 1."""
    k = len(taps)
    h = np.zeros(4 * k - 1)
    centre = 2 * k - 1
    h[centre] = 1.0
    for j, t in enumerate(taps):
        h[centre - 1 - 2 * j] = t / 2**HB_COEF_FRAC
        h[centre + 1 + 2 * j] = t / 2**HB_COEF_FRAC
    return h


def upsample(h, factor):
    out = np.zeros(len(h) * factor - (factor - 1))
    out[::factor] = h
    return out


def cic_response():
    box = np.ones(CIC_RATE)
    h = np.array([1.0])
    for _ in range(CIC_ORDER):
        h = np.convolve(h, box)
    return h / 2**CIC_SHIFT


def composite():
    """Impulse response of the interpolator at 3.072 MHz, gain 128."""
    hb = halfband_full(halfband_taps())
    linear = np.array([0.5, 1.0, 0.5])
    h = np.convolve(upsample(hb, 64), upsample(linear, 32))
    return np.convolve(h, cic_response())


def overshoot_bound():
    h = composite()
    return max(float(np.abs(h[p::INTERP]).sum()) for p in range(INTERP))


def response_db(freq_hz):
    h = composite()
    w = 2 * np.pi * freq_hz / (24000.0 * INTERP)
    value = np.abs(np.sum(h * np.exp(-1j * w * np.arange(len(h))))) / INTERP
    return 20 * np.log10(value)


def ntf():
    """NTF numerator and denominator with D(1) = 20 * 2^-12."""
    target = PDM_DIV * 2.0**-SDM_LOOP_SHIFT

    def dc(wc):
        _, a = signal.butter(SDM_ORDER, wc, "high")
        return np.polyval(a / a[0], 1.0) - target

    wc = optimize.brentq(dc, 0.01, 0.3, xtol=1e-14)
    _, a = signal.butter(SDM_ORDER, wc, "high")
    den = a / a[0]
    num = np.poly([1.0] * SDM_ORDER)
    return num, den, wc


def ntf_peak():
    num, den, _ = ntf()
    _, h = signal.freqz(num, den, np.linspace(0, np.pi, 8192))
    return float(np.max(np.abs(h)))


def feedback_gains():
    """a2, a3, a4 in bit units, from D(z) - (z - 1)^4 expanded in powers of (z - 1)."""
    num, den, _ = ntf()
    diff = np.poly1d(den - num)
    # Taylor coefficients about z = 1
    k = [diff.deriv(m)(1.0) / math.factorial(m) if m else diff(1.0) for m in range(SDM_ORDER)]
    c1 = PDM_DIV * 2.0**-SDM_SHIFTS[0]
    c2 = 2.0**-SDM_SHIFTS[1]
    c3 = 2.0**-SDM_SHIFTS[2]
    assert abs(k[0] - c1 * c2 * c3) < 1e-12
    a4 = k[3]
    a3 = k[2] / c3
    a2 = k[1] / (c3 * c2)
    return a2, a3, a4


def feedback_constants():
    """Integer feedback of each integrator for a bit of 19, 20 and 21 cycles."""
    a2, a3, a4 = feedback_gains()
    table = {1: [FULL_SCALE * n for n in SDM_LENGTHS]}
    for stage, gain in ((2, a2), (3, a3), (4, a4)):
        table[stage] = [int(np.floor(gain * FULL_SCALE * n / PDM_DIV + 0.5)) for n in SDM_LENGTHS]
    return table


def sdm_run(samples, lengths, limits=None):
    """Integer modulator as the RTL runs it. Returns bits, the largest state magnitudes
    and the bit periods in which an integrator passed its limit, which clears them all."""
    fb = feedback_constants()
    x = [0, 0, 0, 0]
    y = 1
    peak = [0, 0, 0, 0]
    bits = []
    overloaded = []
    for u, n in zip(samples, lengths):
        index = SDM_LENGTHS.index(min(max(n, SDM_LENGTHS[0]), SDM_LENGTHS[-1]))
        sign = 1 if y else -1
        weighted = u * PDM_DIV + u * (SDM_LENGTHS[index] - PDM_DIV)
        new = [
            x[0] + weighted - sign * fb[1][index],
            x[1] + (x[0] >> SDM_SHIFTS[0]) - sign * fb[2][index],
            x[2] + (x[1] >> SDM_SHIFTS[1]) - sign * fb[3][index],
            x[3] + (x[2] >> SDM_SHIFTS[2]) - sign * fb[4][index],
        ]
        hit = False
        for i in range(4):
            peak[i] = max(peak[i], abs(new[i]))
            if limits is not None and abs(new[i]) > limits[i]:
                hit = True
        x = [0, 0, 0, 0] if hit else new
        y = 1 if x[3] >= 0 else 0
        bits.append(y)
        overloaded.append(hit)
    return bits, peak, overloaded


def sdm_limits():
    """Limits at SDM_LIMIT_MARGIN times the largest state seen with a 1 kHz tone and a
    slow ramp at the MPO ceiling, rounded up to a power of two less one."""
    n = 60000
    t = np.arange(n)
    ceiling = int(FULL_SCALE * 46341 / 65536)
    tone = [int(ceiling * np.sin(2 * np.pi * 1000 * k / 3.072e6)) for k in t]
    ramp = [int(ceiling * (2 * k / n - 1)) for k in t]
    lengths = [PDM_DIV] * n
    peaks = [0, 0, 0, 0]
    for stim in (tone, ramp):
        _, peak, _ = sdm_run(stim, lengths)
        peaks = [max(p, q) for p, q in zip(peaks, peak)]
    return [(1 << int(np.ceil(np.log2(SDM_LIMIT_MARGIN * p)))) - 1 for p in peaks]


def sdm_widths():
    return [c.bit_length() + 1 for c in sdm_limits()]


def follower_noise(weighted, bits_total=3 * 2**16):
    """In-band noise (dBFS) of the stream for a 1 kHz tone at -6 dBFS when a follower
    shortens one PDM period in 51 % of slots (200 ppm), with the modulator weighting
    bit lengths or not. The stream is summed over every cycle by four integrators,
    dumped every 32 cycles, low-passed to 10 kHz and fitted, as in the unit testbench."""
    lengths = [PDM_DIV] * bits_total
    acc = 0.0
    for slot in range(bits_total // INTERP):
        acc += 200e-6 * 2560
        if acc >= 1.0:
            acc -= 1.0
            lengths[slot * INTERP + 6] = PDM_DIV - 1
    rate = 24000.0 * INTERP
    tone = [int(0.5 * FULL_SCALE * np.sin(2 * np.pi * 1000 * k / rate)) for k in range(bits_total)]
    bits, _, _ = sdm_run(tone, lengths if weighted else [PDM_DIV] * bits_total, sdm_limits())
    # sdm_run returns the bit that follows each closed bit, so the first bit played is
    # the reset value
    played = np.array([0] + bits[:-1]) * 2 - 1
    level = np.repeat(played, lengths).astype(np.int64)
    for _ in range(4):
        level = np.cumsum(level)
    dumped = level[31::32]
    for _ in range(4):
        dumped = np.diff(dumped, prepend=0)
    sos = signal.ellip(12, 0.01, 140, 10000.0, btype="low", fs=61.44e6 / 32, output="sos")
    y = signal.sosfilt(sos, dumped / 32.0**4)[::40]
    t = np.arange(len(y)) * 32 * 40
    freq = 1000.0 * bits_total / rate / sum(lengths)
    y, t = y[len(y) // 5:], t[len(t) // 5:]
    basis = np.vstack([np.ones_like(y), np.cos(2 * np.pi * freq * t), np.sin(2 * np.pi * freq * t)]).T
    coef, *_ = np.linalg.lstsq(basis, y, rcond=None)
    return 10 * np.log10(np.mean((y - basis @ coef) ** 2) / 0.5)


def latency():
    """Group delay of the interpolator in 24 kHz samples."""
    hb_delay = (HB_TAPS - 1) / 2 / 2
    linear_delay = 1 / 4
    cic_delay = CIC_ORDER * (CIC_RATE - 1) / 2 / INTERP
    return hb_delay, linear_delay, cic_delay


def package():
    taps = halfband_taps()
    fb = feedback_constants()
    limits = sdm_limits()
    widths = sdm_widths()
    bound = overshoot_bound()
    lines = [
        "// Generated by scripts/gen_rcv_tables.py; edit the script, not this file",
        "",
        "package blw_rcv_pkg;",
        "",
        f"  // Interpolator overshoot bound {bound:.4f}",
        f"  localparam int unsigned RcvHbTaps = {HB_TAPS};",
        f"  localparam int unsigned RcvHbPairs = {HB_K + 1};",
        f"  localparam int unsigned RcvHbCoefW = {HB_COEF_W};",
        f"  localparam int unsigned RcvHbCoefFrac = {HB_COEF_FRAC};",
        f"  localparam logic signed [RcvHbCoefW-1:0] RcvHbCoef[RcvHbPairs] = '{{",
    ]
    lines += [f"      {'-' if t < 0 else ''}{HB_COEF_W}'sd{abs(t)}{',' if j < len(taps) - 1 else ''}"
              for j, t in enumerate(taps)]
    lines += [
        "  };",
        "",
        f"  localparam int unsigned RcvCicOrder = {CIC_ORDER};",
        f"  localparam int unsigned RcvCicRate = {CIC_RATE};",
        f"  localparam int unsigned RcvCicShift = {CIC_SHIFT};",
        f"  localparam int unsigned RcvCicW = {CIC_W};",
        "",
        "  // Modulator: inter-stage shifts, limits and feedback for 19, 20 and 21-cycle bits",
        f"  localparam int unsigned RcvSdmOrder = {SDM_ORDER};",
        f"  localparam int unsigned RcvSdmW = {max(widths)};",
        f"  localparam int unsigned RcvSdmShift[RcvSdmOrder-1] = '{{{', '.join(str(s) for s in SDM_SHIFTS)}}};",
        f"  localparam logic signed [RcvSdmW-1:0] RcvSdmLimit[RcvSdmOrder] = '{{",
    ]
    lines += [f"      {max(widths)}'sd{c}{',' if i < 3 else ''}" for i, c in enumerate(limits)]
    lines += [
        "  };",
        f"  localparam logic signed [RcvSdmW-1:0] RcvSdmFeedback[RcvSdmOrder][3] = '{{",
    ]
    for stage in range(1, 5):
        row = ", ".join(f"{max(widths)}'sd{v}" for v in fb[stage])
        lines.append(f"      '{{{row}}}{',' if stage < 4 else ''}")
    lines += ["  };", "", "endpackage", ""]
    return "\n".join(lines)


def report():
    taps = halfband_taps()
    num, den, wc = ntf()
    print(f"half-band taps (Q1.{HB_COEF_FRAC}): {taps}")
    print(f"overshoot bound: {overshoot_bound():.4f}")
    for f in (1000, 4000, 6300, 8000, 10000, 14000, 23000, 25000, 38000):
        print(f"response at {f} Hz: {response_db(f):.3f} dB")
    print(f"NTF poles wc {wc:.6f}, peak {ntf_peak():.4f}, denominator {list(den)}")
    print(f"feedback gains a2 a3 a4: {feedback_gains()}")
    print(f"feedback constants: {feedback_constants()}")
    print(f"limits: {sdm_limits()} widths {sdm_widths()}")
    print(f"group delays (samples): {latency()}")
    print(f"follower at 200 ppm, noise to 10 kHz: {follower_noise(True):.1f} dBFS with length "
          f"weighting, {follower_noise(False):.1f} dBFS without")


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--report":
        report()
        return
    out = Path(sys.argv[1]) if len(sys.argv) > 1 else DEFAULT_OUT
    out.write_text(package())


if __name__ == "__main__":
    main()
