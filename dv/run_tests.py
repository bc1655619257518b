#!/usr/bin/env python3
"""Run make test targets, count results and honour the known-failing list."""
import argparse
import concurrent.futures
import subprocess
import sys
import time


def read_known(path):
    known = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            target, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"run_tests: {path}: entry '{target}' has no reason")
            known[target] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--make", default="make")
    parser.add_argument("--known", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--after", action="append", default=[],
                        help="LATER=EARLIER: LATER reads EARLIER's results, so it runs after it")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()
    known = read_known(args.known)
    if not args.targets:
        sys.exit("run_tests: no test targets registered")
    passed, failed, known_failed, fixed = [], [], [], []

    def run_one(target):
        start = time.time()
        result = subprocess.run(
            args.make.split() + ["--no-print-directory", target],
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            errors="replace",
        )
        return target, result.returncode, result.stdout, time.time() - start

    # A target that reads another one's results runs after it in one group
    after = dict(entry.split("=", 1) for entry in args.after)
    groups = []
    for target in args.targets:
        for group in groups:
            if after.get(target) in group:
                group.append(target)
                break
        else:
            groups.append([target])

    def run_group(group):
        return [run_one(target) for target in group]

    # Each target's output is printed whole when it ends, so parallel runs do not interleave
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for results in pool.map(run_group, groups):
            for target, code, output, seconds in results:
                print(output, end="", flush=True)
                ok = code == 0
                if target in known:
                    (fixed if ok else known_failed).append(target)
                elif ok:
                    passed.append(target)
                else:
                    failed.append(target)
                print(f"== {target}: {'PASS' if ok else 'FAIL'} ({seconds:.0f} s)", flush=True)
    for target in known_failed:
        print(f"known failing: {target}: {known[target]}")
    for target in fixed:
        print(f"listed as known failing but passed: {target}")
    for target in failed:
        print(f"failed: {target}")
    print(f"{len(passed) + len(fixed)} passed, {len(failed)} failed")
    if known_failed:
        print(f"({len(known_failed)} known failing, listed in the known-issues list)")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
