#!/usr/bin/env python3
"""Feedback paths of the canceller testbench, from the committed 24 kHz path models."""

import argparse
import pathlib

PATHS = ("closed", "open", "phone")
MICS = 2
TAPS = 64
FRACTION_BITS = 23

# The 24 kHz path models leave out the block's own delays between a receiver sample and
# the microphone sample that hears it. We put them in as whole samples from the group
# delays that the units specify: a wait of up to one slot for the slot tick, about 3.3
# samples of interpolator and modulator, and 18.2 samples of CIC and decimation
# half-bands (46,680 cycles). The canceller's bulk delay is set to the same figure, so
# its 64 taps line up with the 64 taps of each model.
BLOCK_DELAY = 23


def read_hex(path):
    words = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//"):
            continue
        value = int(line, 16)
        if value >= 1 << 31:
            value -= 1 << 32
        words.append(value / float(1 << FRACTION_BITS))
    if len(words) != MICS * TAPS:
        raise SystemExit(f"{path.name}: {len(words)} taps, expected {MICS * TAPS}")
    return words


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    cases = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
    out = pathlib.Path(args.out)
    (out / "seed.txt").write_text(f"{args.seed}\n")
    for index, name in enumerate(PATHS):
        taps = read_hex(cases / f"feedback_{name}_24k.hex")
        length = BLOCK_DELAY + TAPS
        lines = [f"{name} {BLOCK_DELAY} {length} {length}"]
        for mic in range(MICS):
            lines += ["0.0"] * BLOCK_DELAY
            lines += [f"{v:.12e}" for v in taps[mic * TAPS:(mic + 1) * TAPS]]
        (out / f"path{index}.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
