"""Map image builder and reference map checker, written from the map rules."""

import os
import sys
import zlib
from fractions import Fraction

NUM_CHANNELS = 24
NUM_ELECTRODES = 24
LOUD_POINTS = 33
LOUD_ONE = 32768
WORD_CFG, WORD_RATE, WORD_NR1, WORD_LOUD0, WORD_LOUD1, WORD_LINK = 0, 1, 6, 8, 9, 15
WORD_CHAN, WORD_ELEC_A, WORD_ELEC_B, WORD_LOUD_TAB, WORD_CRC = 32, 56, 80, 104, 127
WORD_AC_CFG, WORD_AC_OUT, WORD_AC_GUARD0, WORD_AC_GUARD1 = 21, 22, 23, 24
WORD_AC_BAND_A, WORD_AC_BAND_B = 25, 121
AC_BANDS = 4
# Acoustic limits: MPO at most 1/sqrt(2) of full scale, band gain at most 40 dB
AC_MPO_CEILING = 46341
AC_GAIN_MAX = 27213
AC_ALIGN_MAX = 240
SLOPE_BOUND = 16
NR_SLOPE_MAX = 256
WIN_WIDTH_MIN = 8192
GUARD_CHIPS = 8
SLOT_RATE = 24000
# An implant ack can take 31 slots, so a command timeout must be at least 32
CMD_TIMEOUT_MIN = 32

REJ = {
    "none": 0, "crc": 1, "chan_count": 2, "electrode": 3, "n_range": 4,
    "order": 5, "t_above_c": 6, "slope": 7, "frame_len": 8, "pulse_width": 9,
    "elec_rate": 10, "interval": 11, "agg_rate": 12, "window": 13,
    "nr_slope": 14, "loud_table": 15, "div_phase": 16, "busy": 17,
    "charge_floor": 18, "cmd_timeout": 19, "commit_slot": 20,
    "ac_mpo": 21, "ac_gain": 22, "ac_delay": 23, "ac_xover": 24,
}

# 20 log10(2) as the checker takes it
DB_PER_OCTAVE = Fraction(3083, 512)


def current_table():
    """Current code of every level, from the generator of the constant table."""
    here = os.path.dirname(os.path.abspath(__file__))
    sys.dont_write_bytecode = True
    sys.path.insert(0, os.path.join(here, "..", "..", "..", "scripts"))
    import gen_current_table
    return gen_current_table.current_codes()


def default_params():
    return {
        "strategy": 0, "n": 0, "frame": 12, "pw": 25, "gap": 8,
        "agg": 24000, "min_interval": 4, "nr_slope": 128,
        "win_width": 20410, "win_recip": None, "win_base": 0,
        "chans": [], "elecs": [], "loud": [i * 1000 for i in range(LOUD_POINTS)],
        "fill": 0, "cmd_timeout": None, "ac": None,
    }


def ac_params():
    """A valid acoustic setting with the path on."""
    return {
        "enable": 1, "adapt": 1, "shift_hz": 5, "xover": [3, 8, 12], "bulk": 20,
        "lim_release": 6, "align": 40, "mu": 16, "mpo": 32768, "tap_bound": 4000,
        "guard_margin": 4096, "guard_hold": 480, "ovl_window": 24,
        "bands": [{"gain": 8192 * (b + 1), "threshold": -20000 + 1000 * b, "slope": 128,
                   "attack": 3, "release": 9} for b in range(AC_BANDS)],
    }


