#!/usr/bin/env python3
"""Reference CRCs for the lib_crc testbench: a bitwise CRC-16/CCITT-FALSE and zlib's CRC-32."""

import argparse
import random
import zlib
from pathlib import Path


def crc16_bits(bits):
    crc = 0xFFFF
    for bit in bits:
        feedback = ((crc >> 15) & 1) ^ bit
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= 0x1021
    return crc


def bits_of(value, count):
    return [(value >> (count - 1 - i)) & 1 for i in range(count)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out = args.out
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)

    check = b"123456789"
    assert crc16_bits(bits_of(int.from_bytes(check, "big"), 72)) == 0x29B1
    assert zlib.crc32(check) == 0xCBF43926

    # Serial: forward frame (40 bits), back frame (24 bits) and odd lengths
    with open(out / "crc16_serial.txt", "w") as f:
        lengths = [40] * 40 + [24] * 40 + [rng.randint(1, 128) for _ in range(40)] + [1, 128]
        for count in lengths:
            value = rng.getrandbits(count)
            f.write(f"{count} {value:x} {crc16_bits(bits_of(value, count)):x}\n")
        value = int.from_bytes(check, "big")
        f.write(f"72 {value:x} 29b1\n")

    # Bytes, first byte most significant in the hex field
    with open(out / "crc16_bytes.txt", "w") as f:
        messages = [check] + [bytes(rng.getrandbits(8) for _ in range(rng.randint(1, 32)))
                              for _ in range(100)]
        for message in messages:
            value = int.from_bytes(message, "big")
            crc = crc16_bits(bits_of(value, 8 * len(message)))
            f.write(f"{len(message)} {value:x} {crc:x}\n")

    # Words, word 0 in the least significant bits of the hex field
    with open(out / "crc32_words.txt", "w") as f:
        messages = [[rng.getrandbits(32) for _ in range(127)] for _ in range(5)]
        messages += [[rng.getrandbits(32) for _ in range(rng.randint(1, 8))] for _ in range(60)]
        messages += [[0], [0xFFFFFFFF, 0]]
        for words in messages:
            count = len(words)
            data = b"".join(w.to_bytes(4, "little") for w in words)
            value = sum(w << (32 * i) for i, w in enumerate(words))
            f.write(f"{count} {value:x} {zlib.crc32(data):x}\n")


if __name__ == "__main__":
    main()
