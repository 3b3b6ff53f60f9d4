#!/usr/bin/env python3
"""Draw mutant lines with shuf and give each the first fault from a fixed
operator list that applies to it. Rows are appended to table.tsv; a later
draw never rewrites an earlier row."""
import argparse
import os
import random
import re
import subprocess
import sys

# Fixed operator list, tried in this order from a seeded start
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|hold|grant|req|full|empty|last|eop|sop)\b")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|logic|typedef|"
                  r"assert|a_|\.|end|begin|`)")


def candidates(units):
    rows = []
    for unit in units:
        folder = os.path.join("rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv"):
                continue
            path = os.path.join(folder, name)
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    if SKIP.match(text) or "//" in text:
                        continue
                    if any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                        rows.append((unit, path, number, text.rstrip("\n")))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True, help="comma-separated RTL folders")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="huahine")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    args = parser.parse_args()

    rows = candidates(args.units.split(","))
    control = [r for r in rows if CONTROL.search(r[3])]
    data = [r for r in rows if not CONTROL.search(r[3])]
    # shuf draws from a byte stream made from the seed, so a draw repeats
    source = os.path.join(os.path.dirname(args.table), ".random_source")
    with open(source, "wb") as handle:
        handle.write(random.Random(args.seed).randbytes(1 << 20))
    picks = []
    for group, share in ((control, (args.count + 1) // 2), (data, args.count // 2)):
        listing = "\n".join(str(i) for i in range(len(group))) + "\n"
        drawn = subprocess.run(["shuf", "-n", str(share), f"--random-source={source}"],
                               input=listing, text=True, capture_output=True, check=True).stdout.split()
        picks += [group[int(i)] for i in drawn]
    os.remove(source)

    existing = 0
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = [line.split("\t")[0] for line in handle if line.strip() and not line.startswith("#")]
            existing = max(int(r[1:]) for r in rows) if rows else 0
    rng = random.Random(args.seed)
    with open(args.table, "a") as handle:
        if existing == 0:
            handle.write("# id\tunit\tfile\tline\toperator\told text\tnew text\ttest\n")
        for offset, (unit, path, number, text) in enumerate(picks):
            start = rng.randrange(len(OPERATORS))
            for step in range(len(OPERATORS)):
                name, pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
                if re.search(pattern, text):
                    new = re.sub(pattern, replacement, text, count=1)
                    break
            handle.write(f"M{existing + offset + 1:02d}\t{unit}\t{path}\t{number}\t{name}\t"
                         f"{text.strip()}\t{new.strip()}\t{unit}.*\n")
    print(f"appended {len(picks)} rows to {args.table}")


if __name__ == "__main__":
    sys.exit(main())
