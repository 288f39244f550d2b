#!/usr/bin/env python3
"""PDM stimulus and bit-true decimator model for tb_decimator."""

import re
import argparse
from pathlib import Path

import numpy as np

SLOTS = 720
PERIODS_PER_SLOT = 128
PDM_RATE = 3_072_000
PDM_PERIOD_CYCLES = 20
SAMPLE_RATE = 24_000
CIC_WIDTH = 22
CIC_ORDER = 4
CIC_RATE = 32
SAMPLE_W = 24
COEF_FRAC = 17
# The first stage keeps 6 fraction bits below a CIC unit, the sample 3
FIRST_FRAC = 6
FIRST_W = CIC_WIDTH + FIRST_FRAC
HB1_SHIFT = COEF_FRAC - FIRST_FRAC
HB2_SHIFT = COEF_FRAC + FIRST_FRAC - 3

FRONT_TONE_HZ = 1000.0
FRONT_AMPLITUDE = 0.5
REAR_TONE_HZ = 3000.0
REAR_AMPLITUDE = 0.25
SNR_WINDOW = 480
SNR_START = SLOTS - SNR_WINDOW


def read_coefficients(name):
    pkg = Path(__file__).resolve().parents[3] / "rtl" / "pkg" / "blw_coef_pkg.sv"
    text = pkg.read_text()
    match = re.search(r"\b" + name + r"\s*\[\s*\w+\s*\]\s*=\s*'\{(.*?)\};", text, re.S)
    if match is None:
        raise SystemExit(f"gen.py: coefficient table {name} not found in {pkg}")
    values = [int(sign + digits) for sign, digits in re.findall(r"(-?)18'sd(\d+)", match.group(1))]
    return np.array(values, dtype=np.int64)


def sigma_delta(signal, seed):
    """Second-order modulator with a one-bit quantizer, bits as 0/1."""
    rng = np.random.default_rng(seed)
    dither = rng.uniform(-1e-3, 1e-3, len(signal))
    i1 = 0.0
    i2 = 0.0
    bits = np.zeros(len(signal), dtype=np.int64)
    y = 1.0
    for n, x in enumerate(signal):
        i1 += x - y
        i2 += i1 - y
        y = 1.0 if i2 + dither[n] >= 0 else -1.0
        bits[n] = 1 if y > 0 else 0
    return bits


def wrap(value, width):
    mask = (1 << width) - 1
    value &= mask
    return value - (1 << width) if value >> (width - 1) else value


def read_last_bit_phase():
    pkg = Path(__file__).resolve().parents[3] / "rtl" / "pkg" / "blw_pkg.sv"
    match = re.search(r"LastBitPhase\s*=\s*(\d+)\s*;", pkg.read_text())
    if match is None:
        raise SystemExit(f"gen.py: LastBitPhase not found in {pkg}")
    return int(match.group(1))


def cic(bits, dumps, first):
    """Registered integrators per bit, dump i sees bits 0 .. first+32*i-1, combs per dump."""
    integ = [0] * CIC_ORDER
    states = {}
    wanted = set(first + CIC_RATE * i for i in range(dumps))
    if 0 in wanted:
        states[0] = 0
    for n, b in enumerate(bits[: first + CIC_RATE * (dumps - 1)]):
        x = 1 if b else -1
        new = [wrap(integ[0] + x, CIC_WIDTH)]
        for s in range(1, CIC_ORDER):
            new.append(wrap(integ[s] + integ[s - 1], CIC_WIDTH))
        integ = new
        if n + 1 in wanted:
            states[n + 1] = integ[-1]
    delays = [0] * CIC_ORDER
    out = []
    for i in range(dumps):
        v = states[first + CIC_RATE * i]
        for s in range(CIC_ORDER):
            v, delays[s] = wrap(v - delays[s], CIC_WIDTH), v
        out.append(v)
    return out


