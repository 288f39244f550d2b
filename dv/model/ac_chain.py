#!/usr/bin/env python3
"""Double-precision model of the acoustic chain, from the beamformer output to the receiver."""

import cmath
import csv
import math
import sys

import numpy as np
import scipy.signal

FS = 24000.0
FULL_SCALE = float(1 << 23)
LOG_ONE = 4096.0
DB_PER_LOG2 = 20.0 * math.log10(2.0)

XOVER_HZ = (200, 250, 315, 400, 500, 630, 800, 1000, 1250, 1600, 2000, 2500, 3150, 4000, 5000, 6300)
BANDS = 4
GAIN_MAX = 27213
MPO_CEILING = 46341
MPO_SHIFT = 7
CLAMP_SCALE = 43690.0 / 65536.0
VOLUME_ONE = 32768
VOLUME_STEP = 128
ALIGN_MAX = 240
INTERPOLATION = 128
OVERSHOOT_BOUND = 1.5


# Map fields

def field(word, low, width, signed=False):
    value = (word >> low) & ((1 << width) - 1)
    if signed and value >= 1 << (width - 1):
        value -= 1 << width
    return value


def decode_ac(words):
    """The acoustic fields of a 128-word map image."""
    cfg, out, guard0, guard1 = words[21], words[22], words[23], words[24]
    bands = []
    for b in range(BANDS):
        a, c = words[25 + b], words[121 + b]
        bands.append({
            "gain": field(a, 0, 16, signed=True),
            "threshold": field(a, 16, 16, signed=True),
            "slope": field(c, 0, 8),
            "attack_shift": field(c, 8, 5),
            "release_shift": field(c, 16, 5),
        })
    return {
        "enable": field(cfg, 0, 1),
        "afc_adapt": field(cfg, 1, 1),
        "shift_hz": field(cfg, 2, 5),
        "xover": [field(cfg, 8 + 4 * x, 4) for x in range(3)],
        "afc_bulk": field(cfg, 20, 6),
        "lim_release": field(cfg, 26, 5),
        "align_delay": field(out, 0, 8),
        "afc_mu": field(out, 8, 8),
        "mpo": field(out, 16, 16),
        "afc_tap_bound": field(guard0, 0, 16),
        "afc_guard_margin": field(guard0, 16, 16),
        "afc_guard_hold": field(guard1, 0, 16),
        "ovl_window": field(guard1, 16, 16),
        "band": bands,
    }


def check_ac(ac):
    """Reason code and index of the acoustic checker rules, (0, 0) when they pass."""
    if not ac["enable"]:
        return 0, 0
    if ac["mpo"] == 0 or ac["mpo"] > MPO_CEILING:
        return 21, 0
    for b, band in enumerate(ac["band"]):
        if band["gain"] > GAIN_MAX:
            return 22, b
    if ac["afc_bulk"] == 0 or ac["align_delay"] > ALIGN_MAX:
        return 23, 0
    x = ac["xover"]
    if not x[0] < x[1] < x[2]:
        return 24, 0
    return 0, 0


# Crossovers

def butterworth2(fc, high):
    """Second-order Butterworth section by the bilinear transform with the cutoff prewarped."""
    k = math.tan(math.pi * fc / FS)
    q = 1.0 / math.sqrt(2.0)
    norm = 1.0 / (1.0 + k / q + k * k)
    if high:
        b = (norm, -2.0 * norm, norm)
    else:
        b = (k * k * norm, 2.0 * k * k * norm, k * k * norm)
    a = (1.0, 2.0 * (k * k - 1.0) * norm, (1.0 - k / q + k * k) * norm)
    return b, a


def section_response(section, hz):
    b, a = section
    z = cmath.exp(-2j * math.pi * hz / FS)
    return (b[0] + b[1] * z + b[2] * z * z) / (a[0] + a[1] * z + a[2] * z * z)


