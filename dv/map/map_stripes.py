#!/usr/bin/env python3
"""Initial map-table stripes for the map-cache test, and the check of every stripe it wrote."""
import argparse
import random
import sys

import reedsolo

LINES = 1024
STRIPE_BYTES = 80
CODEC = reedsolo.RSCodec(16)


def encode(message):
    return bytes(CODEC.encode(bytes(message)))[64:]


def random_entry(rng):
    # mode, seg_log2, poison, sub, start stripe, class, four chunk lengths
    mode = rng.randrange(6)
    value = mode
    if mode:
        value |= rng.randrange(3) << 3
        value |= rng.randrange(2) << 5
        value |= rng.randrange(2) << 6
        value |= rng.randrange(1 << 32) << 9
        value |= rng.randrange(1, 66) << 41
        for chunk in range(4):
            value |= rng.randrange(1 << 13) << (48 + 13 * chunk)
    return value.to_bytes(16, "little")


def generate(out_path, seed):
    rng = random.Random(seed)
    with open(out_path, "w", encoding="ascii") as handle:
        for _ in range(LINES):
            message = b"".join(random_entry(rng) for _ in range(4))
            stripe = message + encode(message)
            handle.write(f"{int.from_bytes(stripe, 'little'):0160x}\n")


def check(log_path):
    count = 0
    bad = 0
    with open(log_path, encoding="ascii") as handle:
        for text in handle:
            line, value = text.split()
            stripe = int(value, 16).to_bytes(STRIPE_BYTES, "little")
            count += 1
            if stripe[64:] != encode(stripe[:64]):
                bad += 1
                if bad <= 5:
                    print(f"map: check bytes of line {line} differ from reedsolo")
    print(f"map: {count} written stripes checked against reedsolo, {bad} wrong")
    if count == 0 or bad:
        print("map: FAIL check bytes")
        return 1
    print("map: PASS check bytes")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["gen", "check"])
    parser.add_argument("path")
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    if args.mode == "gen":
        generate(args.path, args.seed)
        return 0
    return check(args.path)


if __name__ == "__main__":
    sys.exit(main())
