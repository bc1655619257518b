#!/usr/bin/env python3
"""Deflate chunks and their lines for the Deflate pool testbench."""
import argparse
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CORPUS = ROOT / "dv" / "tests" / "cases" / "corpus" / "pages.bin"

CHUNK_BYTES = 1024
STREAM_SLOT = 2048
LINE_BYTES = 64
# Corpus page and quarter of each chunk
CHUNKS = ((6, 0), (16, 1), (40, 2), (44, 3))


def deflate(data):
    # One final dynamic-Huffman block, as the encoder writes
    for strategy in (zlib.Z_DEFAULT_STRATEGY, zlib.Z_FILTERED, zlib.Z_HUFFMAN_ONLY):
        compressor = zlib.compressobj(9, zlib.DEFLATED, -15, 9, strategy)
        stream = compressor.compress(data) + compressor.flush()
        if stream[0] & 0x7 == 0x5:
            return stream
    raise ValueError("no single dynamic block for this chunk")


def write(out_dir):
    out_dir = Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    corpus = CORPUS.read_bytes()
    streams, lengths, lines = [], [], []
    for page, quarter in CHUNKS:
        data = corpus[4096 * page + CHUNK_BYTES * quarter:4096 * page + CHUNK_BYTES * (quarter + 1)]
        stream = deflate(data)
        assert zlib.decompress(stream, -15) == data and len(stream) <= STREAM_SLOT
        streams += list(stream) + [0] * (STREAM_SLOT - len(stream))
        lengths.append(len(stream))
        for line in range(CHUNK_BYTES // LINE_BYTES):
            chunk_line = data[LINE_BYTES * line:LINE_BYTES * (line + 1)]
            lines.append("%0128x" % int.from_bytes(chunk_line, "little"))
    (out_dir / "streams.hex").write_text("".join("%02x\n" % byte for byte in streams))
    (out_dir / "lengths.hex").write_text("".join("%04x\n" % length for length in lengths))
    (out_dir / "lines.hex").write_text("".join(line + "\n" for line in lines))
    print("deflate pool cases: %d chunks, stream bytes %s" % (len(CHUNKS), lengths))


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir")
    write(parser.parse_args().out_dir)
