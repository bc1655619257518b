#!/usr/bin/env python3
"""Generate the shared page corpus: 48 pages of 4096 bytes in pages.bin."""
import argparse
import random
import struct
from pathlib import Path

PAGE_BYTES = 4096
QUARTER_BYTES = 1024
SEED = 20261220

WORDS = (
    "the of and to in is that for it as with was on be by at this from or an are "
    "which but not have had his they were one all there when can been has more if "
    "will would their what about so out into them then its two time some could these "
    "memory page line read write host device stripe controller latency bandwidth cache "
    "frame buffer segment check error request response order channel window match "
    "value table entry system data block number first other after before through "
    "between under during while where each every many most small large long short"
).split()

IDENTIFIERS = (
    "count index buffer length offset result status value entry node next prev head "
    "tail size flags mask addr base limit ptr ctx state mode level depth width key"
).split()

TYPES = ("int", "unsigned", "uint32_t", "uint64_t", "size_t", "char *", "struct node *")


def fit(data):
    """Cut or zero-extend to one page."""
    data = bytes(data[:PAGE_BYTES])
    return data + bytes(PAGE_BYTES - len(data))


def english(rng, vocabulary_size):
    vocabulary = WORDS[:vocabulary_size]
    out = []
    length = 0
    while length < PAGE_BYTES:
        sentence = [rng.choice(vocabulary) for _ in range(rng.randint(5, 17))]
        sentence[0] = sentence[0].capitalize()
        text = " ".join(sentence) + rng.choice([". ", ". ", ", ", "; ", ".\n\n"])
        out.append(text)
        length += len(text)
    return fit("".join(out).encode())


def source_code(rng):
    out = []
    length = 0
    while length < PAGE_BYTES:
        name = rng.choice(IDENTIFIERS) + "_" + rng.choice(IDENTIFIERS)
        args = ", ".join(
            f"{rng.choice(TYPES)} {rng.choice(IDENTIFIERS)}" for _ in range(rng.randint(1, 3))
        )
        body = [f"static {rng.choice(TYPES)} {name}({args})\n{{\n"]
        for _ in range(rng.randint(2, 7)):
            left = rng.choice(IDENTIFIERS)
            right = rng.choice(IDENTIFIERS)
            pattern = rng.randrange(4)
            if pattern == 0:
                body.append(f"    if ({left} > {right}) {{\n        {left} = {right};\n    }}\n")
            elif pattern == 1:
                body.append(f"    for (i = 0; i < {left}; i++)\n        {right}[i] = 0;\n")
            elif pattern == 2:
                body.append(f"    {left} += {right} & 0x{rng.randrange(1 << 16):x};\n")
            else:
                body.append(f"    return {left}->{right};\n")
        body.append("}\n\n")
        text = "".join(body)
        out.append(text)
        length += len(text)
    return fit("".join(out).encode())


