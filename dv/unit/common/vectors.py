#!/usr/bin/env python3
"""Expected values for the common library tests, from zlib, binascii and reedsolo."""
import argparse
import binascii
import pathlib
import random
import sys
import zlib

import reedsolo

KEEP_PATTERNS = [(1 << count) - 1 for count in range(9)]


def peasant_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        a <<= 1
        if a & 0x100:
            a ^= 0x11D
        b >>= 1
    return product


def write_gf(out):
    reedsolo.init_tables(prim=0x11D, generator=2, c_exp=8)
    with open(out / "gf_mul.hex", "w") as handle:
        for a in range(256):
            for b in range(256):
                expected = reedsolo.gf_mul(a, b)
                if expected != peasant_mul(a, b):
                    raise SystemExit(f"reference disagreement at {a:02x}*{b:02x}")
                handle.write(f"{expected:02x}\n")
    with open(out / "gf_inv.hex", "w") as handle:
        handle.write("00\n")
        for a in range(1, 256):
            inverse = reedsolo.gf_inverse(a)
            if peasant_mul(a, inverse) != 1:
                raise SystemExit(f"bad inverse of {a:02x}")
            handle.write(f"{inverse:02x}\n")
    with open(out / "gf_pow.hex", "w") as handle:
        for exponent in range(256):
            handle.write(f"{reedsolo.gf_pow(2, exponent % 255):02x}\n")
    with open(out / "gf_log.hex", "w") as handle:
        handle.write("00\n")
        for a in range(1, 256):
            handle.write(f"{reedsolo.gf_log[a]:02x}\n")


def crc32_running(prefix):
    return zlib.crc32(prefix) ^ 0xFFFFFFFF


def write_crc(out, seed):
    rng = random.Random(seed)
    frames = [b"123456789", b""]
    for _ in range(3000):
        length = rng.choice([rng.randint(0, 16), rng.randint(0, 300), rng.randint(1400, 1536)])
        frames.append(bytes(rng.getrandbits(8) for _ in range(length)))
    beats = 0
    with open(out / "crc32.txt", "w") as handle:
        for frame in frames:
            # start flag, keep, data, running register after the beat, zlib value of the prefix
            position = 0
            first = 1
            while True:
                remaining = len(frame) - position
                if remaining == 0 and not first and rng.random() < 0.7:
                    break
                keep_count = min(remaining, rng.choice([8, 8, 8, rng.randint(0, 8)]))
                chunk = frame[position:position + keep_count]
                filler = bytes(rng.getrandbits(8) for _ in range(8 - keep_count))
                word = int.from_bytes(chunk + filler, "little")
                position += keep_count
                prefix = frame[:position]
                handle.write(
                    f"{first:x} {KEEP_PATTERNS[keep_count]:02x} {word:016x} "
                    f"{crc32_running(prefix):08x} {zlib.crc32(prefix):08x}\n"
                )
                beats += 1
                first = 0
                if position == len(frame) and rng.random() < 0.8:
                    break
    with open(out / "crc16.txt", "w") as handle:
        # state in, byte, state out
        for crc_in in [0xFFFF, 0x0000, 0x8000, 0x0001]:
            for data in range(256):
                handle.write(f"{crc_in:04x} {data:02x} {binascii.crc_hqx(bytes([data]), crc_in):04x}\n")
        for _ in range(200000):
            crc_in = rng.getrandbits(16)
            data = rng.getrandbits(8)
            handle.write(f"{crc_in:04x} {data:02x} {binascii.crc_hqx(bytes([data]), crc_in):04x}\n")
        state = 0xFFFF
        for data in b"123456789":
            new_state = binascii.crc_hqx(bytes([data]), state)
            handle.write(f"{state:04x} {data:02x} {new_state:04x}\n")
            state = new_state
        if state != 0x29B1:
            raise SystemExit("CRC-16/CCITT-FALSE check value mismatch")
    return beats


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=["gf", "crc"])
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=20240611)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    if args.kind == "gf":
        write_gf(out)
    else:
        write_crc(out, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