class Crossover:
    """Fourth-order Linkwitz-Riley pair: two equal Butterworth sections per side."""

    def __init__(self, fc):
        self.fc = fc
        self.low = [butterworth2(fc, False)] * 2
        self.high = [butterworth2(fc, True)] * 2

    def response(self, side, hz):
        value = 1.0 + 0.0j
        for section in (self.low if side == "low" else self.high):
            value *= section_response(section, hz)
        return value

    def allpass(self, hz):
        return self.response("low", hz) + self.response("high", hz)


def run_sections(sections, x):
    """Direct form I in double precision, sections in cascade."""
    y = np.asarray(x, dtype=np.float64)
    for b, a in sections:
        out = np.zeros_like(y)
        x1 = x2 = y1 = y2 = 0.0
        for n, v in enumerate(y):
            r = b[0] * v + b[1] * x1 + b[2] * x2 - a[1] * y1 - a[2] * y2
            x2, x1 = x1, v
            y2, y1 = y1, r
            out[n] = r
        y = out
    return y


class BandSplit:
    """Four bands from three crossovers.

    The tree splits at the middle crossover first, then each half at its own crossover, and
    each half passes the other half's crossover as an all-pass, so the four bands at equal
    gain sum to an all-pass. With cascade=True the split runs from the lowest crossover up
    instead, each lower band compensated by the all-passes of the crossovers above it.
    """

    def __init__(self, codes, cascade=False):
        self.codes = list(codes)
        self.hz = [XOVER_HZ[c] for c in codes]
        self.xo = [Crossover(f) for f in self.hz]
        self.cascade = cascade

    def responses(self, hz):
        x0, x1, x2 = self.xo
        if self.cascade:
            return [
                x0.response("low", hz) * x1.allpass(hz) * x2.allpass(hz),
                x0.response("high", hz) * x1.response("low", hz) * x2.allpass(hz),
                x0.response("high", hz) * x1.response("high", hz) * x2.response("low", hz),
                x0.response("high", hz) * x1.response("high", hz) * x2.response("high", hz),
            ]
        low = x1.response("low", hz)
        high = x1.response("high", hz)
        return [
            low * x0.response("low", hz) * x2.allpass(hz),
            low * x0.response("high", hz) * x2.allpass(hz),
            high * x2.response("low", hz) * x0.allpass(hz),
            high * x2.response("high", hz) * x0.allpass(hz),
        ]

    def run(self, x):
        x0, x1, x2 = self.xo

        def allpass(xo, s):
            return run_sections(xo.low, s) + run_sections(xo.high, s)

        if self.cascade:
            b0 = run_sections(x0.low, x)
            rest = run_sections(x0.high, x)
            b1 = run_sections(x1.low, rest)
            rest = run_sections(x1.high, rest)
            b2 = run_sections(x2.low, rest)
            b3 = run_sections(x2.high, rest)
            b0 = allpass(x2, allpass(x1, b0))
            b1 = allpass(x2, b1)
            return [b0, b1, b2, b3]
        low = run_sections(x1.low, x)
        high = run_sections(x1.high, x)
        return [
            allpass(x2, run_sections(x0.low, low)),
            allpass(x2, run_sections(x0.high, low)),
            allpass(x0, run_sections(x2.low, high)),
            allpass(x0, run_sections(x2.high, high)),
        ]


# Band compressor

class Compressor:
    """Log-domain compressor of one band, in double precision.

    The detector follows the band's level, log2 of its magnitude against full scale (so 0 is
    full scale and silence counts as -27), with the attack shift while the level lies above
    it and the release shift otherwise. The gain is the band gain less the slope's fraction of
    the detector's excess over the threshold.
    """

    SILENCE = -27.0

    def __init__(self, band):
        self.gain = band["gain"] / LOG_ONE
        self.threshold = band["threshold"] / LOG_ONE
        self.slope = band["slope"] / 256.0
        self.attack = 2.0 ** -band["attack_shift"]
        self.release = 2.0 ** -band["release_shift"]
        self.detector = self.SILENCE

    def static_gain(self, level):
        """Gain in log2 units for a detector level in log2 of full scale."""
        return self.gain - self.slope * max(0.0, level - self.threshold)

    def run(self, x):
        out = np.zeros(len(x))
        det = self.detector
        for n, v in enumerate(x):
            level = math.log2(abs(v) / FULL_SCALE) if v != 0.0 else self.SILENCE
            diff = level - det
            det += diff * (self.attack if diff > 0 else self.release)
            out[n] = v * 2.0 ** self.static_gain(det)
        self.detector = det
        return out


