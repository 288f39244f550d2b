#!/usr/bin/env python3
"""Writes the resampler kernel that tb_i2s reads into its model, one value a line."""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))

from gen_resamp_table import points  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    values = points()
    (args.out / "kernel.txt").write_text("".join(f"{v}\n" for v in values))
    print(f"{len(values)} kernel points", file=sys.stderr)


if __name__ == "__main__":
    main()
