#!/usr/bin/env python3
"""Draw mutant lines for one unit with shuf and append them to mutants.tsv.

Lines are drawn once: rows already in the table are never redrawn, and a
later draw only adds rows. Half of each draw is taken from control lines.
"""
import argparse
import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
HEADER = ("# Deliberate test bugs: each row is one planted RTL fault, applied only to a copy\n"
          "id\tunit\tclass\tfile\tline\told\tnew\ttest\n")

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("<=", "<"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    ("<<", ">>"),
    (">>", "<<"),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case|else)\b|valid|ready|state|enable|grant|stall|full|empty|busy|hold")
# Constant loop bounds are skipped: one pass more only indexes past the array, which
# simulation drops, so such a mutant is equivalent
SKIP = re.compile(r"^\s*(//|import|module|endmodule|parameter|localparam|typedef|input|output|"
                  r"logic|assert|assume|cover|bind|for \(|`)|<= '0;|\$(display|fatal|error)")


def mutate(text):
    """Return the line with the first applicable operator changed, or None."""
    for old, new in OPERATORS:
        if old == "!":
            if re.search(r"!(?!=)", text):
                return re.sub(r"!(?!=)", "", text, count=1)
            continue
        if old in text and not (old == "<=" and re.match(r"^\s*\w[\w\[\]\.:]*\s*<=", text)):
            return text.replace(old, new, 1)
    return None


def candidates(unit):
    lines = []
    for path in sorted(pathlib.Path("rtl", unit).glob("*.sv")):
        if re.search(r"(checker|bind)", path.name):
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if not text.strip() or SKIP.search(text):
                continue
            if mutate(text) is None:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            lines.append(f"{kind}\t{path}\t{number}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("test")
    parser.add_argument("--only", default="", help="draw only from files whose name contains this")
    parser.add_argument("--kind", choices=["control", "data"],
                        help="draw only this kind, to replace a row of that kind")
    parser.add_argument("--test-for", action="append", default=[],
                        help="FILE_SUBSTRING=TEST for files another test covers")
    args = parser.parse_args()
    overrides = [entry.split("=", 1) for entry in args.test_for]

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()
            if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row[3], row[4]) for row in rows}
    next_id = max([int(row[0][1:]) for row in rows] + [0]) + 1

    pool = [line for line in candidates(args.unit) if tuple(line.split("\t")[1:]) not in taken
            and args.only in line.split("\t")[1]]
    shuffled = subprocess.run(
        ["bash", "-c", "shuf --random-source=<(yes riga-imc-mutants)"],
        input="\n".join(pool) + "\n", capture_output=True, text=True, check=True
    ).stdout.split("\n")
    shuffled = [line for line in shuffled if line]

    want = {"control": (args.count + 1) // 2, "data": args.count // 2}
    if args.kind:
        want = {args.kind: args.count}
        shuffled = [line for line in shuffled if line.split("\t")[0] == args.kind]
    picked = []
    for line in shuffled:
        kind = line.split("\t")[0]
        if want.get(kind, 0) > 0:
            want[kind] -= 1
            picked.append(line)
    for line in shuffled:
        if len(picked) >= args.count:
            break
        if line not in picked:
            picked.append(line)

    with TABLE.open("a") as table:
        for line in picked:
            kind, path, number = line.split("\t")
            text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
            new_text = mutate(text)
            test = next((t for part, t in overrides if part in path), args.test)
            table.write(f"M{next_id:02d}\t{args.unit}\t{kind}\t{path}\t{number}\t"
                        f"{text.strip()}\t{new_text.strip()}\t{test}\n")
            next_id += 1
    print(f"draw: {len(picked)} rows added for {args.unit}")


if __name__ == "__main__":
    sys.exit(main())