def tone_level(amplitude, detector="mean"):
    """Detector level of a steady tone of this amplitude (full-scale units).

    A detector with equal attack and release settles on the mean of log2|A sin|, which is
    log2 A - 1. A fast attack with a slow release holds near the peak, log2 A.
    """
    base = math.log2(amplitude / FULL_SCALE)
    return base - 1.0 if detector == "mean" else base


# Frequency shift

def hilbert_taps(length=31):
    """Odd-length windowed Hilbert transformer, zero on even offsets from the centre."""
    centre = (length - 1) // 2
    taps = np.zeros(length)
    for n in range(length):
        k = n - centre
        if k % 2:
            window = 0.54 + 0.46 * math.cos(math.pi * k / (centre + 1))
            taps[n] = 2.0 / (math.pi * k) * window
    return taps


def frequency_shift(x, shift_hz, taps=None, delay=0):
    """Single-sideband shift by the analytic signal; 0 Hz is the matched delay alone.

    With taps the quadrature comes from that odd-length Hilbert FIR and the in-phase line is
    delayed to its centre. Without, the quadrature is the ideal one (by the FFT over the whole
    block) and both lines are delayed by delay samples.
    """
    x = np.asarray(x, dtype=np.float64)
    if taps is None:
        centre = delay
        quadrature = np.imag(scipy.signal.hilbert(x))
        quadrature = np.concatenate([np.zeros(centre), quadrature])[:len(x)]
    else:
        centre = (len(taps) - 1) // 2
        quadrature = np.convolve(x, taps)[:len(x)]
    inphase = np.concatenate([np.zeros(centre), x])[:len(x)]
    if shift_hz == 0:
        return inphase
    n = np.arange(len(x)) - centre
    phase = 2.0 * math.pi * shift_hz * n / FS
    return inphase * np.cos(phase) - quadrature * np.sin(phase)


# Volume, limiter and clamp

def mpo_bound(mpo):
    """Receiver sample bound of the limiter and clamp, 24-bit units."""
    return (mpo << MPO_SHIFT) * CLAMP_SCALE


def hilbert_design():
    """The forward path's 47-tap Hilbert FIR as its description designs it, in double precision.

    The exchange leaves even taps of order 1e-5, which the design drops.
    """
    taps = scipy.signal.remez(47, [300.0, FS / 2 - 300.0], [1.0], type="hilbert", fs=FS)
    centre = 23
    clean = np.zeros(47)
    for k in range(1, 24, 2):
        clean[centre + k] = taps[centre + k]
        clean[centre - k] = taps[centre - k]
    # the description's h(k) = -tap(23 + k) is the quadrature of a rising shift, so the FIR runs negated
    return -clean


def volume_ramp(target, samples, start=0):
    """Applied volume per sample as it ramps toward its target by the fixed step."""
    target = min(target, VOLUME_ONE)
    out = np.zeros(samples)
    v = start
    for n in range(samples):
        if v < target:
            v = min(v + VOLUME_STEP, target)
        elif v > target:
            v = max(v - VOLUME_STEP, target)
        out[n] = v
    return out