def round_shift(acc, shift):
    return (acc + (1 << (shift - 1))) >> shift


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def halfband(inputs, coef, shift, width, computes):
    """One output after every input whose index is in computes, history zero before the start."""
    hist = [0] * len(coef)
    out = []
    for i, x in enumerate(inputs):
        hist = [x] + hist[:-1]
        if i in computes:
            acc = sum(int(c) * h for c, h in zip(coef, hist))
            out.append(saturate(round_shift(acc, shift), width))
    return out


def decimate(bits, hb1, hb2, slots):
    """The first dump after reset is the last of a sample (dump 3), one cycle after
    the bit sampled at LastBitPhase has reached the last integrator, so it sees a
    partial block. The first stage runs on dumps 1 and 3, the second on dump 3."""
    dump_phase = read_last_bit_phase() + 3 + (CIC_ORDER - 1) * PDM_PERIOD_CYCLES
    first = (dump_phase - 2) // PDM_PERIOD_CYCLES
    dumps = 4 * slots
    index = [(i + 3) % 4 for i in range(dumps)]
    c = cic(bits, dumps, first)
    u = halfband(c, hb1, HB1_SHIFT, FIRST_W, {i for i in range(dumps) if index[i] % 2 == 1})
    stage2 = [index[i] == 3 for i in range(dumps) if index[i] % 2 == 1]
    return halfband(u, hb2, HB2_SHIFT, SAMPLE_W, {j for j, last in enumerate(stage2) if last})


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out_dir = args.out_dir
    out_dir.mkdir(parents=True, exist_ok=True)
    hb1 = read_coefficients("DecHb1")
    hb2 = read_coefficients("DecHb2")
    periods = SLOTS * PERIODS_PER_SLOT
    t = np.arange(periods) / PDM_RATE
    front = FRONT_AMPLITUDE * np.sin(2 * np.pi * FRONT_TONE_HZ * t)
    rear = REAR_AMPLITUDE * np.sin(2 * np.pi * REAR_TONE_HZ * t + 0.3)
    front_bits = sigma_delta(front, 2 * args.seed)
    rear_bits = sigma_delta(rear, 2 * args.seed + 1)
    with open(out_dir / "pdm.mem", "w") as f:
        for fb, rb in zip(front_bits, rear_bits):
            f.write(f"{fb}{rb}\n")
    front_out = decimate(front_bits, hb1, hb2, SLOTS)
    rear_out = decimate(rear_bits, hb1, hb2, SLOTS)
    with open(out_dir / "expected.mem", "w") as f:
        for a, b in zip(front_out, rear_out):
            f.write(f"{a & 0xFFFFFF:06x}{b & 0xFFFFFF:06x}\n")
    with open(out_dir / "params.txt", "w") as f:
        f.write(f"{SLOTS} {SNR_START} {SNR_WINDOW} "
                f"{FRONT_TONE_HZ / SAMPLE_RATE:.12f} {REAR_TONE_HZ / SAMPLE_RATE:.12f}\n")
    for name, seq, freq in (("front", front_out, FRONT_TONE_HZ), ("rear", rear_out, REAR_TONE_HZ)):
        x = np.array(seq[SNR_START:SNR_START + SNR_WINDOW], dtype=float)
        n = np.arange(len(x))
        basis = np.stack([np.sin(2 * np.pi * freq / SAMPLE_RATE * n),
                          np.cos(2 * np.pi * freq / SAMPLE_RATE * n), np.ones(len(x))], 1)
        fit, *_ = np.linalg.lstsq(basis, x, rcond=None)
        resid = x - basis @ fit
        snr = 10 * np.log10(np.sum((basis[:, :2] @ fit[:2]) ** 2) / np.sum(resid ** 2))
        print(f"model {name}: SNR {snr:.1f} dB, amplitude {np.hypot(fit[0], fit[1]) / 2**23:.4f}")


if __name__ == "__main__":
    main()
