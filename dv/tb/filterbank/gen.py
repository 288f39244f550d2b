#!/usr/bin/env python3
"""Filterbank test schedule and bit-true expected results."""

import argparse
import pathlib
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]

NUM_CHANNELS = 24
TAPS = 128
STORED_TAPS = TAPS // 2
COEF_WORDS = NUM_CHANNELS * STORED_TAPS
HIST_WORDS = 1024


def package_width(name):
    text = (ROOT / "rtl" / "pkg" / "blw_pkg.sv").read_text()
    return int(re.search(r"localparam int unsigned %s = (\d+);" % name, text).group(1))


SAMPLE_BITS = package_width("SampleW")
SAMPLE_MIN = -(1 << (SAMPLE_BITS - 1))
SAMPLE_MAX = (1 << (SAMPLE_BITS - 1)) - 1
SAMPLE_MASK = (1 << SAMPLE_BITS) - 1
# results keep fraction bits below the envelope's unit, where a full-scale band-centre tone is 2^23
OUT_FRAC = package_width("FbOutFrac")
MAC_SHIFT = SAMPLE_BITS - 8 - OUT_FRAC
OUT_BITS = 29 + OUT_FRAC
OUT_MIN = -(1 << (OUT_BITS - 1))
OUT_MAX = (1 << (OUT_BITS - 1)) - 1
STRIDE = {0: 1, 1: 2, 2: 4}
EV_CORRECTED = 0x40
EV_FAULT = 0x80
RAM_COEF = 0
RAM_HIST = 1
SAMPLE_GAP = 80
COEF_BITS = 39
HIST_BITS = SAMPLE_BITS + 6


def read_tree_taps():
    text = (ROOT / "rtl" / "pkg" / "blw_coef_pkg.sv").read_text()
    body = re.search(r"TreeHb\[TreeHbTaps\] = '\{(.*?)\};", text, re.S).group(1)
    taps = []
    for item in body.split(","):
        item = item.strip()
        value = int(item.split("'sd")[1])
        taps.append(-value if item.startswith("-") else value)
    return np.array(taps, dtype=np.int64)


def round_shift(acc, shift, width):
    """Arithmetic shift right with round half up, then saturate."""
    value = (int(acc) + (1 << (shift - 1))) >> shift
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


class Model:
    """Streams as plain arrays indexed by sample number, zero before the start."""

    def __init__(self, tree):
        self.tree = tree
        self.reset_history()
        self.coefs = np.zeros((NUM_CHANNELS, STORED_TAPS, 2), dtype=np.int64)
        self.streams = [0] * NUM_CHANNELS

    def reset_history(self):
        self.x24 = []
        self.x12 = []
        self.x6 = []

    def clear_coefs(self):
        self.coefs[:] = 0

    @staticmethod
    def past(seq, index):
        return seq[index] if index >= 0 else 0

    def push(self, sample):
        n = len(self.x24)
        self.x24.append(sample)
        acc = sum(int(h) * self.past(self.x24, n - k) for k, h in enumerate(self.tree))
        self.x12.append(round_shift(acc, 17, SAMPLE_BITS))
        acc = sum(int(h) * self.past(self.x12, n - 2 * k) for k, h in enumerate(self.tree))
        self.x6.append(round_shift(acc, 17, SAMPLE_BITS))

    def full_taps(self, chan):
        """All 128 taps of a channel: tap 127 - j is the conjugate of stored tap j.

        The mirror of an imaginary part of -32768 is +32768, one more than a stored
        tap can hold, and the sum uses that exact value.
        """
        taps = []
        for tap in range(TAPS):
            if tap < STORED_TAPS:
                taps.append((int(self.coefs[chan, tap, 0]), int(self.coefs[chan, tap, 1])))
            else:
                mirror = TAPS - 1 - tap
                taps.append((int(self.coefs[chan, mirror, 0]), -int(self.coefs[chan, mirror, 1])))
        return taps

    def run_pass(self):
        newest = len(self.x24) - 1
        results = []
        for chan in range(NUM_CHANNELS):
            stream = self.streams[chan]
            seq = {0: self.x24, 1: self.x12, 2: self.x6}.get(stream, self.x24)
            stride = STRIDE.get(stream, 1)
            acc_re = 0
            acc_im = 0
            for tap, (coef_re, coef_im) in enumerate(self.full_taps(chan)):
                x = self.past(seq, newest - stride * tap)
                acc_re += coef_re * x
                acc_im += coef_im * x
            results.append((round_shift(acc_re, MAC_SHIFT, OUT_BITS),
                            round_shift(acc_im, MAC_SHIFT, OUT_BITS)))
        return results

    def hist_word(self, addr):
        """Value the history RAM holds at addr, 0 for a word not yet written."""
        if addr < 256:
            seq, ring, offset = self.x24, 256, addr
        elif addr < 512:
            seq, ring, offset = self.x12, 256, addr - 256
        else:
            seq, ring, offset = self.x6, 512, addr - 512
        n = len(seq)
        if n == 0:
            return 0
        last = n - 1 - ((n - 1 - offset) % ring)
        return seq[last] if last >= 0 else 0

    def coef_word(self, addr):
        chan, tap = divmod(addr, STORED_TAPS)
        re_part = int(self.coefs[chan, tap, 0]) & 0xFFFF
        im_part = int(self.coefs[chan, tap, 1]) & 0xFFFF
        return (im_part << 16) | re_part