def limiter(x, bound, release_shift, mute=None):
    """Log-domain limiter with an instant attack, then the clamp at the bound and the mute.

    The reduction R (log2 units) takes the whole excess of a sample over the bound at once and
    otherwise moves toward the excess the present sample needs by 2^-release_shift a sample.
    """
    out = np.zeros(len(x))
    reduction = 0.0
    release = 2.0 ** -release_shift
    for n, v in enumerate(x):
        need = max(math.log2(abs(v) / bound), 0.0) if v != 0.0 and bound > 0 else 0.0
        if need > reduction:
            reduction = need
        else:
            reduction -= (reduction - need) * release
        y = max(-bound, min(bound, v * 2.0 ** -reduction))
        out[n] = 0.0 if mute is not None and mute[n] else y
    return out


# The whole chain

class AcChain:
    """Forward path of the acoustic chain for a decoded map, in double precision."""

    def __init__(self, ac, volume=VOLUME_ONE, cascade=False, hilbert="design", delay=0):
        self.ac = ac
        self.split = BandSplit(ac["xover"], cascade=cascade)
        self.volume = min(volume, VOLUME_ONE) / float(VOLUME_ONE)
        self.hilbert = hilbert_design() if isinstance(hilbert, str) else hilbert
        self.delay = delay

    def band_responses(self, hz):
        return self.split.responses(hz)

    def static_gain_db(self, amplitude, hz, detector="mean"):
        """Steady-state gain of a tone through bands, compressors and volume (limiter idle)."""
        total = 0.0 + 0.0j
        for b, response in enumerate(self.band_responses(hz)):
            comp = Compressor(self.ac["band"][b])
            level = tone_level(amplitude * abs(response), detector) if abs(response) > 0 else -60.0
            total += response * 2.0 ** comp.static_gain(level)
        return 20.0 * math.log10(max(abs(total) * self.volume, 1e-30))

    def band_gain_db(self, band, amplitude, hz, detector="mean"):
        """Gain of one band alone for a tone, the others muted."""
        response = self.band_responses(hz)[band]
        comp = Compressor(self.ac["band"][band])
        level = tone_level(amplitude * abs(response), detector) if abs(response) > 0 else -60.0
        return 20.0 * math.log10(max(abs(response) * 2.0 ** comp.static_gain(level) * self.volume, 1e-30))

    def run(self, x, ramp_from=None):
        """Receiver samples at 24 kHz for beamformer samples x (24-bit units)."""
        x = np.asarray(x, dtype=np.float64)
        delay = self.ac["align_delay"]
        x = np.concatenate([np.zeros(delay), x])[:len(x)]
        bands = self.split.run(x)
        total = np.zeros(len(x))
        for b in range(BANDS):
            total += Compressor(self.ac["band"][b]).run(bands[b])
        shifted = frequency_shift(total, self.ac["shift_hz"], self.hilbert, self.delay)
        if ramp_from is None:
            scaled = shifted * self.volume
        else:
            scaled = shifted * volume_ramp(int(self.volume * VOLUME_ONE), len(x), ramp_from) / VOLUME_ONE
        return limiter(scaled, mpo_bound(self.ac["mpo"]), self.ac["lim_release"])


# Receiver

