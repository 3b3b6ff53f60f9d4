#!/usr/bin/env python3
"""Prove a mutant of table.tsv equivalent to the product. The row's fault is
applied to a copy of its file, then ID.eqy compares the two with eqy, or
ID.sby runs a SymbiYosys proof on them (a miter with the mutant renamed, or a
checker bound into the mutant)."""
import argparse
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
import run  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "flow", "mutants_eqy"))
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "table.tsv"))
    args = parser.parse_args()
    rows = {r["id"]: r for r in run.load(args.table)}
    failed = 0
    for ident in args.ids:
        row = rows[ident]
        work = os.path.abspath(os.path.join(args.out, ident))
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)

        # Mutant copy of the one file
        with open(os.path.join(ROOT, row["file"])) as handle:
            lines = handle.readlines()
        number = run.locate(lines, row)
        if number is None:
            print(f"{ident} line gone")
            failed += 1
            continue
        lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
        mutant = os.path.join(work, "mutant.sv")
        with open(mutant, "w") as handle:
            handle.writelines(lines)
        renamed = os.path.join(work, "mutant_renamed.sv")
        with open(renamed, "w") as handle:
            handle.write(re.sub(r"^module (\w+)", r"module \1_mutant", "".join(lines), count=1,
                                flags=re.M))

        kind = "eqy" if os.path.exists(os.path.join(HERE, f"{ident}.eqy")) else "sby"
        with open(os.path.join(HERE, f"{ident}.{kind}")) as handle:
            config = handle.read()

        # Plain-port wrapper for a module with interface ports
        for line in config.splitlines():
            if line.startswith("# wrap "):
                source, top = line.split()[2:4]
                subprocess.run([sys.executable, os.path.join(HERE, "wrap.py"), source, top,
                                os.path.join(work, "wrap.sv")], cwd=ROOT, check=True)
        for name, value in (("@ROOT@", ROOT), ("@HERE@", HERE), ("@MUTANT@", mutant),
                            ("@RENAMED@", renamed), ("@WORK@", work)):
            config = config.replace(name, value)
        with open(os.path.join(work, f"proof.{kind}"), "w") as handle:
            handle.write(config)
        place = ["-d"] if kind == "eqy" else ["--prefix"]
        result = subprocess.run([kind, "-f"] + place + [os.path.join(work, kind), f"proof.{kind}"],
                                cwd=work, capture_output=True, text=True, errors="replace")
        with open(os.path.join(work, f"{kind}.log"), "w") as handle:
            handle.write(result.stdout + result.stderr)
        done = re.findall(r"DONE \((\w+)", result.stdout)
        proved = result.returncode == 0 and done and all(state == "PASS" for state in done)
        print(f"{ident} {row['file']}:{number} {'equivalent' if proved else 'not proved'}",
              flush=True)
        failed += 0 if proved else 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
