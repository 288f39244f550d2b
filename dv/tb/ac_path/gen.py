#!/usr/bin/env python3
"""Stimulus, bit-true model and double-precision model of the acoustic forward path.

Both models are written from the unit's specification. The filter and oscillator
tables are designed here again with SciPy and NumPy, not read from the RTL package.
"""

import argparse
import math
from pathlib import Path

import numpy as np
from scipy import signal

FS = 24000
FREQS = [200, 250, 315, 400, 500, 630, 800, 1000, 1250, 1600, 2000, 2500, 3150, 4000, 5000, 6300]
SAMPLE_W = 24
XOVER_W = 30
WIDE_W = 32
WORD_FRAC = 4
FULL_LOG = 27
COEF_FRAC = 22
LOG_FRAC = 12
STATE_FRAC = 8
HILBERT_TAPS = 47
CENTRE = HILBERT_TAPS // 2
PHASE_W = 24
VOL_ONE = 32768
VOL_STEP = 128
CLAMP_SCALE = 43690
MPO_CEILING = 46341
GAIN_MAX = 27213
RAM_WORDS = 256

LOG_BASE = [round(65536 * math.log2(1 + k / 64)) for k in range(64)] + [65536]
EXP_BASE = [round(2**20 * 2 ** (k / 64)) - 2**20 for k in range(64)] + [2**20]

# Section order of the tree: (crossover, kind, input); kind 0 low, 1 high, 2 all-pass;
# input -1 is the aligned sample, otherwise the output of that section
SECTIONS = [
    (1, 0, -1), (1, 0, 0), (1, 1, -1), (1, 1, 2),
    (2, 2, 1), (0, 2, 3),
    (0, 0, 4), (0, 0, 6), (0, 1, 4), (0, 1, 8),
    (2, 0, 5), (2, 0, 10), (2, 1, 5), (2, 1, 12),
]
BAND_SECTIONS = [7, 9, 11, 13]


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def log2_q612(x):
    if x == 0:
        return 0
    exponent = x.bit_length() - 1
    mant = ((x << 18) >> exponent) & 0x3FFFF
    index, pos = mant >> 12, mant & 0xFFF
    delta = LOG_BASE[index + 1] - LOG_BASE[index]
    fraction = LOG_BASE[index] + ((delta * pos) >> 12)
    return (exponent << LOG_FRAC) + ((fraction + 8) >> 4)


def exp2_q612(x):
    shift = x >> LOG_FRAC
    index, pos = (x >> 6) & 63, x & 63
    delta = EXP_BASE[index + 1] - EXP_BASE[index]
    wide = 2**20 + EXP_BASE[index] + ((delta * pos) >> 6)
    return ((wide + 16) >> 5) & 0xFFFF, shift


def fixed(value):
    return int(math.floor(value * 2**COEF_FRAC + 0.5))


def float_sections(freq):
    low = signal.butter(2, freq, btype="lowpass", fs=FS)
    high = signal.butter(2, freq, btype="highpass", fs=FS)
    a = low[1]
    allpass = (np.array([a[2], a[1], 1.0]), a)
    return [low, high, allpass]


def hilbert_float():
    taps = signal.remez(HILBERT_TAPS, (300.0, FS / 2 - 300.0), [1.0], type="hilbert", fs=FS)
    odd = np.array([taps[CENTRE + k] for k in range(1, CENTRE + 1, 2)])
    return -odd if odd[0] < 0 else odd


FLOAT_SECTIONS = [float_sections(f) for f in FREQS]
FIXED_SECTIONS = [
    [[fixed(b[0]), fixed(b[1]), fixed(b[2]), fixed(-a[1]), fixed(-a[2])] for b, a in rows]
    for rows in FLOAT_SECTIONS
]
HILBERT_FLOAT = hilbert_float()
HILBERT_FIXED = [fixed(v) for v in HILBERT_FLOAT]
SINE = [int(math.floor(2**COEF_FRAC * math.sin(math.pi * i / 512) + 0.5)) for i in range(257)]
PHASE_STEP = [int(math.floor(f * 2**PHASE_W / FS + 0.5)) for f in range(32)]


def clamp_level(mpo):
    return (mpo * CLAMP_SCALE) >> 9


