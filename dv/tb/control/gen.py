#!/usr/bin/env python3
"""Writes the maps of tb_control and the reference checker's verdicts for them."""

import copy
import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(here, "..", "map_checker"))
import mapmodel as mm  # noqa: E402

EXPECT_WORDS = 5 + 2 * mm.NUM_CHANNELS


def maps():
    first = mm.cis_params(6, 6, rate=4000)
    first["min_interval"] = 6
    for e in range(24):
        first["elecs"][e]["charge"] = 30000 + 9000 * e
    second = mm.nofm_params(8, 20, 10)
    second["pw"] = 40
    third = copy.deepcopy(second)
    third["nr_slope"] = 300
    fourth = mm.cis_params(12, 12)
    fourth["chans"][9]["electrode"] = 3
    fifth = mm.cis_params(12, 12)
    fifth["cmd_timeout"] = 31
    sixth = mm.cis_params(8, 8)
    sixth["elecs"][3]["charge"] = mm.current_table()[0] * sixth["pw"] - 1
    # The acoustic path on, then the same map with a band gain over the limit
    seventh = copy.deepcopy(first)
    seventh["ac"] = mm.ac_params()
    eighth = copy.deepcopy(seventh)
    eighth["ac"]["bands"][2]["gain"] = mm.AC_GAIN_MAX + 1
    return [first, second, third, fourth, fifth, sixth, seventh, eighth]


def main():
    out = sys.argv[1]
    currents = mm.current_table()
    with open(os.path.join(out, "ctrl_maps.hex"), "w") as fm, \
            open(os.path.join(out, "ctrl_expect.hex"), "w") as fe:
        for p in maps():
            w = mm.build(p)
            reason, index, derived = mm.check(w, currents)
            for x in w:
                fm.write("%08x\n" % x)
            row = [1 if reason == 0 else 0, reason, index]
            if derived:
                row += [derived["chan_count"], derived["pulses"]]
                row += derived["order_chan"] + derived["charge_level"]
            else:
                row += [0] * (EXPECT_WORDS - 3)
            for x in row:
                fe.write("%08x\n" % x)
            print("map verdict", reason, index)


if __name__ == "__main__":
    main()
