#!/usr/bin/env python3
"""Double-precision model of the analysis chain that scores what a harness run recorded."""

import csv
import math
import os
import sys

import numpy as np

TAPS = 128
STORED_TAPS = TAPS // 2
# the envelope's scale: samples at 2^17 per full scale and taps at 2^15, divided by 2^10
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


# accuracy runs: the limits and the smoother's memory rule as in the harness, which records the
# floor of the scored filter outputs and the streams each input step must reach
ENVELOPE_LIMIT_DB = 0.5
LEVEL_LIMIT = 1.0
SCORED_PER_STEP = 4
DB_PER_LOG2 = 20.0 * math.log10(2.0)
STREAM_NAMES = ("24k", "12k", "6k")


def dilate(taps, stride):
    out = np.zeros(len(taps) * stride - (stride - 1), dtype=taps.dtype)
    out[::stride] = taps
    return out


def channel_results(samples, tree, stored, streams):
    """Every channel's complex filter output at every sample, through the half-band tree in double."""
    count = len(samples)
    x12 = np.convolve(samples, tree)[:count]
    x6 = np.convolve(x12, dilate(tree, 2))[:count]
    inputs = (samples, x12, x6)
    results = []
    for chan in range(24):
        stream = 0 if streams[chan] & 3 == 3 else streams[chan] & 3
        taps = np.concatenate([stored[chan], np.conj(stored[chan][::-1])])
        results.append((stream, np.convolve(inputs[stream], dilate(taps, 1 << stream))[:count] / 1024.0))
    return results


def score_accuracy(prefix):
    """Envelopes and levels of a multi-step accuracy run against the chain evaluated here."""
    try:
        coefs = np.loadtxt(prefix + "_coefs.txt", dtype=np.int64)
        streams = [int(line) for line in open(prefix + "_streams.txt")]
        tree = np.loadtxt(prefix + "_tree.txt", dtype=np.int64) / 131072.0
        words = [int(line) for line in open(prefix + "_map.txt")]
        samples = np.loadtxt(prefix + "_samples.txt", dtype=np.float64)
        passes = list(csv.DictReader(open(prefix + "_passes.csv")))
        frames = list(csv.DictReader(open(prefix + "_frames.csv")))
        floor = None
        required = {}
        for line in open(prefix + "_scoring.txt"):
            entry = line.split()
            if entry[0] == "floor":
                floor = float(entry[1])
            elif entry[0] == "step":
                required[int(entry[1])] = [int(v) for v in entry[2:]]
        if floor is None or not required:
            raise ValueError("no floor or no steps in the scoring file")
    except (OSError, ValueError, IndexError) as error:
        print(f"FAIL chain_model: recording not readable ({error})")
        return 1
    if len(streams) != 24 or coefs.shape != (24 * STORED_TAPS, 2) or len(passes) == 0:
        print("FAIL chain_model: recording incomplete")
        return 1

    mapping = decode_map(words)
    alpha = field(words[4], 0, 16) / 65536.0
    keep = 1.0 - alpha
    memory = 1 if keep <= 0.0 else max(1, math.ceil(-12.0 / math.log2(keep)))
    stored = ((coefs[:, 0] + 1j * coefs[:, 1])).reshape(24, STORED_TAPS)
    results = channel_results(samples, tree, stored, streams)
    steps = len(required)

    smooth = np.zeros(24)
    recent = [[] for _ in range(24)]
    envelope_of_pass = []
    tally = {}
    scored = 0
    beyond = 0
    worst = 0.0
    for index, record in enumerate(passes):
        newest = int(record["newest"])
        step = int(record["step"])
        design = [int(record[f"env{c}"]) for c in range(24)]
        if min(design) < 0:
            if index != len(passes) - 1:
                print(f"FAIL chain_model: pass {index} has no envelope for some channels")
                return 1
            break
        if newest >= len(samples):
            print(f"FAIL chain_model: pass {index} reads sample {newest}, beyond the recorded input")
            return 1
        for chan in range(24):
            stream, output = results[chan]
            half = math.log2(max(abs(output[newest]) if newest >= 0 else 0.0, 1.0))
            smooth[chan] += (half - smooth[chan]) * alpha
            recent[chan] = (recent[chan] + [half])[-memory:]
            if len(recent[chan]) < memory or min(recent[chan]) < floor:
                continue
            error = abs(design[chan] / 4096.0 - smooth[chan]) * DB_PER_LOG2
            count, step_worst = tally.get((step, stream), (0, 0.0))
            tally[(step, stream)] = (count + 1, max(step_worst, error))
            scored += 1
            worst = max(worst, error)
            if error > ENVELOPE_LIMIT_DB:
                beyond += 1
                if beyond <= 10:
                    print(f"pass {index} channel {chan}: envelope {design[chan] / 4096.0:.4f}, "
                          f"model {smooth[chan]:.4f} ({error:.2f} dB)")
        envelope_of_pass.append(smooth.copy())

    chan_of = {ch["electrode"]: c for c, ch in enumerate(mapping["channels"]) if ch["enable"]}
    levels = 0
    levels_beyond = 0
    level_worst = 0.0
    for frame in frames:
        if frame["kind"] != "1" or frame["muted"] != "0" or int(frame["pass"]) < 0:
            continue
        pass_index = int(frame["pass"])
        electrode = int(frame["electrode"])
        if electrode not in chan_of or pass_index >= len(envelope_of_pass):
            print(f"FAIL chain_model: frame at cycle {frame['start_cycle']} matches no channel or pass")
            return 1
        if pass_index < memory:
            continue
        chan = chan_of[electrode]
        expected = level_of(mapping, chan, envelope_of_pass[pass_index][chan])
        error = abs(int(frame["level"]) - expected)
        level_worst = max(level_worst, error)
        levels += 1
        if error > LEVEL_LIMIT:
            levels_beyond += 1
            if levels_beyond <= 10:
                print(f"cycle {frame['start_cycle']} electrode {electrode}: level {frame['level']}, model {expected:.2f}")

    missing = []
    for step in range(steps):
        line = []
        for stream in range(3):
            count, step_worst = tally.get((step, stream), (0, 0.0))
            line.append(f"{STREAM_NAMES[stream]} {count} worst {step_worst:.3f} dB")
            if stream in required.get(step, []) and count < SCORED_PER_STEP:
                missing.append(f"step {step} on the {STREAM_NAMES[stream]} stream")
        print(f"chain_model: step {step}: " + ", ".join(line))
    print(f"chain_model: {scored} envelopes scored, worst {worst:.3f} dB, {beyond} beyond {ENVELOPE_LIMIT_DB} dB; "
          f"{levels} levels scored, worst {level_worst:.2f} steps, {levels_beyond} beyond one step")
    for entry in missing:
        print(f"chain_model: no envelopes scored at {entry}")
    if beyond or levels_beyond or missing or levels < 100:
        print("FAIL chain_model")
        return 1
    print("PASS chain_model")
    return 0


def main():
    if len(sys.argv) != 2:
        print("usage: chain_model.py RECORDING_PREFIX")
        return 2
    prefix = sys.argv[1]
    if os.path.exists(prefix + "_passes.csv"):
        return score_accuracy(prefix)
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
