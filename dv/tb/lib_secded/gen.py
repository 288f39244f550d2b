#!/usr/bin/env python3
"""Reference SECDED code for the lib_secded testbench."""

import argparse
import random
from pathlib import Path

VECTORS = 200


def check_width(data_width):
    width = 4
    while 2 ** (width - 1) - width < data_width:
        width += 1
    return width


def columns(data_width):
    width = check_width(data_width)
    result = []
    for weight in range(3, width + 1, 2):
        for value in range(2**width):
            if bin(value).count("1") == weight and len(result) < data_width:
                result.append(value)
    return width, result


def encode(data, data_width):
    width, cols = columns(data_width)
    check = 0
    for j in range(data_width):
        if (data >> j) & 1:
            check ^= cols[j]
    return (check << data_width) | data


def decode(code, data_width):
    width, cols = columns(data_width)
    data = code & ((1 << data_width) - 1)
    syndrome = (code >> data_width) ^ (encode(data, data_width) >> data_width)
    if syndrome == 0:
        return data, 0, 0
    if syndrome in cols:
        return data ^ (1 << cols.index(syndrome)), 1, 0
    if bin(syndrome).count("1") == 1:
        return data, 1, 0
    return data, 0, 1


def write_vectors(out, data_width, rng):
    width = check_width(data_width)
    code_width = data_width + width
    words = [0, (1 << data_width) - 1] + [1 << j for j in range(data_width)]
    words += [rng.getrandbits(data_width) for _ in range(VECTORS)]
    with open(out / f"secded{data_width}.txt", "w") as f:
        for data in words:
            code = encode(data, data_width)
            # Self-check of the model before its vectors are used
            assert decode(code, data_width) == (data, 0, 0)
            for position in range(code_width):
                assert decode(code ^ (1 << position), data_width) == (data, 1, 0)
            first, second = rng.sample(range(code_width), 2)
            assert decode(code ^ (1 << first) ^ (1 << second), data_width)[1:] == (0, 1)
            f.write(f"{data:x} {code:x} {first} {second}\n")
    assert encode(0, data_width) == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out = args.out
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    assert check_width(18) == 6 and check_width(32) == 7
    write_vectors(out, 18, rng)
    write_vectors(out, 32, rng)


if __name__ == "__main__":
    main()
