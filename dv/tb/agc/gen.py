#!/usr/bin/env python3
"""Stimulus and bit-true AGC model for tb_agc."""

import math
import argparse
from pathlib import Path

import numpy as np

SAMPLE_W = 24
FULL_SCALE = 1 << (SAMPLE_W - 1)
SAMPLE_MASK = (1 << SAMPLE_W) - 1
# the level is taken at the 18-bit sample scale
LEVEL_OFFSET = SAMPLE_W - 18
LOG_FRAC = 12
DET_FRAC = 16
SLOPE_FRAC = 8
MANT_FRAC = 15
MAX_SHIFT = SAMPLE_W + 18
MIX_ONE = 256

LOG_BASE = [round(65536 * math.log2(1 + k / 64)) for k in range(64)] + [65536]
EXP_BASE = [round(2**20 * 2 ** (k / 64)) - 2**20 for k in range(64)] + [2**20]


def log2_q612(x):
    """Leading one, 64-segment table, linear interpolation, rounded to 12 bits."""
    if x == 0:
        return 0
    exponent = x.bit_length() - 1
    mant = ((x << 18) >> exponent) & 0x3FFFF
    index, pos = mant >> 12, mant & 0xFFF
    delta = LOG_BASE[index + 1] - LOG_BASE[index]
    fraction = LOG_BASE[index] + ((delta * pos) >> 12)
    return (exponent << LOG_FRAC) + ((fraction + 8) >> 4)


def exp2_q612(x):
    """Mantissa in Q1.15 and integer shift of 2^(x / 4096)."""
    shift = x >> LOG_FRAC
    index, pos = (x >> 6) & 63, x & 63
    delta = EXP_BASE[index + 1] - EXP_BASE[index]
    wide = 2**20 + EXP_BASE[index] + ((delta * pos) >> 6)
    return ((wide + 16) >> 5) & 0xFFFF, shift


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


ATTEN_MAX = 1 << 17


