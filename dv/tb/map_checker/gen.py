#!/usr/bin/env python3
"""Writes map images and the reference checker's verdicts for tb_map_checker."""

import copy
import os
import random
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mapmodel as mm  # noqa: E402

EXPECT_WORDS = 5 + 2 * mm.NUM_CHANNELS


def directed():
    cases = []

    def add(name, p, words=None):
        cases.append((name, words if words is not None else mm.build(p)))

    add("cis12", mm.cis_params(12))
    add("nofm_8_of_20_f8", mm.nofm_params(8, 20, 8))

    # 24-channel CIS at F = 24 under a 2,000 pps limit, and one just over each limit
    p = mm.cis_params(24, 24, rate=2000)
    p["min_interval"] = 24
    add("cis24_f24_2000pps", p)
    q = copy.deepcopy(p)
    for el in q["elecs"]:
        el["rate"] = 999
    add("cis24_rate_999", q)
    q = copy.deepcopy(p)
    q["elecs"][q["chans"][17]["electrode"]]["rate"] = 999
    add("cis24_rate_999_chan17", q)
    q = copy.deepcopy(p)
    q["min_interval"] = 25
    add("cis24_interval_25", q)
    q = copy.deepcopy(p)
    q["agg"] = 23999
    add("cis24_agg_23999", q)

    # 6-channel CIS at F = 6
    p = mm.cis_params(6, 6, rate=4000)
    p["min_interval"] = 6
    add("cis6_f6", p)
    q = copy.deepcopy(p)
    q["min_interval"] = 7
    add("cis6_interval_7", q)

    # Loudness slope at the bound and just above it
    p = mm.cis_params(8, 8)
    p["win_width"] = 8192
    for el in p["elecs"]:
        el["t"], el["c"] = 10, 210
    p["loud"] = [986 * i for i in range(mm.LOUD_POINTS)]
    assert 15.99 < mm.slope_steps_per_db(200, 986, 8192) <= 16.0
    assert 16.0 < mm.slope_steps_per_db(200, 987, 8192) < 16.01
    add("slope_at_bound", p)
    q = copy.deepcopy(p)
    q["loud"] = [987 * i for i in range(mm.LOUD_POINTS)]
    add("slope_above_bound", q)
    q = copy.deepcopy(p)
    q["elecs"][5]["c"] = 211
    add("slope_above_bound_elec5", q)
    q = copy.deepcopy(p)
    q["elecs"][20]["c"] = 255
    q["elecs"][20]["enable"] = 1
    add("slope_above_bound_elec20_unused", q)

    # The integer bound itself: (C - T) * S * 2048 equal to 16 * 3083 * W, then one step over
    p = mm.cis_params(8, 8)
    p["win_width"] = 8192
    for el in p["elecs"]:
        el["t"], el["c"] = 30, 94
    p["loud"] = [min(3083 * i, 30830) for i in range(mm.LOUD_POINTS)]
    add("slope_exact_integer_bound", p)
    q = copy.deepcopy(p)
    q["loud"] = [min(3084 * i, 30840) for i in range(mm.LOUD_POINTS)]
    add("slope_one_unit_over", q)

    # Noise reduction slope
    p = mm.cis_params(10)
    p["nr_slope"] = 256
    add("nr_slope_256", p)
    q = copy.deepcopy(p)
    q["nr_slope"] = 257
    add("nr_slope_257", q)

    # CRC failures
    p = mm.cis_params(12)
    w = mm.build(p)
    w2 = list(w)
    w2[40] ^= 1 << 13
    add("crc_data_bit", p, w2)
    w2 = list(w)
    w2[127] ^= 0x80000000
    add("crc_word_bit", p, w2)
    w2 = list(w)
    w2[0] ^= 1
    add("crc_word0_bit", p, w2)

    # Channel count
    add("chan_count_3", mm.cis_params(3, 6))
    add("chan_count_4", mm.cis_params(4, 6))
    add("chan_count_24", mm.cis_params(24, 24))

    # Electrodes
    p = mm.cis_params(12)
    q = copy.deepcopy(p)
    q["chans"][7]["electrode"] = 25
    add("electrode_out_of_range_c7", q)
    q = copy.deepcopy(p)
    q["elecs"][9]["enable"] = 0
    add("electrode_disabled_c9", q)
    q = copy.deepcopy(p)
    q["chans"][10]["electrode"] = 2
    add("electrode_duplicate_c10", q)
    q = copy.deepcopy(p)
    q["chans"][20]["electrode"] = 2
    add("electrode_duplicate_disabled_chan", q)

    # n range
    add("n_equals_m", mm.nofm_params(20, 20, 20))
    add("n_zero", mm.nofm_params(0, 20, 8))
    q = mm.nofm_params(8, 20, 8)
    q["n"] = 21
    add("n_above_m", q)

    # Order
    p = mm.cis_params(12)
    q = copy.deepcopy(p)
    q["chans"][5]["order"] = 3
    add("order_duplicate_c5", q)
    q = copy.deepcopy(p)
    q["chans"][4]["order"] = 12
    add("order_too_big_c4", q)
    q = copy.deepcopy(p)
    perm = list(range(12))
    random.Random(5).shuffle(perm)
    for c in range(12):
        q["chans"][c]["order"] = perm[c]
    add("order_shuffled", q)

    # Divider phase
    p = mm.cis_params(8, 12)
    p["chans"][3]["div_code"] = 1
    p["chans"][3]["div_phase"] = 1
    p["chans"][4]["div_code"] = 3
    p["chans"][4]["div_phase"] = 7
    add("div_phase_ok", p)
    q = copy.deepcopy(p)
    q["chans"][3]["div_phase"] = 2
    add("div_phase_bad_c3", q)

    # Frame length
    add("frame_5", mm.cis_params(4, 5))
    q = mm.cis_params(8, 48)
    q["min_interval"] = 48
    add("frame_48", q)
    add("frame_49", mm.cis_params(8, 49))
    add("frame_below_p", mm.cis_params(12, 10))

    # Pulse width
    p = mm.cis_params(8)
    p["pw"], p["gap"] = 50, 20
    add("pulse_fits_128", p)
    q = copy.deepcopy(p)
    q["gap"] = 21
    add("pulse_129", q)
    q = copy.deepcopy(p)
    q["pw"] = 200
    add("pulse_wide", q)

    # Interval for n-of-m
    p = mm.nofm_params(8, 20, 8)
    p["min_interval"] = 1
    add("nofm_interval_1", p)
    q = copy.deepcopy(p)
    q["min_interval"] = 2
    add("nofm_interval_2", q)
    q = copy.deepcopy(p)
    q["chans"][6]["div_code"] = 1
    q["min_interval"] = 9
    add("nofm_interval_div", q)

    # Aggregate rate
    p = mm.nofm_params(8, 20, 8)
    p["agg"] = 23999
    add("nofm_agg_low", p)
    p = mm.cis_params(7, 7)
    p["min_interval"] = 7
    add("cis7_agg_exact", p)
    q = copy.deepcopy(p)
    q["agg"] = 23999
    add("cis7_agg_low", q)
    q = mm.cis_params(12, 12)
    for c in range(12):
        q["chans"][c]["div_code"] = c % 4
    q["agg"] = 2000 * 3 + 1000 * 3 + 500 * 3 + 250 * 3
    add("cis_mixed_div_exact", q)
    q2 = copy.deepcopy(q)
    q2["agg"] -= 1
    add("cis_mixed_div_low", q2)

    # Window
    p = mm.cis_params(8)
    p["win_width"] = 8191
    add("window_narrow", p)
    p = mm.cis_params(8)
    p["win_width"] = 8192
    add("window_min", p)
    q = copy.deepcopy(p)
    q["win_recip"] = (2 ** 28) // 8192 + 2
    add("window_recip_off", q)
    q = mm.cis_params(8)
    q["win_width"] = 30000
    q["win_recip"] = (2 ** 28) // 30000 + 1
    add("window_recip_ceil", q)

    # Reciprocal tolerance at exactly one window width either side
    for name, recip in (("window_recip_plus_w", 16385), ("window_recip_minus_w", 16383),
                        ("window_recip_plus_2w", 16386)):
        q = mm.cis_params(8)
        q["win_width"] = 16384
        q["win_recip"] = recip
        add(name, q)

    # Loudness table
    p = mm.cis_params(8)
    q = copy.deepcopy(p)
    q["loud"][10] = q["loud"][9] - 1
    add("loud_not_monotonic_10", q)
    q = copy.deepcopy(p)
    q["loud"] = [min(1024 * i, 32768) for i in range(33)]
    add("loud_full_scale", q)
    q = copy.deepcopy(p)
    q["loud"] = [1024 * i for i in range(32)] + [32769]
    add("loud_above_one", q)

    # T and C
    p = mm.cis_params(8)
    q = copy.deepcopy(p)
    q["elecs"][4]["t"], q["elecs"][4]["c"] = 130, 129
    add("t_above_c_e4", q)
    q = copy.deepcopy(p)
    q["elecs"][15]["t"], q["elecs"][15]["c"] = 130, 129
    q["elecs"][15]["enable"] = 0
    add("t_above_c_disabled", q)

    # Charge levels
    p = mm.cis_params(16)
    p["pw"] = 37
    for e in range(24):
        p["elecs"][e]["charge"] = 4000 * (e * e + 1) + 17 * e
    p["elecs"][23]["charge"] = 0
    p["elecs"][22]["charge"] = 0xFFFFFF
    currents = mm.current_table()
    p["elecs"][5]["charge"] = currents[100] * 37
    p["elecs"][6]["charge"] = currents[100] * 37 - 1
    p["elecs"][7]["charge"] = currents[255] * 37
    p["elecs"][8]["charge"] = currents[0] * 37 - 1
    add("charge_levels", p)

    # Charge floor: level 0 must fit on every electrode in use
    q = copy.deepcopy(p)
    q["elecs"][8]["charge"] = currents[0] * 37
    add("charge_floor_at_bound", q)
    q2 = copy.deepcopy(q)
    q2["elecs"][20]["charge"] = currents[0] * 37 - 1
    q2["chans"][20]["electrode"] = 20
    add("charge_floor_disabled_chan", q2)
    q2 = copy.deepcopy(q)
    q2["elecs"][23]["enable"] = 0
    q2["elecs"][12]["charge"] = currents[0] * 37 - 1
    add("charge_floor_e12", q2)
    q2 = copy.deepcopy(q)
    q2["pw"] = 38
    add("charge_floor_wider_phase", q2)

    # Command timeout at 32 slots and one below
    p = mm.cis_params(12)
    for name, timeout in (("cmd_timeout_32", 32), ("cmd_timeout_31", 31), ("cmd_timeout_0", 0),
                          ("cmd_timeout_255", 255)):
        q = copy.deepcopy(p)
        q["cmd_timeout"] = timeout
        add(name, q)

    # Several faults at once, the higher priority wins
    q = copy.deepcopy(mm.cis_params(12))
    q["nr_slope"] = 300
    q["chans"][3]["order"] = 0
    add("priority_order_over_nr", q)
    q = mm.cis_params(8)
    q["cmd_timeout"] = 31
    q["elecs"][2]["charge"] = 0
    add("priority_floor_over_cmd_timeout", q)
    q = copy.deepcopy(q)
    q["elecs"][6]["t"], q["elecs"][6]["c"] = 130, 129
    add("priority_t_above_c_over_floor", q)

    acoustic(add)
    return cases