def fixed_width_table(rng):
    out = []
    for row in range(PAGE_BYTES // 64 + 1):
        name = rng.choice(IDENTIFIERS).upper()
        out.append(
            f"{row:06d} {name:<10s} {rng.randrange(100000):>8d} "
            f"{rng.choice(['OK', 'FAIL', 'WAIT']):<5s} {rng.randrange(1 << 24):08x} "
            f"{rng.randrange(1000) / 10:>6.1f}    \n"
        )
    return fit("".join(out).encode())


def csv_records(rng):
    out = ["id,name,region,amount,active\n"]
    row = 0
    while sum(len(line) for line in out) < PAGE_BYTES:
        out.append(
            f"{1000 + row},{rng.choice(IDENTIFIERS)},{rng.choice(['eu', 'us', 'ap'])},"
            f"{rng.randrange(10000)}.{rng.randrange(100):02d},{rng.choice(['true', 'false'])}\n"
        )
        row += 1
    return fit("".join(out).encode())


def json_records(rng):
    out = ["["]
    while sum(len(item) for item in out) < PAGE_BYTES:
        out.append(
            '{"id": %d, "key": "%s", "value": %d, "tags": ["%s", "%s"]},\n'
            % (
                rng.randrange(1 << 20),
                rng.choice(IDENTIFIERS),
                rng.randrange(1 << 16),
                rng.choice(IDENTIFIERS),
                rng.choice(IDENTIFIERS),
            )
        )
    return fit("".join(out).encode())


def pointers(rng, region_bytes, mix_integers):
    base = 0x00007F3A_5C000000 + rng.randrange(1 << 12) * 0x1000
    out = bytearray()
    while len(out) < PAGE_BYTES:
        if mix_integers and rng.random() < 0.3:
            out += struct.pack("<Q", rng.randrange(1 << 12))
        elif rng.random() < 0.1:
            out += bytes(8)
        else:
            out += struct.pack("<Q", base + rng.randrange(region_bytes // 8) * 8)
    return fit(out)


def sparse(rng, count, width):
    page = bytearray(PAGE_BYTES)
    for _ in range(count):
        position = rng.randrange(PAGE_BYTES - width)
        page[position : position + width] = rng.randbytes(width)
    return bytes(page)


def periodic(rng, period):
    pattern = rng.randbytes(period)
    return fit(pattern * (PAGE_BYTES // period + 1))


def short_matches(rng, alphabet, max_distance):
    """Many 4 to 6 byte repeats at short distances between random bytes."""
    out = bytearray(rng.randbytes(8))
    while len(out) < PAGE_BYTES:
        if rng.random() < 0.6:
            length = rng.randint(4, 6)
            distance = rng.randint(1, min(max_distance, len(out)))
            for _ in range(length):
                out.append(out[-distance])
        else:
            for _ in range(rng.randint(1, 3)):
                out.append(rng.randrange(alphabet))
    return fit(out)


def quarters_self_similar(rng):
    """Each 1 KB quarter repeats its own material and shares none with the others."""
    page = bytearray()
    for _ in range(4):
        seed_block = rng.randbytes(rng.randint(48, 160))
        quarter = bytearray()
        while len(quarter) < QUARTER_BYTES:
            start = rng.randrange(len(seed_block) - 16)
            quarter += seed_block[start : start + rng.randint(8, 40)]
            quarter += rng.randbytes(rng.randint(0, 4))
        page += quarter[:QUARTER_BYTES]
    return fit(page)


def quarters_cross_similar(rng, edits):
    """Quarters 1 to 3 are edited copies of quarter 0, which has little inner redundancy."""
    first = bytearray(short_matches(rng, 256, 4000)[:QUARTER_BYTES])
    page = bytearray(first)
    for _ in range(3):
        quarter = bytearray(first)
        for _ in range(edits):
            quarter[rng.randrange(QUARTER_BYTES)] = rng.randrange(256)
        page += quarter
    return fit(page)


def mixed(rng):
    """Text, random and zero regions side by side."""
    page = bytearray()
    while len(page) < PAGE_BYTES:
        kind = rng.randrange(3)
        length = rng.randint(100, 900)
        if kind == 0:
            page += english(rng, 60)[:length]
        elif kind == 1:
            page += rng.randbytes(length)
        else:
            page += bytes(length)
    return fit(page)


def build_pages(rng):
    pages = []

    def add(label, page):
        assert len(page) == PAGE_BYTES
        pages.append((label, page))

    for vocabulary_size in (20, 40, 60, 90, 120, 150):
        add(f"english-{vocabulary_size}", english(rng, vocabulary_size))
    for _ in range(5):
        add("source", source_code(rng))
    for _ in range(3):
        add("table", fixed_width_table(rng))
    for _ in range(2):
        add("csv", csv_records(rng))
    for _ in range(2):
        add("json", json_records(rng))
    for region_bytes, mix_integers in ((256, False), (4096, False), (65536, True), (1 << 20, True)):
        add(f"pointer-{region_bytes}", pointers(rng, region_bytes, mix_integers))
    for count, width in ((4, 8), (16, 4), (40, 8), (8, 64)):
        add(f"sparse-{count}x{width}", sparse(rng, count, width))
    for period in (1, 2, 3, 7, 64, 300):
        add(f"period-{period}", periodic(rng, period))
    add("zero", bytes(PAGE_BYTES))
    for _ in range(3):
        add("random", rng.randbytes(PAGE_BYTES))
    for alphabet, max_distance in ((256, 16), (256, 64), (16, 32), (64, 300)):
        add(f"short-{alphabet}-{max_distance}", short_matches(rng, alphabet, max_distance))
    for _ in range(2):
        add("quarters-self", quarters_self_similar(rng))
    for edits in (4, 40):
        add(f"quarters-cross-{edits}", quarters_cross_similar(rng, edits))
    for _ in range(4):
        add("mixed", mixed(rng))
    return pages


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(Path(__file__).resolve().parent))
    args = parser.parse_args()
    out = Path(args.out)
    pages = build_pages(random.Random(SEED))
    (out / "pages.bin").write_bytes(b"".join(page for _, page in pages))
    (out / "pages.txt").write_text(
        "".join(f"{index} {label}\n" for index, (label, _) in enumerate(pages))
    )
    (out / "README").write_text(
        f"{len(pages)} pages of {PAGE_BYTES} bytes in pages.bin (labels in pages.txt), "
        "generated by gen_corpus.py; regenerate with: python3 gen_corpus.py\n"
    )


if __name__ == "__main__":
    main()