def table_sine(phase):
    quadrant = phase >> 22
    position = phase & (2**22 - 1)
    if quadrant & 1:
        position = 2**22 - position
    index, rest = position >> 14, position & 0x3FFF
    delta = SINE[index + 1] - SINE[index] if index < 256 else 0
    value = SINE[index] + ((delta * rest + (1 << 13)) >> 14)
    return -value if quadrant >= 2 else value


class BitTrue:
    def __init__(self):
        self.ram = [0] * RAM_WORDS
        self.flips = [0] * RAM_WORDS
        self.reset()

    def reset(self):
        self.ram = [0] * RAM_WORDS
        self.flips = [0] * RAM_WORDS
        self.write = 0
        self.x1 = [0] * 14
        self.x2 = [0] * 14
        self.y1 = [0] * 14
        self.y2 = [0] * 14
        self.det = [-(FULL_LOG << (LOG_FRAC + STATE_FRAC))] * 4
        self.hist = [0] * HILBERT_TAPS
        self.phase = 0
        self.volume = 0
        self.reduction = 0

    def flip(self, addr, bits):
        self.flips[addr] += bits

    def step(self, x, p, init, mute_vol, mute_out, volume, events):
        # alignment delay
        if init:
            aligned = 0
        else:
            self.ram[self.write] = x
            self.flips[self.write] = 0
            addr = (self.write - p["delay"]) % RAM_WORDS
            errors = self.flips[addr]
            aligned = self.ram[addr]
            if errors == 1:
                events.append((0x40, (2 << 22) | addr))
            elif errors == 2:
                aligned = 0
                events.append((0x87, addr))
        self.write = (self.write + 1) % RAM_WORDS

        # crossovers
        sample = aligned << WORD_FRAC
        for j, (xo, kind, src) in enumerate(SECTIONS):
            inp = sample if src < 0 else self.y1[src]
            c = FIXED_SECTIONS[p["xover"][xo]][kind]
            acc = c[0] * inp + c[1] * self.x1[j] + c[2] * self.x2[j] + c[3] * self.y1[j] + c[4] * self.y2[j]
            y = sat(rnd(acc, COEF_FRAC), XOVER_W)
            self.x2[j], self.x1[j] = self.x1[j], inp
            self.y2[j], self.y1[j] = self.y1[j], y
        bands = [self.y1[j] for j in BAND_SECTIONS]

        # band compressors
        gained = []
        for b, band in enumerate(bands):
            bp = p["band"][b]
            level = log2_q612(abs(band)) - (FULL_LOG << LOG_FRAC)
            diff = (level << STATE_FRAC) - self.det[b]
            self.det[b] += diff >> (bp["attack"] if diff > 0 else bp["release"])
            over = (self.det[b] >> STATE_FRAC) - bp["threshold"]
            reduction = (max(over, 0) * bp["slope"] + 128) >> 8
            mant, shift = exp2_q612(bp["gain"] - reduction)
            k = 15 - shift
            gained.append(sat((band * mant + (1 << (k - 1))) >> k, WIDE_W))

        # sum and frequency shift
        total = sat(sum(gained), WIDE_W)
        self.hist = [total] + self.hist[:-1]
        if p["shift"] == 0:
            shifted = self.hist[CENTRE]
            self.phase = 0
        else:
            acc = 0
            for i, h in enumerate(HILBERT_FIXED):
                k = 2 * i + 1
                acc += h * (self.hist[CENTRE + k] - self.hist[CENTRE - k])
            quadrature = sat(rnd(acc, COEF_FRAC), WIDE_W)
            sine = table_sine(self.phase)
            cosine = table_sine((self.phase + 2**22) % 2**PHASE_W)
            shifted = sat(rnd(self.hist[CENTRE] * cosine - quadrature * sine, COEF_FRAC), WIDE_W)
            self.phase = (self.phase + PHASE_STEP[p["shift"]]) % 2**PHASE_W

        # volume
        target = min(volume, VOL_ONE)
        if mute_vol:
            self.volume = 0
        elif self.volume < target:
            self.volume = min(self.volume + VOL_STEP, target)
        elif self.volume > target:
            self.volume = max(self.volume - VOL_STEP, target)
        scaled = (shifted * self.volume + (1 << 14)) >> 15

        # limiter
        c = clamp_level(p["mpo"])
        over = log2_q612(abs(scaled)) - log2_q612(c << WORD_FRAC)
        needed = (over << STATE_FRAC) if over > 0 else 0
        if needed > self.reduction:
            self.reduction = needed
        else:
            self.reduction -= (self.reduction - needed) >> p["release"]
        mant, shift = exp2_q612(-(self.reduction >> STATE_FRAC))
        k = 15 - shift
        limited = (scaled * mant + (1 << (k - 1))) >> k

        # clamp and mute
        out = (limited + 8) >> WORD_FRAC
        out = max(-c, min(c, out))
        if mute_out:
            out = 0
        return out, self.volume < target, self.reduction != 0


