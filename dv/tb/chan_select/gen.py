#!/usr/bin/env python3
"""Random CIS and n-of-m passes with the expected pulse lists."""

import argparse
import random
from pathlib import Path

NUM_CHANNELS = 24
NUM_ELECTRODES = 24
MAP_WORDS = 128
NUM_PASSES = 300

W_CFG, W_CHAN, W_ELEC_A, W_ELEC_B = 0, 32, 56, 80


def random_pass(rng, kind):
    m = rng.randint(4, NUM_CHANNELS)
    if kind == "full_tie":
        m = rng.choice([m, NUM_CHANNELS])
    enabled = sorted(rng.sample(range(NUM_CHANNELS), m))
    electrodes = rng.sample(range(NUM_ELECTRODES), NUM_CHANNELS)
    # Disabled channels may share an electrode with an enabled one
    for c in range(NUM_CHANNELS):
        if c not in enabled and rng.random() < 0.3:
            electrodes[c] = rng.randrange(NUM_ELECTRODES)
    order = enabled[:]
    rng.shuffle(order)
    order_chan = order + [rng.randrange(32) for _ in range(NUM_CHANNELS - m)]
    position = {c: p for p, c in enumerate(order)}

    div_code = [rng.choice([0, 0, 1, 2, 3]) for _ in range(NUM_CHANNELS)]
    div_phase = [rng.randrange(1 << d) if rng.random() < 0.95 else rng.randrange(8)
                 for d in div_code]
    if kind in ("full_tie", "plain"):
        div_code = [0] * NUM_CHANNELS
        div_phase = [0] * NUM_CHANNELS

    elec_enable = [rng.random() < 0.9 for _ in range(NUM_ELECTRODES)]
    elec_disable = [rng.random() < 0.1 for _ in range(NUM_ELECTRODES)]
    if kind in ("full_tie", "plain"):
        elec_enable = [True] * NUM_ELECTRODES
        elec_disable = [False] * NUM_ELECTRODES

    strategy = 1 if kind in ("full_tie", "nofm") else rng.randrange(2)
    n = m if kind == "full_tie" else rng.randint(1, m)
    if kind == "full_tie":
        env = [rng.choice([0, 40000, 96256])] * NUM_CHANNELS
    else:
        levels = [rng.randrange(1 << 17) for _ in range(4)]
        env = [rng.choice(levels) if rng.random() < 0.5 else rng.randrange(1 << 17)
               for _ in range(NUM_CHANNELS)]
    level = [rng.randrange(256) for _ in range(NUM_CHANNELS)]
    c_level = [255] * NUM_ELECTRODES
    frame = rng.randrange(1 << 32)

    return {
        "m": m, "enabled": enabled, "electrodes": electrodes, "order_chan": order_chan,
        "position": position, "div_code": div_code, "div_phase": div_phase,
        "elec_enable": elec_enable, "elec_disable": elec_disable, "strategy": strategy,
        "n": n, "env": env, "level": level, "c_level": c_level, "frame": frame,
    }


def expected_list(p):
    """Pulse list as (slot, chan, electrode, level), as the specification defines it."""
    def candidate(c):
        e = p["electrodes"][c]
        mask = (1 << p["div_code"][c]) - 1
        return (c in p["enabled"] and p["elec_enable"][e] and not p["elec_disable"][e]
                and (p["frame"] & mask) == p["div_phase"][c])

    candidates = [c for c in range(NUM_CHANNELS) if candidate(c)]
    pulses = []
    if p["strategy"] == 0:
        for position in range(p["m"]):
            c = p["order_chan"][position]
            if c in candidates:
                pulses.append((position, c))
    else:
        ranked = sorted(candidates, key=lambda c: (-p["env"][c], p["electrodes"][c], c))
        chosen = ranked[:p["n"]]
        chosen.sort(key=lambda c: p["position"][c])
        pulses = [(slot, c) for slot, c in enumerate(chosen)]
    return [(slot, c, p["electrodes"][c], p["level"][c]) for slot, c in pulses]


def map_image(p):
    img = [0] * MAP_WORDS
    img[W_CFG] = p["strategy"] | (p["n"] << 1) | (24 << 6)
    for c in range(NUM_CHANNELS):
        enable = 1 if c in p["enabled"] else 0
        order = p["position"].get(c, 0)
        img[W_CHAN + c] = (p["electrodes"][c] | (enable << 5) | (p["div_code"][c] << 6) |
                           (p["div_phase"][c] << 8) | (order << 11))
    for e in range(NUM_ELECTRODES):
        img[W_ELEC_A + e] = (p["c_level"][e] << 8) | (2000 << 16)
        img[W_ELEC_B + e] = 0xFFFFFF | (int(p["elec_enable"][e]) << 24)
    return img


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    kinds = ["plain", "full_tie", "nofm", "mixed", "mixed"]
    passes = [random_pass(rng, kinds[i % len(kinds)]) for i in range(NUM_PASSES)]
    total = 0
    with open(out / "maps.hex", "w") as fmap, open(out / "passes.hex", "w") as fpass, \
            open(out / "lists.hex", "w") as flist:
        for p in passes:
            for word in map_image(p):
                fmap.write(f"{word:08x}\n")
            disable = sum(1 << e for e in range(NUM_ELECTRODES) if p["elec_disable"][e])
            fpass.write(f"{p['m']:08x} {disable:08x} {p['frame']:08x}\n")
            fpass.write(" ".join(f"{c:08x}" for c in p["order_chan"]) + "\n")
            for c in range(NUM_CHANNELS):
                fpass.write(f"{p['env'][c]:08x} {p['electrodes'][c]:08x} {p['level'][c]:08x}\n")
            pulses = expected_list(p)
            total += len(pulses)
            flist.write(f"{len(pulses):08x}\n")
            for slot, c, e, level in pulses + [(0, 0, 0, 0)] * (NUM_CHANNELS - len(pulses)):
                flist.write(f"{slot:08x} {c:08x} {e:08x} {level:08x}\n")
    with open(out / "counts.hex", "w") as f:
        f.write(f"{NUM_PASSES:08x}\n")
    ties = sum(1 for p in passes if p["strategy"] == 1 and p["n"] == p["m"]
               and len(set(p["env"])) == 1)
    print(f"{NUM_PASSES} passes, {total} pulses, {ties} n = m passes with all envelopes tied")


if __name__ == "__main__":
    main()
