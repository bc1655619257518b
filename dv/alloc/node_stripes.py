#!/usr/bin/env python3
"""Check bytes of every free-list node stripe the allocator test wrote, against reedsolo."""
import sys

import reedsolo

STRIPE_BYTES = 80
CODEC = reedsolo.RSCodec(16)


def main(path):
    count = 0
    bad = 0
    with open(path, encoding="ascii") as handle:
        for text in handle:
            sub, addr, value = text.split()
            stripe = int(value, 16).to_bytes(STRIPE_BYTES, "little")
            count += 1
            if stripe[64:] != bytes(CODEC.encode(stripe[:64]))[64:]:
                bad += 1
                if bad <= 5:
                    print(f"alloc: check bytes of node {sub}:{addr} differ from reedsolo")
    print(f"alloc: {count} node stripes checked against reedsolo, {bad} wrong")
    if count == 0 or bad:
        print("alloc: FAIL node check bytes")
        return 1
    print("alloc: PASS node check bytes")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: node_stripes.py WRITES")
    sys.exit(main(sys.argv[1]))