def ac_words(a):
    """Words 21 to 28 and 121 to 124 of an acoustic setting."""
    w = {}
    w[WORD_AC_CFG] = ((a["enable"] & 1) | ((a["adapt"] & 1) << 1) | ((a["shift_hz"] & 31) << 2)
                      | ((a["xover"][0] & 15) << 8) | ((a["xover"][1] & 15) << 12)
                      | ((a["xover"][2] & 15) << 16) | ((a["bulk"] & 63) << 20)
                      | ((a["lim_release"] & 31) << 26))
    w[WORD_AC_OUT] = (a["align"] & 255) | ((a["mu"] & 255) << 8) | ((a["mpo"] & 0xFFFF) << 16)
    w[WORD_AC_GUARD0] = (a["tap_bound"] & 0xFFFF) | ((a["guard_margin"] & 0xFFFF) << 16)
    w[WORD_AC_GUARD1] = (a["guard_hold"] & 0xFFFF) | ((a["ovl_window"] & 0xFFFF) << 16)
    for b, band in enumerate(a["bands"]):
        w[WORD_AC_BAND_A + b] = (band["gain"] & 0xFFFF) | ((band["threshold"] & 0xFFFF) << 16)
        w[WORD_AC_BAND_B + b] = ((band["slope"] & 255) | ((band["attack"] & 31) << 8)
                                 | ((band["release"] & 31) << 16))
    return w


def make_chan(electrode, order, div_code=0, div_phase=0, enable=1, gain=0):
    return {"electrode": electrode, "enable": enable, "div_code": div_code,
            "div_phase": div_phase, "order": order, "gain": gain}


def make_elec(t=20, c=120, rate=4000, charge=0xFFFFFF, enable=1):
    return {"t": t, "c": c, "rate": rate, "charge": charge, "enable": enable}


def cis_params(num, frame=None, rate=None):
    p = default_params()
    p["frame"] = frame if frame is not None else max(num, 6)
    p["chans"] = [make_chan(c, c) for c in range(num)]
    p["chans"] += [make_chan(0, 0, enable=0) for _ in range(NUM_CHANNELS - num)]
    p["elecs"] = [make_elec(rate=rate if rate else 4000) for _ in range(NUM_ELECTRODES)]
    p["min_interval"] = p["frame"]
    return p


def nofm_params(n, m, frame):
    p = cis_params(m, frame)
    p["strategy"] = 1
    p["n"] = n
    p["min_interval"] = frame - n + 1
    return p


