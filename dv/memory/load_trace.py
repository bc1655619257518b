#!/usr/bin/env python3
"""Per-read cycle accounting from a traced top-level run (+LOAD_TRACE)."""

import argparse
import re
import sys

HOST_READ = 0
BOUNDS = {1: 72, 2: 168, 3: 72}
MODE_NAMES = {1: "raw", 2: "LZ4-4K", 3: "LZ4-1K", 4: "Deflate-4K", 5: "Deflate-1K"}

# Stages in the order a read passes them, each measured from the one before
STAGES = [
    ("front", "arrival", "accept"),
    ("dispatch", "accept", "chan"),
    ("chan queue", "chan", "expand"),
    ("fetch", "expand", "stripe"),
    ("integrity", "stripe", "beat"),
    ("decode", "beat", "line"),
]

LINE = re.compile(r"^trace (\d+) (\w+) (.*)$")


def fields(text):
    words = text.split()
    return {words[i]: int(words[i + 1]) for i in range(0, len(words) - 1, 2)}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log")
    parser.add_argument("--latency", type=int, default=40, help="L of the DRAM model")
    parser.add_argument("--after", type=int, default=0, help="ignore reads accepted earlier")
    args = parser.parse_args()

    reads = []
    assigns = []
    by_ticket = {}
    by_tag = {}
    hazard = {}
    write_over_read = 0
    with open(args.log) as log:
        for text in log:
            match = LINE.match(text)
            if not match:
                continue
            cycle, event, rest = int(match.group(1)), match.group(2), fields(match.group(3))
            if event == "accept":
                if rest["kind"] != HOST_READ:
                    by_ticket.pop(rest["ticket"], None)
                    continue
                read = {
                    "mode": rest["mode"],
                    "accept": cycle,
                    "arrival": cycle - rest["age"],
                    "hazard": hazard.pop(rest["tag"], 0),
                }
                by_ticket[rest["ticket"]] = read
                by_tag[rest["tag"]] = read
                reads.append(read)
            elif event == "hazard_wait":
                hazard[rest["tag"]] = hazard.get(rest["tag"], 0) + 1
            elif event == "write_over_read":
                write_over_read += 1
            elif event == "assign":
                assigns.append(cycle)
                read = by_ticket.get(rest["ticket"])
                if read is not None and event not in read:
                    read[event] = cycle
            elif event == "line":
                read = by_tag.pop(rest["tag"], None)
                if read is not None:
                    read["line"] = cycle
            elif "ticket" in rest:
                read = by_ticket.get(rest["ticket"])
                if read is not None and event not in read:
                    read[event] = cycle

    done = [r for r in reads if "line" in r and r["accept"] >= args.after]
    if not done:
        print("load_trace: no finished host reads in the log", file=sys.stderr)
        return 1
    for read in done:
        # Raw reads have no decoder beat of their own, so their line closes the fetch
        read.setdefault("beat", read.get("stripe", read["line"]))
        for key in ("chan", "expand", "stripe"):
            read.setdefault(key, read["beat"])
        read["total"] = read["line"] - read["arrival"]

    print(f"{len(done)} host reads, {write_over_read} cycles of writes granted over a waiting read")
    print(f"{'mode':12}{'reads':>7}{'late':>6}{'worst':>7}{'bound':>7}", end="")
    for name, _, _ in STAGES:
        print(f"{name:>12}", end="")
    print("   (mean cycles per stage over late reads, then over all)")
    for mode in sorted({r["mode"] for r in done}):
        group = [r for r in done if r["mode"] == mode]
        bound = 4 * (args.latency + BOUNDS.get(mode, 72))
        late = [r for r in group if r["total"] > bound]
        worst = max(r["total"] for r in group)
        for label, subset in (("late", late), ("all", group)):
            if not subset:
                continue
            head = (f"{MODE_NAMES.get(mode, mode):12}{len(group):7}{len(late):6}{worst:7}{bound:7}"
                    if label == "late" or not late else " " * 39)
            print(head, end="")
            for _, start, end in STAGES:
                mean = sum(r[end] - r[start] for r in subset) / len(subset)
                print(f"{mean:12.1f}", end="")
            print(f"   {label}")
    slowest = max(done, key=lambda r: r["total"])
    print("slowest read:", " ".join(f"{name} {slowest[end] - slowest[start]}"
                                    for name, start, end in STAGES),
          f"hazard wait {slowest['hazard']}", f"total {slowest['total']}")
    print(f"host reads held at the hazard table: {sum(1 for r in done if r['hazard'])}, "
          f"longest {max(r['hazard'] for r in done)} cycles")
    # A read that waited behind another job on its decoder starts decoding
    # well after its first stripe reached integrity
    queued = [r for r in done if "decode" in r and "stripe" in r and r["decode"] > r["stripe"]]
    if queued:
        waits = sorted(r["decode"] - r["stripe"] for r in queued)
        print(f"reads that waited for their decoder after their first stripe: {len(queued)}, "
              f"median {waits[len(waits) // 2]}, longest {waits[-1]} cycles")
    # Assignments three cycles apart are where the pool's rate may have limited
    gaps = sorted(b - a for a, b in zip(assigns, assigns[1:]))
    if gaps:
        print(f"LZ4 assignments: {len(assigns)}, at most 3 cycles after the one before: "
              f"{sum(1 for g in gaps if g <= 3)}, median gap {gaps[len(gaps) // 2]} cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
