#!/usr/bin/env python3
"""Writes the run parameters of one binaural link test seed to run.txt."""

import argparse
import pathlib
import random

# Seed 1 and 2 pull in while stimulating, in the two drift directions; 3 and 4 step
# while quiet and add role mismatches, the largest delay and offsets, and chip errors.
# Seed 5 runs both sides at one clock rate and sweeps the modem delay so that the
# follower's sync decisions and strobes fall on every phase around its slot tick.
RUNS = {
    1: dict(stimulating_pull_in=1, ppm=200, reset_leader=1, reset_follower=0,
            mismatch=0, sweep_side=0, flip_permille=0),
    2: dict(stimulating_pull_in=1, ppm=-200, reset_leader=0, reset_follower=1,
            mismatch=0, sweep_side=1, flip_permille=0),
    3: dict(stimulating_pull_in=0, ppm=200, reset_leader=1, reset_follower=1,
            mismatch=1, sweep_side=0, flip_permille=20, delay_cycles=2560,
            offset_cycles=1280),
    4: dict(stimulating_pull_in=0, ppm=-200, reset_leader=1, reset_follower=0,
            mismatch=1, sweep_side=1, flip_permille=20, delay_cycles=0,
            offset_cycles=-1280),
    5: dict(stimulating_pull_in=0, ppm=0, reset_leader=0, reset_follower=0,
            mismatch=0, sweep_side=0, flip_permille=0, delay_cycles=0,
            offset_cycles=0, tick_sweep=1, sweep_step=64),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    run = dict(RUNS.get(args.seed, RUNS[1 + args.seed % 5]))
    run.setdefault("tick_sweep", 0)
    run.setdefault("sweep_step", 0)
    run.setdefault("delay_cycles", rng.randint(0, 2560))
    run.setdefault("offset_cycles", rng.randint(-1280, 1280))
    run["down_count"] = rng.randint(1, 6)
    # The follower starts just outside one link bit behind, which it can only close by
    # lengthening about 2,520 cycles while it stimulates
    run["start_error"] = 42 if run["stimulating_pull_in"] else rng.randint(-1280, 1280)
    run["traffic_slots"] = 150

    path = pathlib.Path(args.out) / "run.txt"
    with path.open("w") as out:
        for key, value in run.items():
            out.write(f"{key} {value}\n")


if __name__ == "__main__":
    main()
