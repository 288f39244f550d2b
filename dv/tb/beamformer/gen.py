#!/usr/bin/env python3
"""Stimulus and bit-true beamformer model for tb_beamformer."""

import argparse
from pathlib import Path

import numpy as np

SAMPLE_W = 24
FULL_SCALE = 1 << (SAMPLE_W - 1)
# bits the sample gained over 18, which the energy, gain and power scales absorb
EXTRA = SAMPLE_W - 18
TAPS = 8
TAP_W = 24
TAP_FRAC = 22
FIR_FRAC = 15
ENERGY_EPS = 1 << (16 + 2 * EXTRA)
GAIN_SHIFT = 16 + EXTRA
UPDATE_BIAS = FIR_FRAC + EXTRA
POWER_SHIFT = 6
POWER_IN_SHIFT = 16 + EXTRA
MANT_FRAC = 15
EXP_BASE = [round(2**20 * 2 ** (k / 64)) - 2**20 for k in range(64)] + [2**20]
BOUND_SHIFT = 7
COUNT_MAX = 0xFFFF
RECIP = [round(2**15 / (1 + (i + 0.5) / 16)) for i in range(16)]

OMNI, FIXED, ADAPTIVE = 0, 1, 2
EV_MICS_BOTH_OUT = 0x11
EV_BF_RESET = 0x13
FS = 24000.0
DELAY = 0.8

# Forced divergence: taps trained on an interferer near the front, then the
# interferer jumps behind the array
DIVERGE_TRAIN = 800
DIVERGE_AFTER = 600


def exp2_fraction(fraction):
    """blw_exp2 mantissa (Q1.15) of a Q6.12 value between 0 and 1."""
    index, pos = fraction >> 6, fraction & 63
    delta = EXP_BASE[index + 1] - EXP_BASE[index]
    wide = 2**20 + EXP_BASE[index] + ((delta * pos) >> 6)
    return (wide + 16) >> 5


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


class Beamformer:
    def __init__(self, fir):
        self.fir = fir
        self.front = [0] * TAPS
        self.rear = [0] * TAPS
        self.bwd = [0] * TAPS
        self.taps = [0] * TAPS
        self.out_power = 0
        self.fwd_power = 0
        self.run = 0
        self.both_out = False

    def step(self, f, r, excluded, map_mode, mu, bound, margin, hold):
        events = []
        mode = OMNI if excluded else (map_mode if map_mode in (FIXED, ADAPTIVE) else OMNI)
        adaptive = mode == ADAPTIVE
        self.front = [f] + self.front[:-1]
        self.rear = [r] + self.rear[:-1]
        fwd = sat(rnd((f << FIR_FRAC) - sum(b * x for b, x in zip(self.fir, self.rear)), FIR_FRAC), SAMPLE_W)
        bwd = sat(rnd((r << FIR_FRAC) - sum(b * x for b, x in zip(self.fir, self.front)), FIR_FRAC), SAMPLE_W)
        self.bwd = [bwd] + self.bwd[:-1]
        filtered = sat(rnd((fwd << TAP_FRAC) - sum(w * x for w, x in zip(self.taps, self.bwd)), TAP_FRAC),
                       SAMPLE_W)
        energy = sum(x * x for x in self.bwd) + ENERGY_EPS
        msb = energy.bit_length() - 1
        recip = RECIP[(energy >> (msb - 4)) & 15]
        gain = rnd(recip * mu * filtered, GAIN_SHIFT)
        shift = msb - UPDATE_BIAS
        if adaptive:
            self.taps = [sat(w + rnd(gain * x, shift), TAP_W) for w, x in zip(self.taps, self.bwd)]
        self.out_power = self.out_power - (self.out_power >> POWER_SHIFT) + ((filtered * filtered) >> POWER_IN_SHIFT)
        self.fwd_power = self.fwd_power - (self.fwd_power >> POWER_SHIFT) + ((fwd * fwd) >> POWER_IN_SHIFT)
        threshold = ((self.fwd_power >> POWER_SHIFT) * exp2_fraction(margin & 0xFFF)) << (margin >> 12)
        hit = ((self.out_power >> POWER_SHIFT) << MANT_FRAC) > threshold
        limit = bound << BOUND_SHIFT
        tap_div = bound != 0 and any(w > limit or w < -limit for w in self.taps)
        power_div = adaptive and hit and hold != 0 and self.run + 1 >= hold
        divergence = adaptive and (tap_div or power_div)
        if not adaptive or divergence:
            self.taps = [0] * TAPS
            self.out_power = self.fwd_power
        if not adaptive or divergence or not hit:
            self.run = 0
        else:
            self.run = min(self.run + 1, COUNT_MAX)
        both = excluded == 3
        if both and not self.both_out:
            events.append((EV_MICS_BOTH_OUT, 0))
        self.both_out = both
        if divergence:
            events.append((EV_BF_RESET, (int(power_div) << 1) | int(tap_div)))
        if mode == FIXED:
            out = fwd
        elif mode == ADAPTIVE:
            out = filtered
        else:
            out = {1: r, 3: 0}.get(excluded, f)
        return out, events


def fractional_delay(delay, taps=TAPS):
    n = np.arange(taps)
    h = np.sinc(n - delay - 0.5) * np.hamming(taps)
    h /= h.sum()
    return [int(round(v * (1 << FIR_FRAC))) for v in h]