class Agc:
    def __init__(self):
        self.fast = 0
        self.slow = 0
        self.hold = 0
        self.holding = False
        self.own = 0
        self.held = 0
        self.ends = {"reached": 0, "run down": 0, "map": 0}

    @staticmethod
    def track(state, target, attack, release):
        diff = target - state
        return state + (diff >> (attack if target > state else release))

    @staticmethod
    def excess(state, threshold, slope):
        over = (state >> DET_FRAC) - threshold
        return 0 if over <= 0 else over * slope

    @staticmethod
    def attenuation(value):
        rounded = (value + (1 << (SLOPE_FRAC - 1))) >> SLOPE_FRAC
        return -(1 << 17) if rounded >= (1 << 17) else -rounded

    def step(self, mic, aux, p):
        src = p["src"]
        if src == 1:
            x = aux
        elif src == 2:
            x = (mic * (MIX_ONE - p["weight"]) + aux * p["weight"] + 128) >> 8
        else:
            x = mic
        level = max(log2_q612(abs(x)) - (LEVEL_OFFSET << LOG_FRAC), 0) << DET_FRAC
        self.fast = self.track(self.fast, level, p["fa"], p["fr"])
        self.slow = self.track(self.slow, level, p["sa"], p["sr"])
        fast_excess = self.excess(self.fast, p["thr"], p["slope"])
        slow_excess = self.excess(self.slow, p["thr"], p["slope"])
        own = -self.attenuation(max(fast_excess, slow_excess))
        self.own = own
        # linked attenuation on every paired sample, whatever the map bit, then the last
        # linked value decaying by at least one per sample while it stays above our own
        if p["link"]:
            applied = p["linked"]
            self.hold = applied
            self.holding = True
        elif self.holding and p["agc_link"] and self.hold > own:
            applied = self.hold
            self.held += 1
            self.hold -= max(self.hold >> p["sr"], 1)
        else:
            if self.holding:
                if not p["agc_link"]:
                    self.ends["map"] += 1
                elif self.hold == 0:
                    self.ends["run down"] += 1
                else:
                    self.ends["reached"] += 1
            applied = own
            self.hold = 0
            self.holding = False
        gain = -applied
        mant, shift = exp2_q612(gain)
        out_shift = MAX_SHIFT if shift < -(MAX_SHIFT - MANT_FRAC) else MANT_FRAC - shift
        return sat((x * mant + (1 << (out_shift - 1))) >> out_shift, SAMPLE_W)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out_dir = args.out_dir
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    base = dict(src=0, weight=64, thr=14 << LOG_FRAC, slope=128, fa=2, fr=8, sa=6, sr=11,
                link=0, agc_link=0, linked=0)
    linked = dict(base, agc_link=1, link=1, sr=3)
    segments = [
        (400, dict(base), "steps"),
        (300, dict(base, src=1), "steps"),
        (300, dict(base, src=2, weight=200), "steps"),
        (200, dict(base, src=2, weight=0), "steps"),
        (200, dict(base, src=3, fa=0, fr=0, sa=31, sr=31), "steps"),
        (300, dict(base, thr=-(20 << LOG_FRAC) & 0x3FFFF, slope=255, fa=1, fr=1), "noise"),
        (300, dict(base, thr=(3 << LOG_FRAC) + 1234, slope=37, fa=4, fr=14, sa=9, sr=20), "noise"),
        (200, dict(base, thr=-(1 << LOG_FRAC) & 0x3FFFF, slope=200, fa=0, fr=3), "quiet"),
        # linked AGC: pairing, loss with decay, re-lock, linking off in the map, no lock
        (150, linked, "linked"),
        (120, dict(linked, link=0), "steps"),
        (100, linked, "linked"),
        (60, dict(linked, link=0, sr=0), "steps"),
        (100, dict(linked, sr=6), "linked"),
        (20, dict(linked, link=0, sr=6), "steps"),
        (100, dict(linked, agc_link=0), "linked"),
        (100, dict(linked, link=1, sr=31), "linked"),
        (200, dict(linked, link=0, sr=31), "quiet"),
        (100, dict(base, link=1), "linked"),
        # decay end: small linked values, then a quiet input whose own attenuation stays
        # at zero, so the hold runs down one step per sample to zero and ends
        (40, dict(linked, sr=20), "small"),
        (400, dict(linked, link=0, sr=20), "quiet"),
        (40, dict(linked, sr=9), "small"),
        (300, dict(linked, link=0, sr=9), "quiet"),
        # a hold that the full-range value starts, on the shortest step that still runs
        (30, dict(linked, sr=5), "full"),
        (700, dict(linked, link=0, sr=5), "quiet"),
        # pairing goes on after the map clears agc_link, and the hold is dropped after it
        (60, dict(linked, agc_link=0), "linked"),
        (40, dict(linked, link=0, agc_link=0), "steps"),
    ]
    model = Agc()
    lines = []
    expected = []
    own = []
    n = 0
    for count, params, kind in segments:
        thr = params["thr"]
        signed_thr = thr - (1 << 18) if thr >= (1 << 17) else thr
        p = dict(params, thr=signed_thr)
        for i in range(count):
            if kind == "small":
                p = dict(p, linked=int(rng.integers(2, 8)) << 6)
            elif kind == "full":
                p = dict(p, linked=ATTEN_MAX)
            if kind in ("small", "full"):
                mic = int(rng.integers(-160, 160))
                aux = int(rng.integers(-160, 160))
            if kind == "linked":
                # the link hands over decoded codes, the top code standing for 2^17
                code = int(rng.integers(0, 2048)) if i % 7 else 2047
                p = dict(p, linked=ATTEN_MAX if code == 2047 else code << 6)
            if kind in ("steps", "linked"):
                amp = [0.003, 0.05, 0.7, 0.01, 0.9][(i // 60) % 5]
                mic = sat(int(round(amp * FULL_SCALE * math.sin(2 * math.pi * 1000 * n / 24000))), SAMPLE_W)
                aux = sat(int(round(0.3 * FULL_SCALE * math.sin(2 * math.pi * 450 * n / 24000))), SAMPLE_W)
            elif kind in ("small", "full"):
                pass
            elif kind == "quiet":
                # around one LSB of an 18-bit sample, where the level clamps at zero
                mic = int(rng.integers(-160, 160))
                aux = int(rng.integers(-160, 160))
            else:
                mic = int(rng.integers(-FULL_SCALE, FULL_SCALE))
                aux = int(rng.integers(-FULL_SCALE, FULL_SCALE))
            expected.append(model.step(mic, aux, p))
            own.append(model.own)
            lines.append(f"{mic & SAMPLE_MASK:06x} {aux & SAMPLE_MASK:06x} {p['src']:x} {p['weight']:02x} "
                         f"{thr & 0x3FFFF:05x} {p['slope']:02x} {p['fa']:02x} {p['fr']:02x} "
                         f"{p['sa']:02x} {p['sr']:02x} {p['link']:x} {p['agc_link']:x} "
                         f"{p['linked']:05x}\n")
            n += 1
    (out_dir / "stim.mem").write_text("".join(lines))
    (out_dir / "expected.mem").write_text("".join(f"{y & SAMPLE_MASK:06x}\n" for y in expected))
    (out_dir / "own.mem").write_text("".join(f"{a:05x}\n" for a in own))
    (out_dir / "counts.txt").write_text(f"{len(lines)}\n")
    mics = [int(line[:6], 16) for line in lines]
    mics = [m - (1 << SAMPLE_W) if m >= FULL_SCALE else m for m in mics]
    attenuated = sum(1 for m, y in zip(mics, expected) if abs(y) < abs(m))
    print(f"model: {len(lines)} samples, {attenuated} attenuated, {model.held} on the held linked value, "
          f"holds ended: " + ", ".join(f"{count} {how}" for how, count in model.ends.items()))
    # every way a hold can end must occur, or the stimulus no longer tests it
    missing = [how for how, count in model.ends.items() if count == 0]
    if missing:
        raise SystemExit(f"gen.py: no hold ended by {', '.join(missing)}")


if __name__ == "__main__":
    main()
