#!/usr/bin/env python3
"""Write the rga_lzc test pages: the shared corpus plus random and adversarial pages."""
import argparse
import random
from pathlib import Path

PAGE_BYTES = 4096
LINE_BYTES = 64
SEED = 4242
CORPUS = Path(__file__).resolve().parents[1] / "corpus" / "pages.bin"


def short_storm(rng):
    """A 4-byte repeat after every one or two literals, to load the shaper."""
    out = bytearray(rng.randbytes(16))
    while len(out) < PAGE_BYTES:
        distance = rng.randint(4, min(40, len(out)))
        for _ in range(4):
            out.append(out[-distance])
        out += rng.randbytes(rng.randint(1, 2))
    return bytes(out[:PAGE_BYTES])


def far_copies(rng):
    """Long copies at distances from 257 to 4000, beyond the near window."""
    out = bytearray(rng.randbytes(1200))
    while len(out) < PAGE_BYTES:
        length = rng.randint(6, 300)
        distance = rng.randint(257, min(4000, len(out)))
        start = len(out) - distance
        for index in range(length):
            out.append(out[start + index])
        out += rng.randbytes(rng.randint(0, 12))
    return bytes(out[:PAGE_BYTES])


def block_edges(rng):
    """Repeats placed right at the 1 KB and 4 KB block ends."""
    page = bytearray(rng.randbytes(PAGE_BYTES))
    token = rng.randbytes(24)
    for chunk_end in (1024, 2048, 3072, 4096):
        for back in (30, 24, 18, 13, 12, 11, 6):
            position = chunk_end - back
            page[position : position + 6] = token[:6]
        page[chunk_end - 200 : chunk_end - 176] = token
    return bytes(page[:PAGE_BYTES])


def long_runs():
    """Runs that cross every chunk boundary, split by a few bytes."""
    page = bytearray(b"\xaa" * PAGE_BYTES)
    for position in (700, 1500, 2600, 3900):
        page[position] = 0x55
    return bytes(page)


def two_symbols(rng):
    """Bits packed from a biased coin: short matches everywhere, hash collisions."""
    return bytes(rng.choice((0x00, 0x01)) for _ in range(PAGE_BYTES))


def period_257(rng):
    pattern = rng.randbytes(257)
    return (pattern * 16)[:PAGE_BYTES]


def scattered(rng):
    """4 and 5 byte repeats from random earlier positions in random data."""
    out = bytearray(rng.randbytes(64))
    while len(out) < PAGE_BYTES:
        if rng.random() < 0.5:
            start = rng.randrange(0, len(out) - 5)
            out += out[start : start + rng.randint(4, 5)]
        else:
            out += rng.randbytes(rng.randint(1, 8))
    return bytes(out[:PAGE_BYTES])


def build(rng):
    corpus = CORPUS.read_bytes()
    pages = [corpus[offset : offset + PAGE_BYTES] for offset in range(0, len(corpus), PAGE_BYTES)]
    labels = [f"corpus-{index}" for index in range(len(pages))]
    extra = [
        ("short-storm", short_storm(rng)),
        ("far-copies", far_copies(rng)),
        ("far-copies", far_copies(rng)),
        ("block-edges", block_edges(rng)),
        ("long-runs", long_runs()),
        ("two-symbols", two_symbols(rng)),
        ("period-257", period_257(rng)),
        ("scattered", scattered(rng)),
        ("random", rng.randbytes(PAGE_BYTES)),
        ("zero", bytes(PAGE_BYTES)),
    ]
    for label, page in extra:
        assert len(page) == PAGE_BYTES
        labels.append(label)
        pages.append(page)
    return labels, pages


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    labels, pages = build(random.Random(SEED))
    with open(out / "pages.hex", "w", encoding="ascii") as handle:
        for page in pages:
            for offset in range(0, PAGE_BYTES, LINE_BYTES):
                handle.write(page[offset : offset + LINE_BYTES][::-1].hex() + "\n")
    (out / "pages.bin").write_bytes(b"".join(pages))
    (out / "pages.txt").write_text("".join(f"{label}\n" for label in labels))
    print(len(pages))


if __name__ == "__main__":
    main()