def build(p):
    w = [0] * 128
    w[0] = (p.get("fill", 0) * 0x9E3779B1) & 0xFFFFFFFF
    for i in range(1, 32):
        w[i] = (p.get("fill", 0) * 2654435761 + i * 40503) & 0xFFFFFFFF
    w[WORD_CFG] = ((p["strategy"] & 1) | ((p["n"] & 31) << 1) | ((p["frame"] & 63) << 6)
                   | ((p["pw"] & 255) << 16) | ((p["gap"] & 255) << 24))
    w[WORD_RATE] = (p["agg"] & 0xFFFF) | ((p["min_interval"] & 255) << 16)
    w[WORD_NR1] = (w[WORD_NR1] & 0xFE00FFFF) | ((p["nr_slope"] & 0x1FF) << 16)
    w[WORD_LOUD0] = p["win_base"] & 0x3FFFF
    if p.get("cmd_timeout") is not None:
        w[WORD_LINK] = (w[WORD_LINK] & 0xFFFF00FF) | ((p["cmd_timeout"] & 255) << 8)
    recip = p["win_recip"]
    if recip is None:
        recip = min(0xFFFF, (2 ** 28 + p["win_width"] // 2) // max(p["win_width"], 1))
    w[WORD_LOUD1] = (p["win_width"] & 0xFFFF) | ((recip & 0xFFFF) << 16)
    for c, ch in enumerate(p["chans"]):
        w[WORD_CHAN + c] = ((ch["electrode"] & 31) | ((ch["enable"] & 1) << 5)
                            | ((ch["div_code"] & 3) << 6) | ((ch["div_phase"] & 7) << 8)
                            | ((ch["order"] & 31) << 11) | ((ch["gain"] & 0xFFFF) << 16))
    for e, el in enumerate(p["elecs"]):
        w[WORD_ELEC_A + e] = (el["t"] & 255) | ((el["c"] & 255) << 8) | ((el["rate"] & 0xFFFF) << 16)
        w[WORD_ELEC_B + e] = (el["charge"] & 0xFFFFFF) | ((el["enable"] & 1) << 24)
    for i, v in enumerate(p["loud"]):
        w[WORD_LOUD_TAB + i // 2] |= (v & 0xFFFF) << (16 * (i % 2))
    # Without acoustic settings the filled acoustic words must keep the path off
    if p.get("ac") is None:
        w[WORD_AC_CFG] &= ~1
    else:
        for i, v in ac_words(p["ac"]).items():
            w[i] = v
    w[WORD_CRC] = crc_of(w)
    return w


def crc_of(words):
    return zlib.crc32(b"".join(x.to_bytes(4, "little") for x in words[:WORD_CRC])) & 0xFFFFFFFF


def fields(w):
    f = {}
    cfg = w[WORD_CFG]
    f["strategy"] = cfg & 1
    f["n"] = (cfg >> 1) & 31
    f["frame"] = (cfg >> 6) & 63
    f["pw"] = (cfg >> 16) & 255
    f["gap"] = (cfg >> 24) & 255
    f["agg"] = w[WORD_RATE] & 0xFFFF
    f["min_interval"] = (w[WORD_RATE] >> 16) & 255
    f["nr_slope"] = (w[WORD_NR1] >> 16) & 0x1FF
    f["win_width"] = w[WORD_LOUD1] & 0xFFFF
    f["win_recip"] = w[WORD_LOUD1] >> 16
    f["cmd_timeout"] = (w[WORD_LINK] >> 8) & 255
    f["chans"] = []
    for c in range(NUM_CHANNELS):
        x = w[WORD_CHAN + c]
        f["chans"].append({"electrode": x & 31, "enable": (x >> 5) & 1,
                           "div_code": (x >> 6) & 3, "div_phase": (x >> 8) & 7,
                           "order": (x >> 11) & 31})
    f["elecs"] = []
    for e in range(NUM_ELECTRODES):
        a, b = w[WORD_ELEC_A + e], w[WORD_ELEC_B + e]
        f["elecs"].append({"t": a & 255, "c": (a >> 8) & 255, "rate": a >> 16,
                           "charge": b & 0xFFFFFF, "enable": (b >> 24) & 1})
    f["loud"] = [(w[WORD_LOUD_TAB + i // 2] >> (16 * (i % 2))) & 0xFFFF for i in range(LOUD_POINTS)]
    cfg = w[WORD_AC_CFG]
    f["ac_enable"] = cfg & 1
    f["ac_xover"] = [(cfg >> (8 + 4 * i)) & 15 for i in range(3)]
    f["ac_bulk"] = (cfg >> 20) & 63
    f["ac_align"] = w[WORD_AC_OUT] & 255
    f["ac_mpo"] = w[WORD_AC_OUT] >> 16
    f["ac_gain"] = [signed16(w[WORD_AC_BAND_A + b] & 0xFFFF) for b in range(AC_BANDS)]
    return f


def signed16(x):
    return x - 0x10000 if x & 0x8000 else x


def check_acoustic(f):
    """Rules 20 to 23, applied only with the acoustic path on; (reason, index) or None."""
    if not f["ac_enable"]:
        return None
    if f["ac_mpo"] == 0 or f["ac_mpo"] > AC_MPO_CEILING:
        return REJ["ac_mpo"], 0
    for b in range(AC_BANDS):
        if f["ac_gain"][b] > AC_GAIN_MAX:
            return REJ["ac_gain"], b
    if f["ac_bulk"] == 0 or f["ac_align"] > AC_ALIGN_MAX:
        return REJ["ac_delay"], 0
    x = f["ac_xover"]
    if not x[0] < x[1] < x[2]:
        return REJ["ac_xover"], 0
    return None


def slope_steps_per_db(span, step, win_width):
    """Loudness slope in level steps per dB with the true 20 log10(2)."""
    return span * step * 4 / (win_width * 6.020599913279624)


def check(w, currents):
    """Returns (reason, index, derived); reason 0 means accepted."""
    if crc_of(w) != w[WORD_CRC]:
        return REJ["crc"], 0, None
    f = fields(w)
    enabled = [c for c in range(NUM_CHANNELS) if f["chans"][c]["enable"]]
    m = len(enabled)
    nofm = f["strategy"] == 1
    if not 4 <= m <= NUM_CHANNELS:
        return REJ["chan_count"], 0, None
    seen = set()
    for c in enabled:
        e = f["chans"][c]["electrode"]
        if e >= NUM_ELECTRODES or not f["elecs"][e]["enable"] or e in seen:
            return REJ["electrode"], c, None
        seen.add(e)
    n = f["n"]
    if nofm and not 1 <= n <= m:
        return REJ["n_range"], 0, None
    orders = set()
    for c in enabled:
        o = f["chans"][c]["order"]
        if o >= m or o in orders:
            return REJ["order"], c, None
        orders.add(o)
    for c in enabled:
        ch = f["chans"][c]
        if ch["div_phase"] >= 2 ** ch["div_code"]:
            return REJ["div_phase"], c, None
    frame = f["frame"]
    pulses = n if nofm else m
    if not 6 <= frame <= 48 or frame < pulses:
        return REJ["frame_len"], 0, None
    if 2 * f["pw"] + f["gap"] + GUARD_CHIPS > 128:
        return REJ["pulse_width"], 0, None
    for c in enabled:
        ch = f["chans"][c]
        divider = 2 ** ch["div_code"]
        if Fraction(SLOT_RATE, frame * divider) > f["elecs"][ch["electrode"]]["rate"]:
            return REJ["elec_rate"], c, None
    for c in enabled:
        divider = 2 ** f["chans"][c]["div_code"]
        shortest = frame * divider if not nofm else frame * divider - pulses + 1
        if shortest < f["min_interval"]:
            return REJ["interval"], c, None
    if nofm:
        aggregate = Fraction(pulses * SLOT_RATE, frame)
    else:
        aggregate = sum(Fraction(SLOT_RATE, frame * 2 ** f["chans"][c]["div_code"]) for c in enabled)
    if aggregate > f["agg"]:
        return REJ["agg_rate"], 0, None
    ww = f["win_width"]
    if ww < WIN_WIDTH_MIN or abs(ww * f["win_recip"] - 2 ** 28) > ww:
        return REJ["window"], 0, None
    if f["nr_slope"] > NR_SLOPE_MAX:
        return REJ["nr_slope"], 0, None
    tab = f["loud"]
    for i in range(LOUD_POINTS):
        if tab[i] > LOUD_ONE or (i > 0 and tab[i] < tab[i - 1]):
            return REJ["loud_table"], i, None
    steepest = max(tab[i + 1] - tab[i] for i in range(LOUD_POINTS - 1))
    live = [e for e in range(NUM_ELECTRODES) if f["elecs"][e]["enable"]]
    for e in live:
        if f["elecs"][e]["t"] > f["elecs"][e]["c"]:
            return REJ["t_above_c"], e, None
    for e in live:
        span = f["elecs"][e]["c"] - f["elecs"][e]["t"]
        slope = Fraction(span * steepest * 4, 1) / (ww * DB_PER_OCTAVE)
        if slope > SLOPE_BOUND:
            return REJ["slope"], e, None
    used = set(f["chans"][c]["electrode"] for c in enabled)
    for e in live:
        if e in used and f["elecs"][e]["charge"] < currents[0] * f["pw"]:
            return REJ["charge_floor"], e, None
    if f["cmd_timeout"] < CMD_TIMEOUT_MIN:
        return REJ["cmd_timeout"], 0, None
    acoustic = check_acoustic(f)
    if acoustic is not None:
        return acoustic[0], acoustic[1], None
    order_chan = [0] * NUM_CHANNELS
    for c in enabled:
        order_chan[f["chans"][c]["order"]] = c
    charge_level = []
    for e in range(NUM_ELECTRODES):
        fits = [lv for lv in range(256) if currents[lv] * f["pw"] <= f["elecs"][e]["charge"]]
        charge_level.append(max(fits) if fits else 0)
    derived = {"chan_count": m, "pulses": pulses, "order_chan": order_chan,
               "charge_level": charge_level}
    return REJ["none"], 0, derived