def acoustic(add):
    """Rules 20 to 23: bounds, band index, priority and the ac.enable gate."""
    base = mm.cis_params(12)

    def with_ac(name, **changes):
        q = copy.deepcopy(base)
        q["ac"] = mm.ac_params()
        for key, value in changes.items():
            if key.startswith("gain"):
                q["ac"]["bands"][int(key[4:])]["gain"] = value
            else:
                q["ac"][key] = value
        add(name, q)
        return q

    with_ac("ac_valid")
    with_ac("ac_mpo_1", mpo=1)
    with_ac("ac_mpo_ceiling", mpo=mm.AC_MPO_CEILING)
    with_ac("ac_mpo_0", mpo=0)
    with_ac("ac_mpo_above_ceiling", mpo=mm.AC_MPO_CEILING + 1)
    with_ac("ac_mpo_65535", mpo=65535)

    with_ac("ac_gain_at_max", gain0=mm.AC_GAIN_MAX, gain3=mm.AC_GAIN_MAX)
    with_ac("ac_gain_band2", gain2=mm.AC_GAIN_MAX + 1)
    with_ac("ac_gain_band1_and_3", gain1=30000, gain3=mm.AC_GAIN_MAX + 1)
    with_ac("ac_gain_band0_top", gain0=0x7FFF)
    with_ac("ac_gain_band3", gain3=mm.AC_GAIN_MAX + 1)
    with_ac("ac_gain_negative", gain0=-32768, gain1=-1, gain2=-27214, gain3=0)

    with_ac("ac_bulk_0", bulk=0)
    with_ac("ac_bulk_1_align_240", bulk=1, align=mm.AC_ALIGN_MAX)
    with_ac("ac_bulk_63_align_0", bulk=63, align=0)
    with_ac("ac_align_241", align=mm.AC_ALIGN_MAX + 1)
    with_ac("ac_align_255", align=255)

    with_ac("ac_xover_lowest", xover=[0, 1, 2])
    with_ac("ac_xover_highest", xover=[13, 14, 15])
    with_ac("ac_xover_equal_low", xover=[5, 5, 9])
    with_ac("ac_xover_equal_high", xover=[0, 15, 15])
    with_ac("ac_xover_descending", xover=[9, 5, 3])
    with_ac("ac_xover_middle_low", xover=[4, 2, 7])

    # Priority among the four rules and against the electric ones
    q = with_ac("ac_priority_mpo", mpo=0, gain1=30000, bulk=0, xover=[3, 3, 3])
    with_ac("ac_priority_gain", gain2=30000, gain3=30000, align=250, xover=[3, 3, 3])
    with_ac("ac_priority_delay", bulk=0, align=250, xover=[7, 6, 5])
    q = copy.deepcopy(q)
    q["cmd_timeout"] = 31
    add("ac_below_cmd_timeout", q)
    q = copy.deepcopy(q)
    q["chans"][4]["order"] = 12
    add("ac_below_order", q)

    # With the path off nothing acoustic is checked
    q = copy.deepcopy(base)
    q["ac"] = mm.ac_params()
    q["ac"].update(enable=0, mpo=0, bulk=0, align=255, xover=[15, 0, 0])
    q["ac"]["bands"][1]["gain"] = 0x7FFF
    add("ac_off_all_out_of_range", q)

    # A CRC error still comes first
    q = copy.deepcopy(base)
    q["ac"] = mm.ac_params()
    q["ac"]["mpo"] = 0
    w = mm.build(q)
    w[mm.WORD_AC_OUT] ^= 1 << 3
    add("ac_crc_first", q, w)


