#!/usr/bin/env python3
"""Self-checks of the double-precision acoustic chain, without the design."""

import itertools
import math
import pathlib
import sys

import numpy as np
import scipy.signal

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
import ac_chain  # noqa: E402

FAILURES = []


def expect(condition, text):
    print(("PASS " if condition else "FAIL ") + text)
    if not condition:
        FAILURES.append(text)


def test_sections():
    worst = 0.0
    for hz in ac_chain.XOVER_HZ:
        for high in (False, True):
            b, a = ac_chain.butterworth2(hz, high)
            rb, ra = scipy.signal.butter(2, hz, "high" if high else "low", fs=ac_chain.FS)
            worst = max(worst, float(np.max(np.abs(np.array(b) - rb))), float(np.max(np.abs(np.array(a) - ra))))
    expect(worst < 1e-12, f"second-order sections agree with an independent Butterworth design (worst {worst:.1e})")


def test_crossover_points():
    worst = 0.0
    for hz in ac_chain.XOVER_HZ:
        xo = ac_chain.Crossover(hz)
        for side in ("low", "high"):
            worst = max(worst, abs(20 * math.log10(abs(xo.response(side, hz))) + 6.0206))
    expect(worst < 1e-6, f"each LR4 side is -6.02 dB at its crossover frequency (worst {worst:.1e} dB)")


def test_allpass_sum():
    freqs = np.geomspace(20.0, 11900.0, 97)
    worst = 0.0
    triples = [t for t in itertools.combinations(range(16), 3)]
    for cascade in (False, True):
        for codes in triples:
            split = ac_chain.BandSplit(codes, cascade=cascade)
            for hz in freqs:
                worst = max(worst, abs(abs(sum(split.responses(hz))) - 1.0))
    expect(worst < 1e-9, f"four bands at equal gain sum to an all-pass for all {len(triples)} crossover triples "
                         f"(worst {worst:.1e})")


def test_time_domain_split():
    split = ac_chain.BandSplit((2, 7, 12))
    worst = 0.0
    for hz in (150.0, 700.0, 1900.0, 6000.0):
        n = np.arange(24000)
        x = 1e6 * np.sin(2 * math.pi * hz * n / ac_chain.FS)
        bands = split.run(x)
        expected = split.responses(hz)
        for b in range(4):
            got = ac_chain.tone_amplitude(bands[b][12000:], hz)
            want = 1e6 * abs(expected[b])
            if want > 1e3:
                worst = max(worst, abs(20 * math.log10(got / want)))
    expect(worst < 0.01, f"time-domain band split matches its frequency responses (worst {worst:.4f} dB)")


def test_compressor_detector():
    band = {"gain": 0, "threshold": -8 * 4096, "slope": 128, "attack_shift": 6, "release_shift": 6}
    comp = ac_chain.Compressor(band)
    amplitude = ac_chain.FULL_SCALE / 8.0
    n = np.arange(48000)
    comp.run(amplitude * np.sin(2 * math.pi * 997.0 * n / ac_chain.FS))
    expected = ac_chain.tone_level(amplitude, "mean")
    expect(abs(comp.detector - expected) < 0.05,
           f"equal attack and release settle on the mean log level of a tone ({comp.detector:.3f} against {expected:.3f})")
    gain = comp.static_gain(expected)
    expect(abs(gain - (-0.5 * (expected + 8))) < 1e-12, "2:1 slope removes half of the excess over the threshold")


def test_frequency_shift():
    n = np.arange(24000)
    x = 1e6 * np.sin(2 * math.pi * 1000.0 * n / ac_chain.FS)
    for taps, name, level_db, image_db in ((None, "ideal", 0.01, -60.0), (ac_chain.hilbert_taps(63), "63-tap", 0.05, -40.0)):
        y = ac_chain.frequency_shift(x, 12, taps)
        main = ac_chain.tone_amplitude(y[2000:22000], 1012.0)
        image = ac_chain.tone_amplitude(y[2000:22000], 988.0)
        expect(abs(20 * math.log10(main / 1e6)) < level_db,
               f"{name} shift keeps the level of a 1 kHz tone ({20 * math.log10(main / 1e6):+.3f} dB)")
        expect(20 * math.log10(image / main) < image_db, f"{name} shift leaves a low image ({20 * math.log10(image / main):.1f} dB)")
    taps = ac_chain.hilbert_taps(31)
    y0 = ac_chain.frequency_shift(x, 0, taps)
    centre = (len(taps) - 1) // 2
    expect(np.array_equal(y0[centre:], x[:-centre]), "a 0 Hz shift is the matched delay alone")


def test_limiter():
    n = np.arange(4800)
    x = 4e6 * np.sin(2 * math.pi * 500.0 * n / ac_chain.FS)
    bound = ac_chain.mpo_bound(20000)
    y = ac_chain.limiter(x, bound, 8)
    expect(float(np.max(np.abs(y))) <= bound, f"limiter output stays at or below its bound {bound:.0f}")
    expect(float(np.max(np.abs(y))) > 0.95 * bound, "limiter lets the signal reach its bound")


def test_interpolation():
    count = 240
    n = np.arange(count)
    x = 1e6 * np.sin(2 * math.pi * 1000.0 * n / ac_chain.FS)
    y = ac_chain.interpolate_ideal(x)
    expect(np.allclose(y[::ac_chain.INTERPOLATION], x, atol=1e-6), "ideal interpolation passes through every sample")
    expect(abs(ac_chain.level_dbfs(y) - ac_chain.level_dbfs(x)) < 1e-9, "ideal interpolation keeps the level")


def test_checker_rules():
    words = [0] * 128
    words[21] = 1 | (1 << 8) | (2 << 12) | (3 << 16) | (5 << 20)
    words[22] = 30000 << 16
    expect(ac_chain.check_ac(ac_chain.decode_ac(words)) == (0, 0), "a valid acoustic map passes")
    words[25 + 2] = 27214
    expect(ac_chain.check_ac(ac_chain.decode_ac(words)) == (22, 2), "a band gain above the maximum names its band")
    words[25 + 2] = 0xFFFF
    expect(ac_chain.check_ac(ac_chain.decode_ac(words)) == (0, 0), "a negative band gain passes")
    words[22] = 46342 << 16
    expect(ac_chain.check_ac(ac_chain.decode_ac(words)) == (21, 0), "an MPO above the ceiling is refused first")
    words[22] = (30000 << 16) | 241
    expect(ac_chain.check_ac(ac_chain.decode_ac(words)) == (23, 0), "an alignment delay above 240 is refused")
    words[22] = 30000 << 16
    words[21] = 1 | (3 << 8) | (3 << 12) | (4 << 16) | (5 << 20)
    expect(ac_chain.check_ac(ac_chain.decode_ac(words)) == (24, 0), "crossovers out of order are refused")
    words[21] &= ~1
    expect(ac_chain.check_ac(ac_chain.decode_ac(words)) == (0, 0), "with the path off no acoustic rule applies")


def main():
    for test in (test_sections, test_crossover_points, test_allpass_sum, test_time_domain_split,
                 test_compressor_detector, test_frequency_shift, test_limiter, test_interpolation, test_checker_rules):
        test()
    print(f"{'FAIL' if FAILURES else 'PASS'} test_ac_chain: {len(FAILURES)} failures")
    return 1 if FAILURES else 0


if __name__ == "__main__":
    sys.exit(main())
