#!/usr/bin/env python3
"""Double-precision model of the analysis chain that scores the levels a harness run recorded."""

import csv
import math
import sys

import numpy as np

TAPS = 128
STORED_TAPS = TAPS // 2
# samples at 2^17 per full scale, taps at 2^15, the MAC shifts right by 10
RESULT_SCALE = 2.0 ** 22
SETTLE_SAMPLES = 2048


def field(word, low, width, signed=False):
    value = (word >> low) & ((1 << width) - 1)
    if signed and value >= 1 << (width - 1):
        value -= 1 << width
    return value


def decode_map(words):
    channels = []
    for c in range(24):
        w = words[32 + c]
        channels.append({
            "electrode": field(w, 0, 5),
            "enable": field(w, 5, 1),
            "stream": 0,
            "gain_offset": field(w, 16, 16, signed=True) / 4096.0,
        })
    electrodes = []
    for e in range(24):
        electrodes.append({
            "t": field(words[56 + e], 0, 8),
            "c": field(words[56 + e], 8, 8),
            "charge_limit": field(words[80 + e], 0, 24),
        })
    table = [field(words[104 + p // 2], 16 * (p % 2), 16) / 32768.0 for p in range(33)]
    return {
        "phase_width": field(words[0], 16, 8),
        "win_base": field(words[8], 0, 18, signed=True) / 4096.0,
        "win_width": field(words[9], 0, 16) / 4096.0,
        "channels": channels,
        "electrodes": electrodes,
        "table": table,
    }


def current_code(level):
    return math.floor(100.0 * 175.0 ** (level / 255.0) + 0.5)


def charge_level(limit, width):
    best = 0
    for level in range(256):
        if current_code(level) * width <= limit:
            best = level
    return best


def level_of(mapping, chan, env):
    ch = mapping["channels"][chan]
    el = mapping["electrodes"][ch["electrode"]]
    u = (env + ch["gain_offset"] - mapping["win_base"]) / mapping["win_width"]
    u = min(max(u, 0.0), 1.0)
    loud = np.interp(u * 32.0, np.arange(33), mapping["table"])
    level = el["t"] + (el["c"] - el["t"]) * loud
    return min(level, el["c"], charge_level(el["charge_limit"], mapping["phase_width"]))


def envelope_range(taps, amplitude, hz, tolerance_db):
    """Runs the tone through the complex filter at 24 kHz and returns the log2 envelope range."""
    n = np.arange(SETTLE_SAMPLES + 4096)
    x = amplitude * np.sin(2.0 * np.pi * hz * n / 24000.0)
    y = np.convolve(x, taps)[SETTLE_SAMPLES:SETTLE_SAMPLES + 4096] * RESULT_SCALE
    magnitude = np.abs(y)
    margin = 10.0 ** (tolerance_db / 20.0)
    low = max(magnitude.min() / margin, 1.0)
    high = max(magnitude.max() * margin, 1.0)
    return math.log2(low), math.log2(high)


def main():
    if len(sys.argv) != 2:
        print("usage: chain_model.py RECORDING_PREFIX")
        return 2
    prefix = sys.argv[1]
    try:
        coefs = np.loadtxt(prefix + "_coefs.txt", dtype=np.int64)
        words = [int(line) for line in open(prefix + "_map.txt")]
        amplitude, hz, _, tolerance_db = (float(v) for v in open(prefix + "_input.txt").read().split())
        frames = list(csv.DictReader(open(prefix + "_frames.csv")))
    except (OSError, ValueError) as error:
        print(f"FAIL chain_model: recording not readable ({error})")
        return 1

    mapping = decode_map(words)
    # taps 0 to 63 of each channel were recorded; tap 127 - j is the conjugate of tap j
    stored = ((coefs[:, 0] + 1j * coefs[:, 1]) / 32768.0).reshape(24, STORED_TAPS)
    taps = np.concatenate([stored, np.conj(stored[:, ::-1])], axis=1).reshape(-1)
    by_electrode = {}
    for chan, ch in enumerate(mapping["channels"]):
        if ch["enable"]:
            low, high = envelope_range(taps[chan * TAPS:(chan + 1) * TAPS], amplitude, hz, tolerance_db)
            by_electrode[ch["electrode"]] = (chan, level_of(mapping, chan, low), level_of(mapping, chan, high))

    scored = 0
    outside = 0
    worst = 0.0
    for frame in frames:
        if frame["kind"] != "1" or frame["muted"] != "0":
            continue
        electrode = int(frame["electrode"])
        if electrode not in by_electrode:
            print(f"FAIL chain_model: electrode {electrode} is not in the map")
            return 1
        _, low, high = by_electrode[electrode]
        level = int(frame["level"])
        error = max(low - level, level - high, 0.0)
        worst = max(worst, error)
        scored += 1
        if error > 1.0:
            outside += 1
            if outside <= 10:
                print(f"slot {frame['slot']} electrode {electrode}: level {level}, model {low:.2f} .. {high:.2f}")

    print(f"chain_model: {scored} levels scored, {outside} beyond one step, worst {worst:.2f} steps outside the model range")
    if scored < 100 or outside:
        print("FAIL chain_model")
        return 1
    print("PASS chain_model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