def random_acoustic(rng):
    """Acoustic settings near and across their bounds."""
    a = mm.ac_params()
    a["enable"] = 1 if rng.random() < 0.85 else 0
    a["mpo"] = rng.choice([0, 1, rng.randrange(1, mm.AC_MPO_CEILING + 1), mm.AC_MPO_CEILING,
                           mm.AC_MPO_CEILING + 1, rng.randrange(1 << 16)])
    if rng.random() < 0.7:
        a["mpo"] = rng.randrange(1, mm.AC_MPO_CEILING + 1)
    for band in a["bands"]:
        band["gain"] = rng.choice([rng.randrange(-32768, mm.AC_GAIN_MAX + 1)] * 6 +
                                  [mm.AC_GAIN_MAX, mm.AC_GAIN_MAX + 1, rng.randrange(-32768, 32768)])
        band["threshold"] = rng.randrange(-32768, 32768)
        band["slope"] = rng.randrange(256)
    a["bulk"] = rng.choice([0] + [rng.randrange(1, 64)] * 8)
    a["align"] = rng.choice([rng.randrange(0, mm.AC_ALIGN_MAX + 1)] * 8 + [rng.randrange(256)])
    if rng.random() < 0.8:
        a["xover"] = sorted(rng.sample(range(16), 3))
    else:
        a["xover"] = [rng.randrange(16) for _ in range(3)]
    a["shift_hz"] = rng.randrange(32)
    a["mu"] = rng.randrange(256)
    return a