class Schedule:
    def __init__(self, out, rng, tree):
        self.out = out
        self.rng = rng
        self.model = Model(tree)
        self.lines = []
        self.samples = []
        self.expected = []
        self.sets = []
        self.sweeps = 0

    def emit(self, *fields):
        self.lines.append(" ".join(str(f) for f in fields))

    def add_set(self, words, streams):
        index = len(self.sets)
        self.sets.append((words, streams))
        (self.out / f"coefs{index}.hex").write_text("".join(f"{w:08x}\n" for w in words))
        (self.out / f"streams{index}.hex").write_text("".join(f"{s:x}\n" for s in streams))
        return index

    def load(self, index):
        words, streams = self.sets[index]
        for addr, word in enumerate(words):
            chan, tap = divmod(addr, STORED_TAPS)
            re_part = word & 0xFFFF
            im_part = (word >> 16) & 0xFFFF
            self.model.coefs[chan, tap, 0] = re_part - (1 << 16) if re_part & 0x8000 else re_part
            self.model.coefs[chan, tap, 1] = im_part - (1 << 16) if im_part & 0x8000 else im_part
        self.model.streams = list(streams)
        self.emit("L", index)

    def sample_values(self, count, kind="random"):
        n0 = len(self.model.x24)
        t = np.arange(n0, n0 + count)
        if kind == "tone":
            # centres of channels 5 (6k stream) and 21 (24k stream)
            x = 0.45 * np.cos(2 * np.pi * 554.6 / 24000 * t) + 0.45 * np.cos(
                2 * np.pi * 5590.3 / 24000 * t + 0.3)
            values = np.round(x * (1 << (SAMPLE_BITS - 1))).astype(np.int64)
        elif kind == "dcmin":
            values = np.full(count, SAMPLE_MIN, dtype=np.int64)
        else:
            values = self.rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, count)
        return [int(v) for v in np.clip(values, SAMPLE_MIN, SAMPLE_MAX)]

    def feed(self, count, kind="random", gap=SAMPLE_GAP):
        values = self.sample_values(count, kind)
        for v in values:
            self.samples.append(v)
            self.model.push(v)
        self.emit("S", count, gap)

    def run_pass(self, ready_mode, check=True, kind="random", mid_gap=None):
        if mid_gap is None:
            mid_gap = int(self.rng.integers(100, 2500))
        results = self.model.run_pass()
        self.expected.append((check, results))
        self.emit("P", ready_mode, 1 if check else 0, mid_gap)
        # the sample that arrives during the pass lands after the latch
        if mid_gap:
            value = self.sample_values(1, kind)[0]
            self.samples.append(value)
            self.model.push(value)
        return results

    def late_pass(self, hold_at, hold_cycles, kind="random"):
        """A pass whose MAC is held past the deadline. One sample arrives and a
        second compute tick comes while it is held."""
        results = self.model.run_pass()
        self.expected.append((True, results))
        self.emit("T", hold_at, hold_cycles)
        value = self.sample_values(1, kind)[0]
        self.samples.append(value)
        self.model.push(value)
        return results

    def flip(self, ram, addr, bits):
        self.emit("I", ram, addr, len(bits), *bits)

    def expect_event(self, code, ram, addr):
        self.emit("V", f"{code:x}", ram, addr)

    def scrub_check(self, ram, addr, corrected, data):
        self.emit("C", ram, addr, corrected, f"{data:x}")

    def sweep(self):
        words = [self.model.hist_word(a) & SAMPLE_MASK for a in range(HIST_WORDS)]
        words += [self.model.coef_word(a) for a in range(COEF_WORDS)]
        (self.out / f"sweep{self.sweeps}.hex").write_text("".join(f"{w:08x}\n" for w in words))
        self.emit("G", self.sweeps)
        self.sweeps += 1

    def newest_ring_addr(self, back):
        return (len(self.model.x24) - 1 - back) % 256

    def write_files(self):
        (self.out / "schedule.txt").write_text("\n".join(self.lines + ["E"]) + "\n")
        (self.out / "samples.hex").write_text("".join(f"{v & SAMPLE_MASK:06x}\n" for v in self.samples))
        with open(self.out / "expected.txt", "w") as handle:
            for check, results in self.expected:
                for re_part, im_part in results:
                    handle.write(f"{re_part} {im_part}\n")


