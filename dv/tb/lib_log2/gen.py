#!/usr/bin/env python3
"""Bit-true model of the library log2, with an accuracy check against math.log2."""

import argparse
import math
import random
from pathlib import Path

SEGMENTS = 64
TABLE_FRAC = 16
MANT_BITS = 18
POS_BITS = 12
OUT_FRAC = 12
WIDTHS = (48, 16)

TABLE = [math.floor(2**TABLE_FRAC * math.log2(1 + k / SEGMENTS) + 0.5) for k in range(SEGMENTS + 1)]


def log2_model(x):
    if x == 0:
        return 0
    exponent = x.bit_length() - 1
    mantissa = ((x << MANT_BITS) >> exponent) - (1 << MANT_BITS)
    index = mantissa >> POS_BITS
    position = mantissa & ((1 << POS_BITS) - 1)
    fraction = TABLE[index] + (((TABLE[index + 1] - TABLE[index]) * position) >> POS_BITS)
    shift = TABLE_FRAC - OUT_FRAC
    return (exponent << OUT_FRAC) + ((fraction + (1 << (shift - 1))) >> shift)


def check_accuracy(values):
    # One output LSB covers table rounding, interpolation and the final rounding together
    bound = 2.0**-OUT_FRAC
    worst = 0.0
    for x in values:
        if x == 0:
            continue
        error = abs(log2_model(x) / 2**OUT_FRAC - math.log2(x))
        worst = max(worst, error)
        if error > bound:
            raise SystemExit(f"log2 model error {error:.3e} at x = {x} exceeds {bound:.3e}")
    return worst


def vectors(width, rng):
    values = [0, 1, 2, 3, (1 << width) - 1, (1 << (width - 1)), (1 << (width - 1)) + 1]
    for bit in range(width):
        values += [1 << bit, (1 << bit) - 1 if bit else 0, (1 << bit) | rng.getrandbits(bit) if bit else 1]
    for _ in range(3000):
        bits = rng.randint(1, width)
        values.append(rng.getrandbits(bits))
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out = args.out
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    # Every 18-bit mantissa occurs below 2^19. Wider inputs add at most 1.44 * 2^-18 of
    # truncation error, which the margin of the sweep covers, and their vectors are checked too.
    worst = check_accuracy(range(1, 1 << 19))
    print(f"log2 model: worst error {worst:.3e} over x < 2^19 (bound {2.0**-OUT_FRAC:.3e})")
    for width in WIDTHS:
        values = vectors(width, rng)
        check_accuracy(values)
        with open(out / f"log2_w{width}.txt", "w") as f:
            for x in values:
                f.write(f"{x:x} {log2_model(x):x}\n")


if __name__ == "__main__":
    main()