def random_cases(rng, count):
    cases = []
    for k in range(count):
        m = rng.randint(4, 24)
        nofm = rng.random() < 0.5
        frame = rng.randint(max(6, m if not nofm else 1), 48)
        if nofm:
            n = rng.randint(1, min(m, frame))
            p = mm.nofm_params(n, m, frame)
        else:
            p = mm.cis_params(m, frame)
        elecs = rng.sample(range(24), m)
        orders = rng.sample(range(m), m)
        slots = rng.sample(range(24), m)
        p["chans"] = [mm.make_chan(rng.randrange(32), rng.randrange(32), enable=0) for _ in range(24)]
        for i, c in enumerate(slots):
            code = rng.choice([0, 0, 1, 2, 3])
            p["chans"][c] = mm.make_chan(elecs[i], orders[i], code, rng.randrange(2 ** code))
        for e in range(24):
            t = rng.randint(0, 120)
            p["elecs"][e] = mm.make_elec(t, rng.randint(t, min(255, t + 60)), rng.randint(1000, 8000),
                                         rng.randrange(1 << 24), 1 if e in elecs or rng.random() < 0.5 else 0)
        p["pw"] = rng.randint(5, 50)
        p["gap"] = rng.randint(0, 20)
        p["agg"] = rng.randint(6000, 30000)
        p["min_interval"] = rng.randint(1, 12)
        p["win_width"] = rng.randint(8192, 65535)
        p["loud"] = sorted(rng.randint(0, 32768) for _ in range(33))
        p["nr_slope"] = rng.randint(0, 300)
        p["fill"] = rng.randrange(1 << 16)
        if rng.random() < 0.4:
            p["ac"] = random_acoustic(rng)
        w = mm.build(p)
        # Mutate some maps so that every rule is hit from random starting points
        for _ in range(rng.choice([0, 0, 1, 2])):
            word = rng.randrange(127)
            w[word] ^= 1 << rng.randrange(32)
            if rng.random() < 0.9:
                w[127] = mm.crc_of(w)
        cases.append(("random%d" % k, w))
    return cases


