#!/usr/bin/env python3
"""Expand the encoder test phases into testbench stimulus and expected results."""
import argparse
import json
import os
import random
import sys

import lz4.block

from deflate_model import LITLEN_SYMBOLS, block_counts, stream_bytes
from enc_model import (CHUNK_BYTES, COVERED, LITERAL, MATCH, PAGE_BYTES, choose_mode, page_blocks,
                       slab_class, tokenize_page)

LANE_BITS = 23
LANES = 8
BEATS = 512
TRAFFIC = {"random": 0, "burst": 1, "reset": 2}


def text_page(rng, vocabulary_size=48):
    words = [bytes(rng.randrange(32, 127) for _ in range(rng.randrange(3, 10)))
             for _ in range(vocabulary_size)]
    page = bytearray()
    while len(page) < PAGE_BYTES:
        page += rng.choice(words) + b" "
    return bytes(page[:PAGE_BYTES])


def make_page(kind, seed, corpus):
    rng = random.Random(seed * 7919 + 17)
    style = ("greedy", "greedy")
    if kind == "zero":
        page = bytes(PAGE_BYTES)
    elif kind == "text":
        page = text_page(rng)
    elif kind == "random":
        page = bytes(rng.randrange(256) for _ in range(PAGE_BYTES))
    elif kind == "sparse":
        page = bytearray(PAGE_BYTES)
        for _ in range(rng.randrange(3, 12)):
            page[rng.randrange(PAGE_BYTES)] = rng.randrange(1, 256)
        page = bytes(page)
    elif kind == "single":
        # One byte value: one literal, then matches at distance 1
        page = bytes([rng.randrange(1, 256)]) * PAGE_BYTES
    elif kind == "repeat":
        period = bytes(rng.randrange(256) for _ in range(rng.randrange(1, 9)))
        page = (period * PAGE_BYTES)[:PAGE_BYTES]
    elif kind == "mixed":
        # Compressible and incompressible quarters favour 1 KB granularity
        quarters = [text_page(rng, 8)[:CHUNK_BYTES] if rng.random() < 0.5 else
                    bytes(rng.randrange(256) for _ in range(CHUNK_BYTES)) for _ in range(4)]
        quarters[rng.randrange(4)] = bytes(rng.randrange(256) for _ in range(CHUNK_BYTES))
        page = b"".join(quarters)
    elif kind == "binary":
        page = bytearray()
        while len(page) < PAGE_BYTES:
            page += rng.randrange(0, 1 << rng.choice([8, 16, 24])).to_bytes(4, "little")
        page = bytes(page[:PAGE_BYTES])
    elif kind == "short":
        page = text_page(rng, 24)
        style = ("short", "short")
    elif kind == "literal":
        page = text_page(rng)
        style = ("literal", "literal")
    elif kind == "stripe":
        page = stripe_page(rng, to_raw=False)
    elif kind == "stripe_raw":
        page = stripe_page(rng, to_raw=True)
    elif kind == "longrun":
        # One long literal run, so the 4 KB stream carries many length extension bytes
        noise = rng.randrange(2000, 3600)
        page = bytes(rng.randrange(256) for _ in range(noise)) + text_page(rng)[noise:]
    elif kind == "corpus":
        page = corpus[seed]
    else:
        sys.exit(f"enc_cases: unknown page kind {kind}")
    return page, style


