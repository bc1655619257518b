#!/usr/bin/env python3
"""Page plan for the compression-cluster testbench: which pages each lane
streams in which phase, their poisoned lines and the pages refused a slab."""
import argparse
import os

PAGE_BYTES = 4096
LINE_BYTES = 64
LINES = 64

# phase, lane, host page, corpus index, refused, poisoned lines
PHASE_RESET = 0
PHASE_RANDOM = 1
PHASE_RATE = 2
PHASE_DEFLATE = 3

PLAN = [
    # Cut short by the reset in the middle of the stream
    (PHASE_RESET, 0, 100, 0, 0, ()),
    (PHASE_RESET, 1, 101, 6, 0, ()),
    (PHASE_RESET, 0, 102, 11, 0, ()),
    # Random gaps, backpressure and late write completions
    (PHASE_RANDOM, 0, 200, 0, 0, ()),
    (PHASE_RANDOM, 0, 201, 11, 0, ()),
    (PHASE_RANDOM, 0, 202, 32, 0, ()),
    (PHASE_RANDOM, 0, 203, 33, 0, ()),
    (PHASE_RANDOM, 0, 204, 14, 1, ()),
    (PHASE_RANDOM, 0, 205, 40, 0, ()),
    (PHASE_RANDOM, 0, 206, 36, 0, ()),
    (PHASE_RANDOM, 1, 210, 6, 0, ()),
    (PHASE_RANDOM, 1, 211, 3, 0, (3, 40, 63)),
    (PHASE_RANDOM, 1, 212, 19, 1, ()),
    (PHASE_RANDOM, 1, 213, 26, 0, ()),
    (PHASE_RANDOM, 1, 214, 44, 0, ()),
    (PHASE_RANDOM, 1, 215, 32, 0, (5,)),
    (PHASE_RANDOM, 1, 216, 22, 0, (0,)),
]

# Back to back without backpressure, for the rate
RATE_CORPUS = (
    (1, 7, 12, 16, 28, 41, 34, 45, 4, 9, 15, 23, 30, 37, 43, 46),
    (2, 8, 13, 17, 29, 42, 20, 47, 5, 10, 18, 24, 31, 38, 39, 21),
)
PLAN += [(PHASE_RATE, lane, 300 + 100 * lane + k, index, 0, ())
         for lane, indices in enumerate(RATE_CORPUS) for k, index in enumerate(indices)]

# Deflate allowed, with random gaps and backpressure
DEFLATE_CORPUS = (
    (0, 7, 11, 16, 28, 33, 41, 45),
    (3, 6, 12, 19, 26, 32, 40, 44),
)
PLAN += [(PHASE_DEFLATE, lane, 500 + 100 * lane + k, index, int(k == 4 and lane == 1),
          (9,) if (k == 6 and lane == 0) else ())
         for lane, indices in enumerate(DEFLATE_CORPUS) for k, index in enumerate(indices)]


def load_corpus(path):
    with open(path, "rb") as handle:
        data = handle.read()
    return [data[i:i + PAGE_BYTES] for i in range(0, len(data), PAGE_BYTES)]


def plan_pages(corpus):
    """Plan entries with their page bytes and poison masks."""
    entries = []
    for phase, lane, page, index, refused, poisoned in PLAN:
        mask = 0
        for line in poisoned:
            mask |= 1 << line
        entries.append({
            "phase": phase,
            "lane": lane,
            "page": page,
            "frame": page % 256,
            "corpus": index,
            "refused": refused,
            "mask": mask,
            "data": corpus[index],
        })
    return entries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--corpus", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    entries = plan_pages(load_corpus(args.corpus))
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "plan.txt"), "w") as handle:
        for entry in entries:
            handle.write("%d %d %d %d %d %016x\n" % (entry["phase"], entry["lane"], entry["page"],
                                                    entry["frame"], entry["refused"],
                                                    entry["mask"]))
    with open(os.path.join(args.out, "lines.hex"), "w") as handle:
        for entry in entries:
            for line in range(LINES):
                chunk = entry["data"][line * LINE_BYTES:(line + 1) * LINE_BYTES]
                handle.write(chunk[::-1].hex() + "\n")
    with open(os.path.join(args.out, "plan.vh"), "w") as handle:
        handle.write("`define COMPRESS_ENTRIES %d\n" % len(entries))


if __name__ == "__main__":
    main()
