#!/usr/bin/env python3
"""Inputs of the receiver output testbench, written into the run directory.

lowpass.txt holds the analysis filter of the receiver model: an elliptic low-pass to
10 kHz in second-order sections, run on 32-cycle sums of the stream. overshoot.txt holds
the input that drives the interpolator to its overshoot bound, from the committed taps.
"""

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy import signal

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))
import gen_rcv_tables as tables  # noqa: E402

CLOCK_HZ = 61.44e6
WINDOW = 32
PASS_HZ = 10000.0


def lowpass():
    rate = CLOCK_HZ / WINDOW
    return signal.ellip(12, 0.01, 140, PASS_HZ, btype="low", fs=rate, output="sos")


def worst_input():
    h = tables.composite()
    sums = [np.abs(h[p::tables.INTERP]).sum() for p in range(tables.INTERP)]
    phase = int(np.argmax(sums))
    branch = h[phase::tables.INTERP]
    # x[n - k] carries the sign of tap k of the branch, so in time order we reverse it
    signs = [1 if v >= 0 else -1 for v in branch[::-1]]
    return max(sums), signs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out = Path(args.out)

    sos = lowpass()
    with open(out / "lowpass.txt", "w") as f:
        f.write(f"{len(sos)}\n")
        for row in sos:
            f.write(" ".join(f"{v:.17e}" for v in row) + "\n")

    bound, signs = worst_input()
    with open(out / "overshoot.txt", "w") as f:
        f.write(f"{bound:.6f}\n{len(signs)}\n")
        f.write("\n".join(str(v) for v in signs) + "\n")
    print(f"overshoot bound {bound:.4f} from {len(signs)} samples, {len(sos)} filter sections")


if __name__ == "__main__":
    main()
