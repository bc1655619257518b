#!/usr/bin/env python3
"""One table for a synthesis run: every block, the glue above them, and the totals."""
import json
import os
import re
import sys

LINE = re.compile(
    r"(?P<module>\S+)\s+cells\s+(?P<cells>\d+)\s+area\s+(?P<area>[-\d.]+) um2\s+wns\s+(?P<wns>[-\d.]+) ps\s+"
    r"tns\s+(?P<tns>[-\d.]+) ps\s+levels\s+(?P<levels>\d+)\s+(?P<path>.*)"
)


def read_summary(path):
    if not os.path.exists(path):
        return None
    match = LINE.match(open(path).read().strip())
    return match.groupdict() if match else None


def main():
    out = sys.argv[1]
    plan = json.load(open(os.path.join(out, "plan.json")))
    rows = [(block["name"], block["instances"], os.path.join(out, "blocks", block["name"], "summary.txt"))
            for block in plan["blocks"]]
    if plan["glue"]:
        rows.append((plan["top"] + " (glue)", 1, os.path.join(out, "summary.txt")))

    failed = False
    total_cells = 0
    total_area = 0.0
    worst = None
    print(f"{'module':28} {'count':>5} {'cells':>9} {'area um2':>11} {'wns ps':>8} {'tns ps':>12} {'levels':>6}  worst path")
    for module, count, path in rows:
        result = read_summary(path)
        if result is None:
            print(f"{module:28} {count:5d} FAILED")
            failed = True
            continue
        total_cells += count * int(result["cells"])
        total_area += count * float(result["area"])
        wns = float(result["wns"])
        worst = wns if worst is None else min(worst, wns)
        print(f"{module:28} {count:5d} {int(result['cells']):9d} {float(result['area']):11.1f} {wns:8.1f} "
              f"{float(result['tns']):12.1f} {int(result['levels']):6d}  {result['path']}")
    worst_text = "-" if worst is None else f"{worst:.1f} ps"
    print(f"total {plan['top']}: cells {total_cells}, area {total_area:.1f} um2 without RAMs, worst slack {worst_text}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