class Reference:
    """The same chain in double precision, with unrounded tables."""

    def __init__(self):
        self.zx = [np.zeros(2) for _ in range(14)]
        self.zy = [np.zeros(2) for _ in range(14)]
        self.det = [-float(FULL_LOG)] * 4
        self.hist = [0.0] * HILBERT_TAPS
        self.phase = 0.0
        self.volume = 0.0
        self.reduction = 0.0
        self.ram = [0.0] * RAM_WORDS
        self.write = 0

    def step(self, x, p, mute_vol, mute_out, volume):
        self.ram[self.write] = x / 2**23
        aligned = self.ram[(self.write - p["delay"]) % RAM_WORDS]
        self.write = (self.write + 1) % RAM_WORDS
        outs = []
        for j, (xo, kind, src) in enumerate(SECTIONS):
            inp = aligned if src < 0 else outs[src]
            b, a = FLOAT_SECTIONS[p["xover"][xo]][kind]
            y = b[0] * inp + b[1] * self.zx[j][0] + b[2] * self.zx[j][1] - a[1] * self.zy[j][0] - a[2] * self.zy[j][1]
            self.zx[j] = np.array([inp, self.zx[j][0]])
            self.zy[j] = np.array([y, self.zy[j][0]])
            outs.append(y)
        total = 0.0
        for b, j in enumerate(BAND_SECTIONS):
            bp = p["band"][b]
            band = outs[j]
            level = max(math.log2(abs(band)), -FULL_LOG) if band != 0 else -FULL_LOG
            diff = level - self.det[b]
            self.det[b] += diff * 2.0 ** -(bp["attack"] if diff > 0 else bp["release"])
            over = self.det[b] - bp["threshold"] / 4096
            gain = bp["gain"] / 4096 - max(over, 0.0) * bp["slope"] / 256
            total += band * 2.0**gain
        self.hist = [total] + self.hist[:-1]
        if p["shift"] == 0:
            shifted = self.hist[CENTRE]
            self.phase = 0.0
        else:
            quadrature = sum(h * (self.hist[CENTRE + 2 * i + 1] - self.hist[CENTRE - 2 * i - 1])
                             for i, h in enumerate(HILBERT_FLOAT))
            angle = 2 * math.pi * self.phase
            shifted = self.hist[CENTRE] * math.cos(angle) - quadrature * math.sin(angle)
            self.phase = (self.phase + p["shift"] / FS) % 1.0
        target = min(volume, VOL_ONE) / VOL_ONE
        step = VOL_STEP / VOL_ONE
        if mute_vol:
            self.volume = 0.0
        elif self.volume < target:
            self.volume = min(self.volume + step, target)
        elif self.volume > target:
            self.volume = max(self.volume - step, target)
        scaled = shifted * self.volume
        limit = clamp_level(p["mpo"]) / 2**23
        needed = max(math.log2(abs(scaled) / limit), 0.0) if scaled != 0 and limit > 0 else 0.0
        if needed > self.reduction:
            self.reduction = needed
        else:
            self.reduction -= (self.reduction - needed) * 2.0 ** -p["release"]
        out = scaled * 2.0**-self.reduction
        out = max(-limit, min(limit, out))
        return 0.0 if mute_out else out * 2**23


def band_params(gain=0, threshold=0, slope=0, attack=2, release=8):
    return dict(gain=gain, threshold=threshold, slope=slope, attack=attack, release=release)


def params(**kw):
    base = dict(delay=0, xover=[3, 7, 11], shift=0, release=10, mpo=MPO_CEILING,
                band=[band_params() for _ in range(4)])
    base.update(kw)
    return base


def db(value):
    return 20 * math.log10(value) if value > 0 else -200.0


