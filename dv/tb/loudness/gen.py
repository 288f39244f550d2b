#!/usr/bin/env python3
"""Random maps and noise-reduction records with the expected loudness levels."""

import argparse
import random
from pathlib import Path

NUM_CHANNELS = 24
NUM_ELECTRODES = 24
LOUD_POINTS = 33
MAP_WORDS = 128
PASSES_PER_MAP = 4
NUM_MAPS = 8

W_LOUD0, W_LOUD1, W_CHAN, W_ELEC_A, W_ELEC_B, W_LOUD_TAB = 8, 9, 32, 56, 80, 104


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def random_map(rng, style):
    """One map as a dict of the fields the loudness function reads."""
    width = rng.choice([8192, rng.randint(8192, 65535), 65535, rng.randint(12000, 30000)])
    m = {
        "win_base": rng.randint(-40000, 60000),
        "win_width": width,
        "win_recip": round(2**28 / width),
        "electrode": rng.sample(range(NUM_ELECTRODES), NUM_CHANNELS),
        "offset": [rng.randint(-32768, 32767) if style == "wide" else rng.randint(-4096, 4096)
                   for _ in range(NUM_CHANNELS)],
        "t": [], "c": [], "charge": [],
    }
    for _ in range(NUM_ELECTRODES):
        t = rng.randint(0, 200)
        c = rng.randint(t, 255)
        if style == "flat":
            c = t
        charge = rng.choice([255, c, rng.randint(0, 255), rng.randint(t, c)])
        m["t"].append(t)
        m["c"].append(c)
        m["charge"].append(charge)
    if style == "table_random":
        # Maps the checker would reject: T above C, and a channel on electrode 24 or more
        for e in rng.sample(range(NUM_ELECTRODES), 6):
            m["t"][e] = rng.randint(100, 255)
            m["c"][e] = rng.randint(0, m["t"][e] // 2)
            m["charge"][e] = 255
        m["electrode"][rng.randrange(NUM_CHANNELS)] = rng.randint(NUM_ELECTRODES, 31)
        table = [rng.randint(0, 65535) for _ in range(LOUD_POINTS)]
    else:
        points = sorted(rng.randint(0, 32768) for _ in range(LOUD_POINTS))
        points[0] = rng.choice([0, points[0]])
        points[-1] = rng.choice([32768, points[-1]])
        table = points
    m["table"] = table
    return m


def map_image(m):
    img = [0] * MAP_WORDS
    img[W_LOUD0] = m["win_base"] & 0x3FFFF
    img[W_LOUD1] = (m["win_width"] & 0xFFFF) | ((m["win_recip"] & 0xFFFF) << 16)
    for c in range(NUM_CHANNELS):
        img[W_CHAN + c] = (m["electrode"][c] | (1 << 5) | (c << 11) |
                           ((m["offset"][c] & 0xFFFF) << 16))
    for e in range(NUM_ELECTRODES):
        img[W_ELEC_A + e] = m["t"][e] | (m["c"][e] << 8) | (2000 << 16)
        img[W_ELEC_B + e] = 0xFFFFFF | (1 << 24)
    for p in range(LOUD_POINTS):
        img[W_LOUD_TAB + p // 2] |= m["table"][p] << (16 * (p % 2))
    return img


def loudness(m, chan, env, gain):
    """Electrode and level of one channel, as the specification defines them."""
    electrode = m["electrode"][chan]
    if electrode >= NUM_ELECTRODES:
        return electrode, 0
    x = env + gain + m["offset"][chan]
    w = ((x - m["win_base"]) * m["win_recip"]) >> 12
    u = min(max(w, 0), 65536)
    index, frac = u >> 11, u & 0x7FF
    p = m["table"]
    if index == LOUD_POINTS - 1:
        loud = p[LOUD_POINTS - 1]
    else:
        loud = p[index] + (((p[index + 1] - p[index]) * frac) >> 11)
    t, c, q = m["t"][electrode], m["c"][electrode], m["charge"][electrode]
    raw = t + (((c - t) * loud + 16384) >> 15)
    return electrode, max(0, min(raw, c, q))


def random_record(rng, m, chan):
    """Inputs spread over the window, with some far below and above it."""
    kind = rng.random()
    offset = m["offset"][chan]
    if kind < 0.15:
        x = m["win_base"] - rng.randint(0, 20000)
    elif kind < 0.3:
        x = m["win_base"] + m["win_width"] + rng.randint(0, 20000)
    else:
        x = m["win_base"] + rng.randint(-200, m["win_width"] + 200)
    gain = -rng.randint(0, 30000) if rng.random() < 0.7 else 0
    env = x - gain - offset
    if env < 0 or env > 96256:
        env = rng.randint(0, 96256)
    return env, gain


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    styles = ["normal", "wide", "flat", "table_random"]
    maps = [random_map(rng, styles[i % len(styles)]) for i in range(NUM_MAPS)]

    records = []
    for index, m in enumerate(maps):
        for _ in range(PASSES_PER_MAP):
            for chan in range(NUM_CHANNELS):
                env, gain = random_record(rng, m, chan)
                electrode, level = loudness(m, chan, env, gain)
                records.append((index, chan, env, gain, electrode, level))

    # One more pass on map 0 for the forced-mismatch check
    force_chan = rng.randrange(NUM_CHANNELS)
    for chan in range(NUM_CHANNELS):
        env, gain = random_record(rng, maps[0], chan)
        electrode, level = loudness(maps[0], chan, env, gain)
        records.append((0, chan, env, gain, electrode, level))

    with open(out / "maps.hex", "w") as f:
        for m in maps:
            for word in map_image(m):
                f.write(f"{word:08x}\n")
    with open(out / "charge.hex", "w") as f:
        for m in maps:
            for level in m["charge"]:
                f.write(f"{level:02x}\n")
    with open(out / "records.hex", "w") as f:
        for index, chan, env, gain, electrode, level in records:
            f.write(f"{index:02x} {chan:02x} {env:05x} {gain & 0x3FFFF:05x} {electrode:02x} {level:02x}\n")
    with open(out / "counts.hex", "w") as f:
        f.write(f"{NUM_MAPS:08x}\n{len(records):08x}\n{force_chan:08x}\n")

    valid = [r for r in records if r[4] < NUM_ELECTRODES]
    clamp_c = sum(1 for r in valid if r[5] == maps[r[0]]["c"][r[4]])
    clamp_q = sum(1 for r in valid if maps[r[0]]["charge"][r[4]] < maps[r[0]]["c"][r[4]]
                  and r[5] == maps[r[0]]["charge"][r[4]])
    zero = sum(1 for r in records if r[5] == 0)
    print(f"{len(records)} records, {clamp_c} at C, {clamp_q} at the charge level, {zero} at 0")


if __name__ == "__main__":
    main()