def read_hex(path):
    """Words of a generated hex file, skipping its comment lines."""
    return [int(line, 16) for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("//")]


def designed_set():
    cases = ROOT / "dv" / "tests" / "cases"
    words = read_hex(cases / "fb_coefs.hex")
    streams = read_hex(cases / "fb_streams.hex")
    assert len(words) == COEF_WORDS and len(streams) == NUM_CHANNELS
    return words, streams


def random_set(rng):
    words = [int(w) for w in rng.integers(0, 1 << 32, COEF_WORDS, dtype=np.uint64)]
    streams = [int(s) for s in rng.integers(0, 3, NUM_CHANNELS)]
    # channel 0 on the 24k stream with every tap at the most negative value, so a
    # sustained negative full-scale input drives the result into saturation
    streams[0] = 0
    for tap in range(STORED_TAPS):
        words[tap] = 0x80008000
    return words, streams


def build(out, seed):
    rng = np.random.default_rng(seed)
    sched = Schedule(out, rng, read_tree_taps())
    designed = sched.add_set(*designed_set())
    randomized = sched.add_set(*random_set(rng))

    # Normal operation from random power-up contents, with the canceller and the
    # host reading and writing the fitted paths all the while
    sched.load(designed)
    sched.emit("N", 1)
    sched.emit("X", 1)
    sched.feed(300, "tone")
    tone = sched.run_pass(0, kind="tone")
    sched.feed(8, "tone")
    sched.run_pass(1, kind="tone")
    sched.feed(6, "random")
    sched.run_pass(0)
    sched.feed(6, "random")
    sched.run_pass(1)
    sched.emit("X", 0)
    sched.emit("Z", 1)

    # Single-bit errors change nothing
    coef_addr = int(rng.integers(0, COEF_WORDS))
    sched.flip(RAM_COEF, coef_addr, [int(rng.integers(0, COEF_BITS))])
    sched.feed(6)
    sched.run_pass(0)
    sched.expect_event(EV_CORRECTED, RAM_COEF, coef_addr)
    hist_addr = sched.newest_ring_addr(3)
    sched.flip(RAM_HIST, hist_addr, [int(rng.integers(0, HIST_BITS))])
    sched.run_pass(0, mid_gap=0)
    sched.expect_event(EV_CORRECTED, RAM_HIST, hist_addr)
    sched.emit("Z", 0)

    # Scrub write-back of both RAMs, after a host read sees the correction
    sched.emit("N", 0)
    sched.emit("A", coef_addr, 1, 0, f"{sched.model.coef_word(coef_addr):x}")
    sched.scrub_check(RAM_COEF, coef_addr, 1, sched.model.coef_word(coef_addr))
    sched.scrub_check(RAM_COEF, coef_addr, 0, sched.model.coef_word(coef_addr))
    hist_addr = 512 + int(rng.integers(0, 512))
    sched.flip(RAM_HIST, hist_addr, [int(rng.integers(0, HIST_BITS))])
    sched.scrub_check(RAM_HIST, hist_addr, 1, sched.model.hist_word(hist_addr) & SAMPLE_MASK)
    sched.scrub_check(RAM_HIST, hist_addr, 0, sched.model.hist_word(hist_addr) & SAMPLE_MASK)

    # A host write between scrub read and write-back cancels the write-back
    coef_addr = int(rng.integers(0, COEF_WORDS))
    new_word = int(rng.integers(0, 1 << 32))
    while new_word == sched.model.coef_word(coef_addr):
        new_word = int(rng.integers(0, 1 << 32))
    sched.emit("H", coef_addr, int(rng.integers(0, COEF_BITS)), f"{new_word:x}",
               f"{sched.model.coef_word(coef_addr):x}")

    # Scrub against tree writes: refused while the tree writes the word, and a
    # write-back cancelled by a tree write in between
    for _ in range(2):
        value = sched.sample_values(1)[0]
        old = sched.model.hist_word(len(sched.model.x24) % 256)
        while (value & SAMPLE_MASK) == (old & SAMPLE_MASK):
            value = sched.sample_values(1)[0]
        ring_addr = len(sched.model.x24) % 256
        sched.samples.append(value)
        sched.model.push(value)
        sched.emit("K", 1, ring_addr, f"{value & SAMPLE_MASK:x}", f"{old & SAMPLE_MASK:x}")
    for _ in range(2):
        value = sched.sample_values(1)[0]
        ring_addr = len(sched.model.x24) % 256
        sched.samples.append(value)
        sched.model.push(value)
        sched.emit("K", 0, ring_addr, f"{value & SAMPLE_MASK:x}", "0")
    # a scrub read two cycles ahead of the tree write: its write-back takes the
    # tree's cycle, and the tree writes the new sample right after it
    for _ in range(2):
        value = sched.sample_values(1)[0]
        old = sched.model.hist_word(len(sched.model.x24) % 256)
        while (value & SAMPLE_MASK) == (old & SAMPLE_MASK):
            value = sched.sample_values(1)[0]
        ring_addr = len(sched.model.x24) % 256
        sched.samples.append(value)
        sched.model.push(value)
        sched.emit("K", 2, ring_addr, f"{value & SAMPLE_MASK:x}", f"{old & SAMPLE_MASK:x}")
    sched.sweep()
    sched.emit("N", 1)
    sched.feed(4)
    sched.run_pass(1)
    sched.emit("Z", 0)

    # Double-bit errors in six coefficient words read back to back, more than
    # the fault queue holds, then repair by the host
    coef_addr = (int(rng.integers(0, NUM_CHANNELS)) * STORED_TAPS
                 + int(rng.integers(0, STORED_TAPS - 6)))
    sched.emit("O")
    for addr in range(coef_addr, coef_addr + 6):
        bits = [int(b) for b in rng.choice(COEF_BITS, 2, replace=False)]
        sched.flip(RAM_COEF, addr, bits)
    sched.feed(4)
    sched.emit("J", 2000)
    sched.run_pass(0, check=False)
    sched.feed(12)
    sched.expect_event(EV_FAULT, RAM_COEF, coef_addr)
    # every one of the six faults is logged or counted as lost
    sched.emit("U", 6)
    sched.emit("N", 0)
    # The filterbank logs the double error of a host read, and leaves that of a scrub
    # read to the scrubber, so that one error gives one record
    sched.emit("Y")
    sched.emit("A", coef_addr, 0, 1, "0")
    sched.emit("Q", 20)
    sched.expect_event(EV_FAULT, RAM_COEF, coef_addr)
    sched.emit("Y")
    sched.emit("D", RAM_COEF, coef_addr + 1)
    sched.emit("Z", 1)
    for addr in range(coef_addr, coef_addr + 6):
        sched.emit("W", addr, f"{sched.model.coef_word(addr):x}")
    sched.emit("N", 1)
    sched.emit("Y")
    sched.feed(4)
    sched.run_pass(0)
    sched.emit("Z", 0)

    # Fitted paths while running: the testbench plants and repairs its own errors
    # and keeps one path marked bad across the soft reset below
    sched.emit("N", 1)
    sched.emit("F")
    sched.emit("Z", 1)

    # Double-bit error in the history RAM, cleared by a soft datapath reset
    hist_addr = sched.newest_ring_addr(2)
    bits = [int(b) for b in rng.choice(HIST_BITS, 2, replace=False)]
    sched.flip(RAM_HIST, hist_addr, bits)
    sched.run_pass(0, check=False, mid_gap=0)
    sched.expect_event(EV_FAULT, RAM_HIST, hist_addr)
    sched.emit("N", 0)
    sched.emit("Y")
    sched.emit("D", RAM_HIST, hist_addr)
    sched.emit("Z", 1)
    sched.emit("N", 1)
    sched.emit("R")
    sched.model.reset_history()
    sched.emit("Y")
    sched.feed(200)
    sched.run_pass(0)
    sched.feed(6)
    sched.run_pass(1)
    sched.emit("Z", 1)

    # Soft reset in the middle of a pass keeps the coefficients
    sched.feed(20)
    sched.emit("M", int(rng.integers(200, 3000)))
    sched.model.reset_history()
    sched.feed(150)
    sched.run_pass(0)
    sched.emit("Z", 1)

    # Random coefficients and saturation
    sched.emit("N", 0)
    sched.load(randomized)
    sched.emit("N", 1)
    sched.feed(520)
    sched.run_pass(1)
    sched.feed(130, "dcmin")
    saturated = sched.run_pass(0, kind="dcmin")
    sched.feed(6)
    sched.run_pass(1)
    sched.emit("Z", 1)

    # Block reset in mid-traffic clears both RAMs
    sched.feed(10)
    sched.emit("B", int(rng.integers(0, 400)))
    sched.model.reset_history()
    sched.model.clear_coefs()
    sched.emit("N", 1)
    sched.feed(4)
    sched.run_pass(0)
    sched.emit("N", 0)
    sched.load(designed)
    sched.emit("N", 1)
    sched.feed(300, "tone")
    sched.run_pass(1, kind="tone")
    sched.emit("Z", 1)

    # A pass held past its deadline by the hold hook, then a normal pass that
    # sees the sample written while the MAC was held
    sched.feed(6)
    sched.late_pass(int(rng.integers(50, 1400)), 1900)
    sched.feed(6)
    sched.run_pass(0, mid_gap=0)
    sched.late_pass(int(rng.integers(50, 1400)), 1900)
    sched.run_pass(1, mid_gap=0)
    sched.emit("Z", 1)

    # Output stall long enough to use up the MAC's result credits
    sched.feed(6)
    sched.run_pass(2)
    sched.feed(6)
    sched.run_pass(2, mid_gap=0)
    sched.feed(6)
    sched.run_pass(0, mid_gap=0)
    sched.emit("Z", 1)

    sched.write_files()

    # Sanity on the model itself, not on the design
    mags = [abs(complex(*r)) for r in tone]
    print(f"tone pass: channel 5 |y| = {mags[5]:.0f}, channel 21 |y| = {mags[21]:.0f}, "
          f"quietest {min(mags):.0f} (a band-centre tone of this amplitude gives "
          f"{0.45 * (1 << (SAMPLE_BITS - 1)) * (1 << (16 - MAC_SHIFT)):.0f})")
    print(f"dc pass: channel 0 result {saturated[0]}")
    print(f"{len(sched.lines)} commands, {len(sched.samples)} samples, "
          f"{len(sched.expected)} passes")
    if saturated[0][0] != OUT_MAX:
        print("error: the saturation case does not saturate")
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    args.outdir.mkdir(parents=True, exist_ok=True)
    return build(args.outdir, args.seed)


if __name__ == "__main__":
    sys.exit(main())
