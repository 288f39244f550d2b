#!/usr/bin/env python3
"""Filterbank results through envelope and noise reduction, with the expected records."""

import argparse
import math
import random
import re
from pathlib import Path

NUM_CHANNELS = 24
MAP_WORDS = 128
NUM_SEGMENTS = 6
PASSES_PER_SEGMENT = 40


def package_width(name):
    text = (Path(__file__).resolve().parents[3] / "rtl" / "pkg" / "blw_pkg.sv").read_text()
    return int(re.search(r"localparam int unsigned %s = (\d+);" % name, text).group(1))


# fraction bits of a filterbank result, taken off the halved log2
FB_OUT_FRAC = package_width("FbOutFrac")
FB_OUT_W = 29 + FB_OUT_FRAC

OUT_MASK = (1 << FB_OUT_W) - 1

W_ENV, W_NR0, W_NR1, W_NR2 = 4, 5, 6, 7

# log2 table of the library: round(2^16 * log2(1 + k/64)), k = 0..64
LOG_TABLE = [int(math.floor(65536 * math.log2(1 + k / 64) + 0.5)) for k in range(65)]


def log2_q12(x):
    """Library log2 in Q6.12: leading one, 6-bit segment, 12-bit linear step, round to 12 bits."""
    if x == 0:
        return 0
    exponent = x.bit_length() - 1
    mantissa = ((x << 18) >> exponent) - (1 << 18)
    index, position = mantissa >> 12, mantissa & 0xFFF
    base = LOG_TABLE[index]
    delta = LOG_TABLE[index + 1] - base
    fraction = base + ((delta * position) >> 12)
    return (exponent << 12) + ((fraction + 8) >> 4)


class Model:
    """Envelope smoother and noise reduction per channel, as the specification defines them."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.state = [0] * NUM_CHANNELS
        self.floor = [0] * NUM_CHANNELS
        self.gain = [0] * NUM_CHANNELS

    def step(self, m, chan, re, im):
        half = max(0, (log2_q12(re * re + im * im) >> 1) - (FB_OUT_FRAC << 12))
        diff = (half << 8) - self.state[chan]
        self.state[chan] += (diff * m["alpha"]) >> 16
        env = self.state[chan] >> 8

        floor = min(env, self.floor[chan] + m["rise"])
        self.floor[chan] = floor
        snr = env - floor
        if snr >= m["knee"]:
            target = 0
        else:
            target = -min(((m["knee"] - snr) * m["slope"] + 128) >> 8, m["floor"])
        gain = self.gain[chan]
        gap = target - gain
        if gap > m["slew_up"]:
            gain += m["slew_up"]
        elif gap < -m["slew_down"]:
            gain -= m["slew_down"]
        else:
            gain = target
        self.gain[chan] = gain
        return env, gain


def random_map(rng):
    return {
        "alpha": rng.choice([65535, 32768, rng.randint(1, 65535), rng.randint(200, 3000), 0]),
        "rise": rng.choice([0, rng.randint(1, 400), 65535]),
        "knee": rng.randint(0, 65535),
        "slope": rng.randint(0, 511),
        "floor": rng.choice([0, rng.randint(0, 65535), 65535]),
        "slew_up": rng.choice([0, rng.randint(1, 2000), 65535]),
        "slew_down": rng.choice([0, rng.randint(1, 4000), 65535]),
    }


def map_image(m):
    img = [0] * MAP_WORDS
    img[W_ENV] = m["alpha"]
    img[W_NR0] = m["knee"] | (m["rise"] << 16)
    img[W_NR1] = m["floor"] | (m["slope"] << 16)
    img[W_NR2] = m["slew_up"] | (m["slew_down"] << 16)
    return img


def random_result(rng, level):
    """A complex result near 2^level, with zeros and full scale now and then."""
    kind = rng.random()
    limit = 1 << (FB_OUT_W - 1)
    if kind < 0.03:
        return 0, 0
    if kind < 0.06:
        return rng.choice([-limit, limit - 1]), rng.choice([-limit, limit - 1])
    magnitude = int(2 ** min(level + rng.uniform(-1, 1), FB_OUT_W - 1.01))
    return rng.randint(-magnitude, magnitude), rng.randint(-magnitude, magnitude)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    model = Model()
    level = [rng.uniform(0, FB_OUT_W - 2) for _ in range(NUM_CHANNELS)]
    with open(out / "maps.hex", "w") as fmap, open(out / "segments.hex", "w") as fseg, \
            open(out / "records.hex", "w") as frec:
        for segment in range(NUM_SEGMENTS):
            m = random_map(rng)
            reset = segment > 0 and rng.random() < 0.4
            if reset:
                model.reset()
            for word in map_image(m):
                fmap.write(f"{word:08x}\n")
            fseg.write(f"{int(reset):08x} {PASSES_PER_SEGMENT:08x}\n")
            for _ in range(PASSES_PER_SEGMENT):
                for chan in range(NUM_CHANNELS):
                    level[chan] = min(max(level[chan] + rng.uniform(-3, 3), 0), FB_OUT_W - 1)
                    re, im = random_result(rng, level[chan])
                    env, gain = model.step(m, chan, re, im)
                    frec.write(f"{re & OUT_MASK:08x} {im & OUT_MASK:08x} "
                               f"{env:05x} {gain & 0x3FFFF:05x}\n")
    with open(out / "counts.hex", "w") as f:
        f.write(f"{NUM_SEGMENTS:08x}\n")
    print(f"{NUM_SEGMENTS} segments of {PASSES_PER_SEGMENT} passes")


if __name__ == "__main__":
    main()