def moving_pair(n, degrees):
    """Front and rear samples of a weak target ahead and a loud tone arriving from an angle."""
    t = n / FS
    tau = DELAY / FS
    lag = tau * np.cos(np.radians(degrees))
    front = 0.02 * np.sin(2 * np.pi * 700 * t) + 0.25 * np.sin(2 * np.pi * 1300 * (t - max(0.0, -lag)) + 1.0)
    rear = 0.02 * np.sin(2 * np.pi * 700 * (t - tau)) + 0.25 * np.sin(2 * np.pi * 1300 * (t - max(0.0, lag)) + 1.0)
    return sat(int(round(front * FULL_SCALE)), SAMPLE_W), sat(int(round(rear * FULL_SCALE)), SAMPLE_W)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out_dir = args.out_dir
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    fir = fractional_delay(DELAY)

    # (samples, excluded, mode, mu, bound, margin, hold, source), where the source is the
    # fixed scene, noise, or the angle of the interferer in degrees
    segments = [
        (200, 0, OMNI, 0, 0, 0, 0, "scene"),
        (400, 0, FIXED, 0, 0, 0, 0, "scene"),
        (1500, 0, ADAPTIVE, 64, 0, 0xFFFF, 0, "scene"),
        (120, 0, ADAPTIVE, 200, 4, 0xFFFF, 0, "scene"),
        (200, 0, ADAPTIVE, 255, 0, 0, 3, "scene"),
        (100, 1, ADAPTIVE, 64, 0, 0xFFFF, 0, "scene"),
        (60, 3, ADAPTIVE, 64, 0, 0xFFFF, 0, "scene"),
        (60, 2, FIXED, 64, 0, 0xFFFF, 0, "scene"),
        (300, 0, ADAPTIVE, 64, 0x4000, 0xFFFF, 0, "scene"),
        (300, 0, ADAPTIVE, 255, 0, 0x100, 20, "noise"),
        (300, 0, ADAPTIVE, 255, 0x2000, 0x0800, 4, "noise"),
        (100, 0, 3, 255, 0, 0, 0, "noise"),
        (DIVERGE_TRAIN, 0, ADAPTIVE, 8, 0, 0x1000, 24, 30),
        (DIVERGE_AFTER, 0, ADAPTIVE, 8, 0, 0x1000, 24, 180),
    ]
    total = sum(s[0] for s in segments)
    t = np.arange(total + TAPS) / FS
    tau = DELAY / FS
    target = 0.3 * np.sin(2 * np.pi * 700 * t) + 0.1 * np.sin(2 * np.pi * 1900 * t)
    target_late = 0.3 * np.sin(2 * np.pi * 700 * (t - tau)) + 0.1 * np.sin(2 * np.pi * 1900 * (t - tau))
    interferer = 0.25 * np.sin(2 * np.pi * 1300 * t + 1.0)
    interferer_late = 0.25 * np.sin(2 * np.pi * 1300 * (t - tau) + 1.0)
    front = target + interferer_late
    rear = target_late + interferer

    model = Beamformer(fir)
    stim = []
    outputs = []
    events = []
    n = 0
    for count, excluded, mode, mu, bound, margin, hold, source in segments:
        for _ in range(count):
            if source == "noise":
                f = int(rng.integers(-FULL_SCALE, FULL_SCALE))
                r = int(rng.integers(-FULL_SCALE, FULL_SCALE))
            elif source != "scene":
                f, r = moving_pair(n, source)
            else:
                f = sat(int(round(front[n] * FULL_SCALE)), SAMPLE_W)
                r = sat(int(round(rear[n] * FULL_SCALE)), SAMPLE_W)
            out, evs = model.step(f, r, excluded, mode, mu, bound, margin, hold)
            stim.append((f, r, excluded, mode, mu, bound, margin, hold))
            outputs.append(out)
            events.extend(evs)
            n += 1

    with open(out_dir / "fir.mem", "w") as fh:
        for b in fir:
            fh.write(f"{b & 0xFFFF:04x}\n")
    with open(out_dir / "stim.mem", "w") as fh:
        for f, r, excluded, mode, mu, bound, margin, hold in stim:
            fh.write(f"{f & 0xFFFFFF:06x} {r & 0xFFFFFF:06x} {excluded:x} {mode:x} {mu:02x} "
                     f"{bound:04x} {margin:04x} {hold:04x}\n")
    with open(out_dir / "expected.mem", "w") as fh:
        for out in outputs:
            fh.write(f"{out & 0xFFFFFF:06x}\n")
    with open(out_dir / "events.mem", "w") as fh:
        for code, arg in events:
            fh.write(f"{code:02x} {arg:06x}\n")
    with open(out_dir / "counts.txt", "w") as fh:
        fh.write(f"{len(stim)} {len(events)}\n")
    with open(out_dir / "divergence.txt", "w") as fh:
        fh.write(f"{total - DIVERGE_AFTER - DIVERGE_TRAIN} {total - DIVERGE_AFTER} {total}\n")

    fixed = np.array(outputs[200:600], dtype=float)
    adapted = np.array(outputs[2000:2100], dtype=float)
    print(f"model: {len(stim)} samples, {len(events)} events, "
          f"fixed rms {np.sqrt(np.mean(fixed**2)):.0f}, adapted rms {np.sqrt(np.mean(adapted**2)):.0f}")


if __name__ == "__main__":
    main()