class Plan:
    """Samples, per-sample controls and the measurements the testbench makes."""

    def __init__(self, rng):
        self.rng = rng
        self.samples = []
        self.param_sets = []
        self.param_index = {}
        self.checks = []

    def param_id(self, p):
        key = repr(p)
        if key not in self.param_index:
            self.param_index[key] = len(self.param_sets)
            self.param_sets.append(p)
        return self.param_index[key]

    def add(self, values, p, mute=0, volume=VOL_ONE, late_mute=None, reset=0, flips=(), hold=0):
        pid = self.param_id(p)
        start = len(self.samples)
        for n, v in enumerate(values):
            self.samples.append(dict(x=int(v), pid=pid, mute=mute, volume=volume,
                                     late=late_mute if n == 0 else None,
                                     reset=reset if n == 0 else 0,
                                     flips=list(flips) if n == 0 else [],
                                     hold=hold))
        return start


def tone(freq, level_db, count, phase=0.0):
    amp = 2**23 * 10 ** (level_db / 20)
    n = np.arange(count)
    return np.round(amp * np.sin(2 * np.pi * freq * n / FS + phase)).astype(np.int64).clip(-2**23, 2**23 - 1)


def build(rng):
    plan = Plan(rng)
    settle, measure = 600, 480

    # Static curves: a tone in each band over 70 dB, levels rising
    curve_bands = [
        band_params(gain=4096, threshold=-6 * 4096, slope=128, attack=3, release=7),
        band_params(gain=0, threshold=-5 * 4096, slope=192, attack=2, release=8),
        band_params(gain=-2048, threshold=-4 * 4096, slope=64, attack=4, release=6),
        band_params(gain=2048, threshold=-3 * 4096, slope=128, attack=1, release=9),
    ]
    curve = params(band=curve_bands)
    tones = [150, 630, 1600, 5000]
    for b, freq in enumerate(tones):
        for level in range(-70, 1, 10):
            start = plan.add(tone(freq, level, settle + measure, rng.uniform(0, 6.28)), curve)
            plan.checks.append(("level", start + settle, measure, f"band{b}_{freq}Hz_in{level}dBFS"))

    # Frequency shift of 10 Hz on a 1 kHz tone
    shifted = params(shift=10, xover=[0, 5, 15], release=4)
    start = plan.add(tone(1000, -20, settle + 2400), shifted)
    plan.checks.append(("level", start + settle, 2400, "shift10Hz_1kHz"))
    plan.checks.append(("shift", start + settle, 2400, 1000, 1010))
    start = plan.add(tone(500, -20, settle + 2400), params(shift=20, xover=[1, 8, 14], release=4))
    plan.checks.append(("shift", start + settle, 2400, 500, 520))

    # Alignment delay: the impulse response's peak at d = 0 and at d = 240
    impulse = np.zeros(400, dtype=np.int64)
    impulse[200] = 1 << 21
    first = plan.add(impulse, params(xover=[2, 6, 12], release=4))
    second_block = np.zeros(400, dtype=np.int64)
    second_block[40] = 1 << 21
    second = plan.add(second_block, params(xover=[2, 6, 12], delay=240, release=4))
    plan.checks.append(("align", first + 200, second + 40, 240))
    # A delay past the checker's limit of 240 is taken as it is, up to the RAM's 255
    plan.add(tone(900, -20, 300), params(xover=[2, 6, 12], delay=255, release=4))

    # 112 samples at 27 Hz and 96 at 31 Hz bring the phase to exactly a quarter turn,
    # where the sine reads the last table point
    quarter = params(shift=27, xover=[6, 9, 12], release=4)
    plan.add(tone(800, -20, 112), quarter)
    plan.add(tone(800, -20, 150, 1.0), dict(quarter, shift=31))

    # Volume ramp, mute and the mute that arrives after the volume step
    flat = params(xover=[4, 9, 13])
    plan.add(tone(1000, -12, 300), flat)
    start = plan.add(tone(1000, -12, 60, 1.0), flat, mute=1)
    plan.checks.append(("zero", start, 60, "host_mute"))
    start = plan.add(tone(1000, -12, 300, 2.0), flat)
    plan.checks.append(("ramp", start, 300, "unmute_ramp"))
    start = plan.add(tone(1000, -12, 1, 3.0), flat, late_mute=1)
    plan.checks.append(("zero", start, 1, "mute_after_volume_step"))
    plan.add(tone(1000, -12, 20, 3.5), flat, mute=1)
    start = plan.add(tone(1000, -12, 300, 4.0), flat, volume=8192)
    plan.checks.append(("ramp", start, 300, "unmute_to_quarter"))
    start = plan.add(tone(1000, -12, 300, 5.0), flat, volume=40000)
    plan.checks.append(("ramp", start, 300, "quarter_to_above_unity"))
    plan.add(tone(1000, -12, 300, 5.5), flat, volume=16384)

    # Overdrive at the largest gain, several MPOs and limiter releases
    loud = [band_params(gain=GAIN_MAX, threshold=0, slope=0, attack=0, release=31) for _ in range(4)]
    for mpo, release in [(MPO_CEILING, 10), (20000, 0), (5000, 20), (1, 4), (MPO_CEILING, 31)]:
        p = params(band=loud, mpo=mpo, release=release, xover=[3, 7, 11], shift=5)
        for freq in tones:
            plan.add(tone(freq, -20, 150, rng.uniform(0, 6.28)), p)
        noise = rng.normal(0, 2**23 * 0.3, 300).round().astype(np.int64).clip(-2**23, 2**23 - 1)
        plan.add(noise, p)
    n = np.arange(400)
    chord = sum(np.sin(2 * np.pi * f * n / FS + k) for k, f in enumerate(tones)) * 2**23 * 0.24
    for shift in (0, 7):
        plan.add(chord.round().astype(np.int64), params(band=loud, shift=shift, mpo=30000))
    full = np.where(np.arange(200) % 40 < 20, 2**23 - 1, -2**23)
    plan.add(full, params(band=loud, shift=0))
    plan.add(tone(1000, 0, 100), params(band=loud, mpo=0))
    hard = [band_params(gain=-32768, threshold=-32768, slope=255, attack=31, release=0),
            band_params(gain=GAIN_MAX, threshold=32767, slope=255, attack=0, release=31),
            band_params(gain=GAIN_MAX, threshold=-32768, slope=255, attack=5, release=5),
            band_params(gain=0, threshold=-20000, slope=1, attack=0, release=0)]
    plan.add(rng.normal(0, 2**23 * 0.5, 300).round().astype(np.int64).clip(-2**23, 2**23 - 1),
             params(band=hard, shift=31, xover=[15, 0, 7]))

    # Planted RAM errors with an eight-sample delay; the model's write pointer names the word
    ram = params(delay=8, xover=[5, 10, 13])
    plan.add(tone(700, -10, 40), ram)
    plan.add(tone(700, -10, 20, 0.5), ram, flips=[("prev", 1, [5])])
    plan.add(tone(700, -10, 20, 1.0), ram, flips=[("prev", 3, [27])])
    plan.add(tone(700, -10, 20, 1.5), ram, flips=[("prev", 2, [3, 17])])
    plan.add(tone(700, -10, 20, 2.0), ram, flips=[("prev", 1, [0, 29]), ("prev", 4, [12])])
    plan.add(tone(700, -10, 40, 2.5), ram)

    # The port is held not ready from the read of a single error to after the read of a
    # double error in the next word, so the fault arrives while the correction waits
    plan.add(tone(700, -10, 6, 0.4), ram, flips=[("prev", 2, [14]), ("prev", 1, [2, 21])])
    plan.add(tone(700, -10, 2, 0.7), ram, hold=1)
    plan.add(tone(700, -10, 20, 0.9), ram)

    # Resets in mid-traffic, each followed by a sample in the first cycle after it
    plan.add(tone(700, -10, 30), ram)
    # The sample lost to the first reset reads a word with a single error, and the RAM
    # still holds that word on its output when the next sample skips the read
    plan.add(tone(700, -10, 1, 0.2), ram, flips=[("prev", 8, [9])])
    plan.add(tone(700, -10, 300, 0.3), ram, reset=1)
    plan.add(tone(700, -10, 300, 0.6), ram, reset=2)

    # Soft resets (kind 3) that begin in the cycle reporting the read error of the sample
    # before. That sample is lost, but the error was found before the reset, so its event
    # is still raised: a double error first, then a single one.
    plan.add(tone(700, -10, 1, 0.8), ram, flips=[("prev", 8, [4, 19])])
    plan.add(tone(700, -10, 30, 0.9), ram, reset=3)
    plan.add(tone(700, -10, 1, 1.1), ram, flips=[("prev", 8, [11])])
    plan.add(tone(700, -10, 30, 1.3), ram, reset=3)
    return plan


