#!/usr/bin/env python3
"""Bit-true model of the library exp2, with an accuracy check against 2.0 ** f."""

import argparse
import math
from pathlib import Path

SEGMENTS = 64
TABLE_FRAC = 20
IN_FRAC = 12
POS_BITS = 6
MANT_FRAC = 15
IN_WIDTH = 18

TABLE = [math.floor(2**TABLE_FRAC * 2 ** (k / SEGMENTS) + 0.5) for k in range(SEGMENTS + 1)]


def exp2_model(x):
    """x is the signed Q6.12 input; returns (mantissa Q1.15, shift)."""
    shift = x >> IN_FRAC
    fraction = x & ((1 << IN_FRAC) - 1)
    index = fraction >> POS_BITS
    position = fraction & ((1 << POS_BITS) - 1)
    value = TABLE[index] + (((TABLE[index + 1] - TABLE[index]) * position) >> POS_BITS)
    round_bits = TABLE_FRAC - MANT_FRAC
    return (value + (1 << (round_bits - 1))) >> round_bits, shift


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out = args.out
    out.mkdir(parents=True, exist_ok=True)

    # Interpolation error is at most (1/64)^2 / 8 * ln(2)^2 * 2 = 2.9e-5, the final rounding
    # half an LSB, table rounding and the floor of the product 1.5 * 2^-20 together
    bound = (1 / SEGMENTS) ** 2 / 8 * math.log(2) ** 2 * 2 + 2.0 ** -(MANT_FRAC + 1) + 1.5 * 2.0**-TABLE_FRAC
    worst = 0.0
    for fraction in range(1 << IN_FRAC):
        mantissa, shift = exp2_model(fraction)
        assert shift == 0
        if not 32768 <= mantissa <= 65535:
            raise SystemExit(f"mantissa {mantissa} out of range at fraction {fraction}")
        error = abs(mantissa / 2**MANT_FRAC - 2 ** (fraction / 2**IN_FRAC))
        worst = max(worst, error)
        if error > bound:
            raise SystemExit(f"exp2 model error {error:.3e} at fraction {fraction} exceeds {bound:.3e}")
    print(f"exp2 model: worst error {worst:.3e} (bound {bound:.3e})")

    # Every input word, in two's complement
    with open(out / "exp2.txt", "w") as f:
        for word in range(1 << IN_WIDTH):
            x = word - (1 << IN_WIDTH) if word >> (IN_WIDTH - 1) else word
            mantissa, shift = exp2_model(x)
            f.write(f"{word:x} {mantissa:x} {shift & 0x3F:x}\n")


if __name__ == "__main__":
    main()