def stripe_page(rng, to_raw):
    """A page whose 4 KB block needs one more stripe once its CRCs are added.

    With to_raw the extra stripe takes the class to 65, so the page must go raw.
    The block grows with the length of a random prefix, so we bisect on that
    length towards a target size and then step through its neighbourhood.
    """
    base = text_page(rng)
    noise_bytes = bytes(rng.randrange(256) for _ in range(PAGE_BYTES))

    def build(noise):
        page = noise_bytes[:noise] + base[noise:]
        stream_4k, stream_1k = tokenize_page(page)
        return page, len(page_blocks(page, stream_4k, stream_1k)[0])

    def fits(size):
        with_crc, without_crc = slab_class(size + 16), slab_class(size)
        return with_crc > without_crc and (with_crc == 65) == to_raw

    target = 4024 if to_raw else 2000 + rng.randrange(1500)
    low, high = 0, PAGE_BYTES
    while high - low > 1:
        middle = (low + high) // 2
        if build(middle)[1] < target:
            low = middle
        else:
            high = middle
    for step in range(200):
        noise = high + (step // 2 if step % 2 == 0 else -(step // 2) - 1)
        if 0 <= noise <= PAGE_BYTES:
            page, size = build(noise)
            if fits(size):
                return page
    sys.exit("enc_cases: no stripe-boundary page found")


def lanes_value(tokens, beat):
    value = 0
    for lane in range(LANES):
        kind, length, dist = tokens[beat * LANES + lane]
        value |= ((kind << 21) | (length << 12) | dist) << (LANE_BITS * lane)
    return value


def beat_value(page, stream_4k, stream_1k, beat):
    data = int.from_bytes(page[beat * LANES:(beat + 1) * LANES], "little")
    value = data
    value = (value << (LANE_BITS * LANES)) | lanes_value(stream_4k, beat)
    value = (value << (LANE_BITS * LANES)) | lanes_value(stream_1k, beat)
    value = (value << 9) | beat
    value = (value << 1) | int(beat == BEATS - 1)
    return value


def deflate_tokens(page, stream, start):
    """Literal bytes and (length, distance) pairs of a lane stream from page offset start."""
    tokens = []
    for index, (kind, length, dist) in enumerate(stream):
        if kind == LITERAL:
            tokens.append(page[start + index])
        elif kind == MATCH:
            tokens.append((length, dist))
    return tokens


def histogram_words(tokens):
    """The compressor's histogram set of a token list: 79 words of four 13-bit counts,
    and the literal/length and distance totals, end-of-block not counted."""
    litlen, dist = block_counts(tokens)
    counts = litlen + dist
    words = []
    for word in range(len(counts) // 4):
        value = 0
        for lane in range(4):
            value |= counts[4 * word + lane] << (13 * lane)
        words.append(f"{value:013x}")
    totals = (sum(litlen) << 13) | sum(dist)
    assert len(counts) == LITLEN_SYMBOLS + 30 and len(words) == 79
    return words, f"{totals:07x}"


def check_stream(page, stream, start, end):
    """Tokenizer self-check: legal LZ4 block tokens for data[start:end]."""
    pos = start
    while pos < end:
        kind, length, dist = stream[pos - start]
        assert kind != COVERED
        if kind == MATCH:
            assert 4 <= length <= 258 and 1 <= dist <= pos - start and dist <= 4095
            assert pos + 12 <= end and pos + length + 5 <= end
            assert page[pos - dist:pos - dist + length] == page[pos:pos + length] or dist < length
            pos += length
        else:
            pos += 1


def select_vectors(rng, count):
    """Random size and threshold sets for the stand-alone stage 2 check, Deflate included."""
    lines = []
    for _ in range(count):
        size_4k = rng.randrange(1, 4200)
        sizes_1k = [rng.randrange(1, 1100) for _ in range(4)]
        if rng.random() < 0.25:
            # Around the raw boundary (class 64 to 65)
            size_4k = rng.randrange(3950, 4114)
            sizes_1k = [rng.randrange(960, 1030) for _ in range(4)]
        z_4k = rng.randrange(1, 4200)
        z_1k = [rng.randrange(1, 1100) for _ in range(4)]
        if rng.random() < 0.5:
            z_4k = max(1, size_4k - rng.randrange(0, 1200))
            z_1k = [max(1, s - rng.randrange(0, 300)) for s in sizes_1k]
        deflate_valid = rng.random() < 0.8
        exact = rng.random() < 0.25
        if exact:
            # Both thresholds met with equality: S1 * 256 == mu_blk * S4 and L == Z at 1.0
            scale = rng.randrange(1, 16)
            size_4k = 256 * scale
            mu_blk = rng.randrange(0x40, 4100 // scale)
            total = mu_blk * scale
            sizes_1k = [total // 4 + (1 if c < total % 4 else 0) for c in range(4)]
            z_4k, z_1k = size_4k, list(sizes_1k)
        csr = {
            "mu_blk": rng.choice([0x0140, 0x0100, 0x0200, 0x00c0, rng.randrange(1 << 16)]),
            "mu_huff": rng.choice([0x0100, 0x0180, 0x0040, rng.randrange(1 << 16)]),
            "phi": rng.choice([0x0040, 0x0080, 0x00ff, 0x0100, rng.randrange(1 << 16)]),
            "seg_log2": rng.randrange(3),
            "deflate_enable": int(rng.random() < 0.8),
        }
        if exact:
            csr.update({"mu_blk": mu_blk, "mu_huff": 0x0100, "phi": 0x0100})
        mode, seg_log2, klass, lengths = choose_mode(
            False, size_4k, sizes_1k, csr, (z_4k, z_1k) if deflate_valid else None)
        stimulus = 0
        # Packed arrays put element 3 in the top bits
        for field, width in ([(size_4k, 13)] + [(s, 13) for s in sizes_1k[::-1]] +
                             [(z_4k, 13)] + [(z, 13) for z in z_1k[::-1]] +
                             [(int(deflate_valid), 1), (csr["mu_blk"], 16), (csr["mu_huff"], 16),
                              (csr["phi"], 16), (csr["seg_log2"], 2),
                              (csr["deflate_enable"], 1)]):
            stimulus = (stimulus << width) | field
        expected = mode
        for field, width in [(seg_log2, 2), (klass, 7)] + [(n, 13) for n in lengths[::-1]]:
            expected = (expected << width) | field
        lines.append(f"{stimulus:046x}{expected:016x}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", required=True)
    parser.add_argument("--corpus", default="dv/tests/cases/corpus/pages.bin")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=20261220)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)

    corpus = []
    if os.path.exists(args.corpus):
        blob = open(args.corpus, "rb").read()
        corpus = [blob[i:i + PAGE_BYTES] for i in range(0, len(blob) - PAGE_BYTES + 1, PAGE_BYTES)]
    print(f"enc_cases: {len(corpus)} corpus pages from {args.corpus}")

    phases, pages, beats, hist_words, hist_totals = [], [], [], [], []
    page_number = 0x100
    for line in open(args.cases, encoding="utf-8"):
        line = line.split("#")[0].split()
        if not line:
            continue
        name, mu_blk, mu_huff, phi, seg_log2, deflate_enable, traffic = line[:7]
        recipes = line[7:]
        if recipes == ["corpus:16"]:
            recipes = [f"corpus:{i}" for i in range(min(16, len(corpus)))]
            if not recipes:
                # No shared corpus yet: fall back to generated pages of every kind
                recipes = [f"{kind}:{200 + i}" for i, kind in enumerate(
                    ["text", "mixed", "binary", "sparse", "repeat", "random", "text", "binary"])]
        traffic_kind, _, reset_after = traffic.partition(":")
        csr = {"mu_huff": int(mu_huff, 16), "phi": int(phi, 16), "seg_log2": int(seg_log2),
               "deflate_enable": int(deflate_enable)}
        first = len(pages)
        for recipe in recipes:
            withdraw = recipe.endswith("!")
            poisoned = recipe.rstrip("!").endswith("+p")
            kind, _, seed = recipe.rstrip("!").removesuffix("+p").partition(":")
            page, style = make_page(kind, int(seed or 0), corpus)
            stream_4k, stream_1k = tokenize_page(page, *style)
            check_stream(page, stream_4k, 0, PAGE_BYTES)
            for c in range(4):
                check_stream(page, stream_1k[c * CHUNK_BYTES:(c + 1) * CHUNK_BYTES],
                             c * CHUNK_BYTES, (c + 1) * CHUNK_BYTES)
            block_4k, blocks_1k = page_blocks(page, stream_4k, stream_1k)
            assert lz4.block.decompress(block_4k, uncompressed_size=PAGE_BYTES) == page
            for c in range(4):
                assert lz4.block.decompress(blocks_1k[c], uncompressed_size=CHUNK_BYTES) == \
                    page[c * CHUNK_BYTES:(c + 1) * CHUNK_BYTES]
            # Histogram sets in the compressor's numbering: set 0 is the 4 KB stream
            token_sets = [deflate_tokens(page, stream_4k, 0)] + [
                deflate_tokens(page, stream_1k[c * CHUNK_BYTES:(c + 1) * CHUNK_BYTES],
                               c * CHUNK_BYTES) for c in range(4)]
            for tokens in token_sets:
                words, totals = histogram_words(tokens)
                hist_words.extend(words)
                hist_totals.append(totals)
            deflate_streams = [stream_bytes(tokens) for tokens in token_sets]
            deflate_sizes = [len(stream) for stream in deflate_streams]
            poison = 0
            if poisoned:
                poison = rng.choice([1 << rng.randrange(64), (1 << 64) - 1,
                                     rng.randrange(1, 1 << 64)])
            pages.append({"page": page_number, "frame": rng.randrange(256), "phase": len(phases),
                          "poison": poison,
                          "kind": recipe, "withdraw": withdraw, "zero": not any(page),
                          "data": page.hex(), "block_4k": block_4k.hex(),
                          "blocks_1k": [b.hex() for b in blocks_1k],
                          "deflate_4k": deflate_sizes[0], "deflate_1k": deflate_sizes[1:],
                          "stream_4k": deflate_streams[0].hex(),
                          "streams_1k": [stream.hex() for stream in deflate_streams[1:]]})
            for beat in range(BEATS):
                beats.append(f"{beat_value(page, stream_4k, stream_1k, beat):0111x}")
            page_number += 1
        if mu_blk.startswith("near"):
            # Exact threshold of the phase's first page, or one step above it
            first_page = pages[first]
            size_4k = len(first_page["block_4k"]) // 2
            sum_1k = sum(len(b) // 2 for b in first_page["blocks_1k"])
            csr["mu_blk"] = sum_1k * 256 // size_4k + int(mu_blk[-1])
            assert csr["mu_blk"] < (1 << 16)
        else:
            csr["mu_blk"] = int(mu_blk, 16)
        for page in pages[first:]:
            sizes_1k = [len(b) // 2 for b in page["blocks_1k"]]
            mode, seg, klass, lengths = choose_mode(page["zero"], len(page["block_4k"]) // 2,
                                                    sizes_1k, csr,
                                                    (page["deflate_4k"], page["deflate_1k"]))
            if page["poison"]:
                # Poisoned lines skip the rule: raw, one segment per chunk
                mode, seg, klass, lengths = 1, 0, 65, [CHUNK_BYTES] * 4
            page.update({"mode": mode, "seg_log2": seg, "class": klass, "chunk_len": lengths})
        phases.append({"name": name, "csr": csr, "traffic": traffic_kind,
                       "reset_after": int(reset_after or 0), "first": first,
                       "count": len(pages) - first})

    with open(os.path.join(args.out, "beats.hex"), "w") as handle:
        handle.write("\n".join(beats) + "\n")
    with open(os.path.join(args.out, "hist.hex"), "w") as handle:
        handle.write("\n".join(hist_words) + "\n")
    with open(os.path.join(args.out, "hist_totals.hex"), "w") as handle:
        handle.write("\n".join(hist_totals) + "\n")
    with open(os.path.join(args.out, "pages.hex"), "w") as handle:
        for page in pages:
            value = (page["phase"] << 38) | (int(page["withdraw"]) << 37) | \
                (int(page["zero"]) << 36) | (page["frame"] << 28) | page["page"]
            handle.write(f"{value:012x}\n")
    with open(os.path.join(args.out, "poison.hex"), "w") as handle:
        handle.write("".join(f"{page['poison']:016x}\n" for page in pages))
    with open(os.path.join(args.out, "phases.hex"), "w") as handle:
        for phase in phases:
            csr = phase["csr"]
            value = (csr["mu_blk"] << 85) | (csr["mu_huff"] << 69) | (csr["phi"] << 53) | \
                (csr["seg_log2"] << 51) | (csr["deflate_enable"] << 50) | \
                (TRAFFIC[phase["traffic"]] << 48) | (phase["reset_after"] << 32) | \
                (phase["first"] << 16) | phase["count"]
            handle.write(f"{value:026x}\n")
    with open(os.path.join(args.out, "select.hex"), "w") as handle:
        handle.write("\n".join(select_vectors(rng, 400)) + "\n")
    with open(os.path.join(args.out, "expect.json"), "w") as handle:
        json.dump({"phases": phases, "pages": pages}, handle)
    with open(os.path.join(args.out, "sizes.vh"), "w") as handle:
        handle.write(f"`define ENC_PAGES {len(pages)}\n`define ENC_PHASES {len(phases)}\n"
                     f"`define ENC_SELECT_VECTORS 400\n")
    print(f"enc_cases: {len(phases)} phases, {len(pages)} pages")


if __name__ == "__main__":
    main()
