#!/usr/bin/env python3
"""Histogram sets for the code construction test, with the token streams they
come from, so the checker can write and decode every stream."""
import argparse
import json
import os
import random

from deflate_model import DIST_SYMBOLS, LITLEN_SYMBOLS, block_counts
from enc_model import CHUNK_BYTES, LITERAL, MATCH, PAGE_BYTES, tokenize_page

HIST_WORDS = 79
SET_ORDER = [1, 2, 3, 4, 0]


def deflate_tokens(page, tokens, start):
    """(byte) and (length, distance) tokens from one encoder token stream."""
    out = []
    pos = 0
    while pos < len(tokens):
        kind, length, distance = tokens[pos]
        if kind == MATCH:
            out.append((length, distance))
            pos += length
        else:
            assert kind == LITERAL
            out.append(page[start + pos])
            pos += 1
    return out


def page_sets(page, style):
    """The five sets of a page in the order the compressor closes them."""
    stream_4k, stream_1k = tokenize_page(page, style, style)
    blocks = {0: (0, deflate_tokens(page, stream_4k, 0))}
    for chunk in range(4):
        start = chunk * CHUNK_BYTES
        blocks[chunk + 1] = (start, deflate_tokens(page, stream_1k[start:start + CHUNK_BYTES],
                                                   start))
    return [(index, blocks[index]) for index in SET_ORDER]


def make_pages(corpus_path, rng):
    pages = []
    corpus = open(corpus_path, "rb").read()
    for index in range(0, len(corpus) // PAGE_BYTES, 4):
        pages.append(("corpus-%d" % index, corpus[index * PAGE_BYTES:(index + 1) * PAGE_BYTES],
                      "greedy"))
    pages.append(("one-byte", bytes([0x41]) * PAGE_BYTES, "greedy"))
    pages.append(("random", bytes(rng.randrange(256) for _ in range(PAGE_BYTES)), "greedy"))
    pages.append(("two-symbols", bytes(rng.choice(b"ab") for _ in range(PAGE_BYTES)), "greedy"))
    pages.append(("literals", bytes(rng.randrange(4) for _ in range(PAGE_BYTES)), "literal"))
    pages.append(("short", bytes(rng.randrange(6) for _ in range(PAGE_BYTES)), "short"))
    skewed = bytes(min(255, int(rng.expovariate(0.02))) for _ in range(PAGE_BYTES))
    pages.append(("skewed", skewed, "literal"))
    return pages


def synthetic_counts(rng, kind):
    """Histograms no token stream here produces, for the fill alone."""
    litlen = [0] * LITLEN_SYMBOLS
    dist = [0] * DIST_SYMBOLS
    if kind == "geometric":
        for bit in range(12):
            litlen[rng.randrange(LITLEN_SYMBOLS)] += 1 << bit
        for bit in range(9):
            dist[rng.randrange(DIST_SYMBOLS)] += 1 << bit
    elif kind == "flat":
        for symbol in range(LITLEN_SYMBOLS):
            litlen[symbol] = rng.randrange(1, 15)
        for symbol in range(DIST_SYMBOLS):
            dist[symbol] = rng.randrange(1, 30)
    elif kind == "single":
        litlen[rng.randrange(LITLEN_SYMBOLS)] = rng.randrange(1, 4000)
        dist[0] = rng.randrange(1, 20)
    elif kind == "last-dist":
        litlen[0] = 3
        litlen[285] = 5
        dist[DIST_SYMBOLS - 1] = 5
    total = sum(litlen)
    if total > 4095:
        scale = total // 4000 + 1
        litlen = [count // scale for count in litlen]
    return litlen, dist


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--corpus", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(11)

    sets = []
    for name, page, style in make_pages(args.corpus, rng):
        for index, (start, tokens) in page_sets(page, style):
            litlen, dist = block_counts(tokens)
            end = start + (PAGE_BYTES if index == 0 else CHUNK_BYTES)
            sets.append({"name": "%s/%d" % (name, index), "set": index, "litlen": litlen,
                         "dist": dist, "tokens": [t if isinstance(t, int) else list(t)
                                                  for t in tokens],
                         "data": page[start:end].hex()})
    kinds = ["geometric", "flat", "single", "last-dist"]
    for number in range(20):
        litlen, dist = synthetic_counts(rng, kinds[number % len(kinds)])
        sets.append({"name": "synthetic-%d" % number, "set": SET_ORDER[len(sets) % 5],
                     "litlen": litlen, "dist": dist, "tokens": None, "data": None})
    while len(sets) % 5:
        sets.append(dict(sets[-1], name=sets[-1]["name"] + "-pad"))
    # The testbench addresses a set by its place in the page, so the set
    # field follows the closing order whatever the source was
    for number, entry in enumerate(sets):
        entry["set"] = SET_ORDER[number % 5]

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "code_sets.hex"), "w") as hexfile:
        for entry in sets:
            counts = entry["litlen"] + entry["dist"]
            counts += [0] * (HIST_WORDS * 4 - len(counts))
            for word in range(HIST_WORDS):
                value = 0
                for slot in range(4):
                    value |= counts[word * 4 + slot] << (13 * slot)
                hexfile.write("%013x\n" % value)
    with open(os.path.join(args.out, "code_totals.hex"), "w") as hexfile:
        for entry in sets:
            hexfile.write("%04x %04x\n" % (sum(entry["litlen"]), sum(entry["dist"])))
    with open(os.path.join(args.out, "code_sets.json"), "w") as jsonfile:
        json.dump(sets, jsonfile)
    with open(os.path.join(args.out, "code_count"), "w") as countfile:
        countfile.write("%d\n" % len(sets))


if __name__ == "__main__":
    main()