def interpolate_ideal(samples, factor=INTERPOLATION):
    """Band-limited interpolation of a periodic block of 24 kHz samples by the FFT."""
    count = len(samples)
    spectrum = np.fft.rfft(samples)
    long = np.zeros(count * factor // 2 + 1, dtype=complex)
    long[:len(spectrum)] = spectrum
    if count % 2 == 0:
        long[count // 2] *= 0.5
    return np.fft.irfft(long, count * factor) * factor


def level_dbfs(samples):
    """RMS level of a sample block against a full-scale sine."""
    rms = math.sqrt(float(np.mean(np.square(samples)))) if len(samples) else 0.0
    return 20.0 * math.log10(max(rms * math.sqrt(2.0) / FULL_SCALE, 1e-30))


def tone_amplitude(samples, hz, rate=FS):
    """Amplitude of the tone at hz in a block, by a least-squares fit."""
    n = np.arange(len(samples))
    basis = np.stack([np.cos(2 * math.pi * hz * n / rate), np.sin(2 * math.pi * hz * n / rate),
                      np.ones(len(samples))], axis=1)
    coef, *_ = np.linalg.lstsq(basis, samples, rcond=None)
    return math.hypot(coef[0], coef[1])


def read_words(path):
    return [int(line.split()[0], 0) for line in open(path) if line.strip() and not line.startswith("#")]


def score(prefix, limit_db=0.5):
    """Tone levels of a recorded run against this chain, step by step.

    The recording holds the map (PREFIX_map.txt, 128 words), the beamformer samples the forward
    path took (PREFIX_beam.txt), the receiver samples it gave for them (PREFIX_rcv.txt, one per
    beam sample), the volume (PREFIX_volume.txt, optional) and the steps to score
    (PREFIX_steps.csv with columns first, last and hz, sample indices inclusive). Each step's
    tone is fitted at hz plus the shift in both the design's and the chain's samples.
    """
    try:
        words = read_words(prefix + "_map.txt")
        beam = np.loadtxt(prefix + "_beam.txt", dtype=np.float64, ndmin=1)
        rcv = np.loadtxt(prefix + "_rcv.txt", dtype=np.float64, ndmin=1)
        steps = list(csv.DictReader(open(prefix + "_steps.csv")))
        volume = VOLUME_ONE
        try:
            volume = read_words(prefix + "_volume.txt")[0]
        except OSError:
            pass
    except (OSError, ValueError, IndexError) as error:
        print(f"FAIL ac_chain: recording not readable ({error})")
        return 1
    if len(words) != 128 or len(beam) != len(rcv) or not steps:
        print("FAIL ac_chain: recording incomplete")
        return 1
    ac = decode_ac(words)
    chain = AcChain(ac, volume=volume)
    model = chain.run(beam, ramp_from=0)
    bound = math.floor(mpo_bound(ac["mpo"]))
    peak = float(np.max(np.abs(rcv))) if len(rcv) else 0.0
    worst = 0.0
    beyond = 0
    for step in steps:
        first, last, hz = int(step["first"]), int(step["last"]), float(step["hz"]) + ac["shift_hz"]
        if first < 0 or last >= len(rcv) or last - first < 48:
            print(f"FAIL ac_chain: step {step} lies outside the recording")
            return 1
        got = tone_amplitude(rcv[first:last + 1], hz)
        want = tone_amplitude(model[first:last + 1], hz)
        error = abs(20.0 * math.log10(max(got, 1e-9) / max(want, 1e-9)))
        worst = max(worst, error)
        beyond += error > limit_db
        print(f"ac_chain: samples {first} to {last}, {hz:.1f} Hz: design {level_text(got)}, "
              f"model {level_text(want)}, {error:.3f} dB")
    print(f"ac_chain: {len(steps)} steps, worst {worst:.3f} dB against {limit_db} dB; "
          f"largest receiver sample {peak:.0f}, clamp level {bound}")
    if beyond or peak > bound:
        print("FAIL ac_chain")
        return 1
    print("PASS ac_chain")
    return 0


def level_text(amplitude):
    return f"{20.0 * math.log10(max(amplitude, 1e-9) / FULL_SCALE):.2f} dBFS"


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "score":
        return score(sys.argv[2])
    if len(sys.argv) < 3:
        print("usage: ac_chain.py score RECORDING_PREFIX")
        print("       ac_chain.py MAP_WORDS_FILE HZ [AMPLITUDE_DBFS ...]")
        return 2
    words = read_words(sys.argv[1])
    ac = decode_ac(words)
    hz = float(sys.argv[2])
    chain = AcChain(ac)
    for text in sys.argv[3:] or ["-20"]:
        amplitude = FULL_SCALE * 10.0 ** (float(text) / 20.0)
        print(f"{hz:.1f} Hz {float(text):+.1f} dBFS: gain {chain.static_gain_db(amplitude, hz):+.3f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