class EventPlaces:
    """One place per code on the unit's port, the fault before the correction."""

    ORDER = (0x87, 0x40)

    def __init__(self):
        self.held = {}

    def raise_events(self, raised):
        for code, arg in raised:
            if code in self.held:
                raise SystemExit(f"plan drops an event with code {code:#x} at a held port")
            self.held[code] = arg

    def release(self):
        taken = [(code, self.held[code]) for code in self.ORDER if code in self.held]
        self.held = {}
        return taken


def run(plan):
    model = BitTrue()
    reference = Reference()
    expected, status, ref_out, events, lost_at = [], [], [], [], []
    write_before = []
    ports = EventPlaces()
    for n, s in enumerate(plan.samples):
        p = plan.param_sets[s["pid"]]
        if s["reset"]:
            # the sample in flight is lost and the next one meets the RAM clear
            lost_at.append(n - 1)
            model.reset()
        addresses = []
        for which, back, bits in s["flips"]:
            addr = (model.write - back) % RAM_WORDS
            model.flip(addr, len(bits))
            addresses.append((addr, bits))
        s["flip_addr"] = addresses
        write_before.append(model.write)
        init = bool(s["reset"]) or n == 0
        mute_vol = s["mute"]
        mute_out = s["mute"] or (s["late"] is not None)
        raised = []
        out, ramping, limiting = model.step(s["x"], p, init, mute_vol, mute_out, s["volume"], raised)
        ports.raise_events(raised)
        if not s["hold"]:
            events += ports.release()
        expected.append(out)
        status.append((ramping, limiting))
        ref_out.append(reference.step(s["x"], p, mute_vol, mute_out, s["volume"]))
    events += ports.release()
    for n in lost_at:
        expected[n] = None
    return expected, status, ref_out, events


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    plan = build(rng)
    expected, status, ref_out, events = run(plan)
    out = args.out_dir
    out.mkdir(parents=True, exist_ok=True)

    with open(out / "params.txt", "w") as f:
        for p in plan.param_sets:
            fields = [p["delay"], *p["xover"], p["shift"], p["release"], p["mpo"]]
            for bp in p["band"]:
                fields += [bp["gain"] & 0xFFFF, bp["threshold"] & 0xFFFF, bp["slope"], bp["attack"], bp["release"]]
            f.write(" ".join(str(v) for v in fields) + "\n")

    with open(out / "samples.txt", "w") as f:
        for n, s in enumerate(plan.samples):
            flips = s["flip_addr"]
            flat = []
            for addr, bits in flips:
                for bit in bits:
                    flat.append((addr, bit))
            flat += [(0, 0)] * (3 - len(flat))
            e = expected[n]
            fields = [s["x"] & 0xFFFFFF, s["pid"], s["mute"], s["volume"], 1 if s["late"] is not None else 0,
                      s["reset"], len(flips) and sum(len(b) for _, b in flips)]
            fields += [v for pair in flat for v in pair]
            fields += [0 if e is None else 1, (e or 0) & 0xFFFFFF, int(status[n][0]), int(status[n][1])]
            fields += [s["hold"]]
            f.write(" ".join(str(v) for v in fields) + "\n")

    with open(out / "events.txt", "w") as f:
        for code, arg in events:
            f.write(f"{code} {arg}\n")

    # Measurements, each with the double-precision model's figure where one applies
    with open(out / "checks.txt", "w") as f:
        for check in plan.checks:
            kind = check[0]
            if kind == "level":
                _, start, length, label = check
                window = np.array(ref_out[start:start + length])
                level = db(math.sqrt(np.mean(window**2)) / 2**23)
                f.write(f"level {start} {length} {level:.6f} {label}\n")
            elif kind == "shift":
                _, start, length, f_in, f_out = check
                f.write(f"shift {start} {length} {f_in} {f_out}\n")
            elif kind == "align":
                _, first, second, delay = check
                f.write(f"align {first} {second} {delay}\n")
            elif kind == "zero":
                _, start, length, label = check
                f.write(f"zero {start} {length} {label}\n")
            elif kind == "ramp":
                _, start, length, label = check
                count = sum(1 for n in range(start, start + length) if status[n][0])
                f.write(f"ramp {start} {length} {count} {label}\n")

    with open(out / "counts.txt", "w") as f:
        f.write(f"{len(plan.samples)} {len(plan.param_sets)} {len(events)} {len(plan.checks)}\n")
    print(f"{len(plan.samples)} samples, {len(plan.param_sets)} parameter sets, "
          f"{len(events)} events, {len(plan.checks)} measurements")


if __name__ == "__main__":
    main()