def main():
    out = sys.argv[1]
    seed = int(sys.argv[sys.argv.index("--seed") + 1]) if "--seed" in sys.argv else 1
    rng = random.Random(seed)
    currents = mm.current_table()
    cases = directed() + random_cases(rng, 300)
    reasons = {}
    with open(os.path.join(out, "maps.hex"), "w") as fm, \
            open(os.path.join(out, "expect.hex"), "w") as fe, \
            open(os.path.join(out, "names.txt"), "w") as fn:
        for name, w in cases:
            reason, index, derived = mm.check(w, currents)
            reasons[reason] = reasons.get(reason, 0) + 1
            for x in w:
                fm.write("%08x\n" % x)
            row = [1 if reason == 0 else 0, reason, index]
            if derived:
                row += [derived["chan_count"], derived["pulses"]]
                row += derived["order_chan"] + derived["charge_level"]
            else:
                row += [0] * (EXPECT_WORDS - 3)
            assert len(row) == EXPECT_WORDS
            for x in row:
                fe.write("%08x\n" % x)
            fn.write(name + "\n")
    with open(os.path.join(out, "ncases.hex"), "w") as f:
        f.write("%08x\n" % len(cases))
    missing = [r for r in range(25)
               if r not in (mm.REJ["busy"], mm.REJ["commit_slot"]) and r not in reasons]
    if missing:
        raise SystemExit("reasons never expected: %s" % missing)
    print("cases %d, verdicts %s" % (len(cases), sorted(reasons.items())))


if __name__ == "__main__":
    main()
