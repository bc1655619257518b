#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the tree and run its test.

A mutant is killed when its test fails, including by the testbench's cycle
watchdog. A build error or a wall-clock time-out is never a kill.
"""
import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
TIMEOUT_SECONDS = 900


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split("\n")
    for name in files:
        source = ROOT / name
        if name and source.is_file():
            target = destination / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)


def run_one(row):
    work = ROOT / "build/mutants" / row[0]
    try:
        return judge_one(row, work)
    finally:
        # Each copy holds a whole build, so it goes as soon as it is judged
        shutil.rmtree(work, ignore_errors=True)


def judge_one(row, work):
    ident, unit, kind, path, line, old, new, test = row
    copy_tree(work)
    source = work / path
    if not source.exists():
        return ident, "line-gone", "file missing"
    text = source.read_text().split("\n")
    number = int(line) - 1
    if number >= len(text) or text[number].strip() != old:
        return ident, "line-gone", "line changed"
    indent = text[number][:len(text[number]) - len(text[number].lstrip())]
    text[number] = indent + new
    source.write_text("\n".join(text))
    build = test.replace("test-", "build-", 1)
    env = {"BUILD_DIR": "build", "JOBS": "2"}
    make = ["make", "--no-print-directory"] + [f"{k}={v}" for k, v in env.items()]
    try:
        built = subprocess.run(make + [build], cwd=work, capture_output=True, text=True,
                               timeout=TIMEOUT_SECONDS)
        if built.returncode != 0:
            return ident, "no-build", built.stdout[-400:] + built.stderr[-400:]
        tested = subprocess.run(make + [test], cwd=work, capture_output=True, text=True,
                                timeout=TIMEOUT_SECONDS)
    except subprocess.TimeoutExpired:
        return ident, "timeout", f"over {TIMEOUT_SECONDS} s"
    return ident, ("killed" if tested.returncode != 0 else "survived"), ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if not TABLE.exists():
        sys.exit("mutants: no table")
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()
            if line and not line.startswith("#") and not line.startswith("id\t")]
    if args.ids:
        rows = [row for row in rows if row[0] in args.ids]
    if not rows:
        sys.exit("mutants: no rows to run")
    waived = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line and not line.startswith("#"):
                ident, _, reason = line.partition("\t")
                waived[ident] = reason
    if len(waived) > 2:
        sys.exit("mutants: more than two waivers")

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, status, detail in pool.map(run_one, rows):
            results[ident] = status
            print(f"{ident}\t{status}\t{detail.strip().splitlines()[-1] if detail.strip() else ''}",
                  flush=True)
    bad = [i for i, s in results.items() if s != "killed" and not (s == "survived" and i in waived)]
    killed = sum(1 for s in results.values() if s == "killed")
    print(f"{killed} passed, {len(bad)} failed")
    for ident in bad:
        print(f"mutant {ident}: {results[ident]}")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
