#!/usr/bin/env python3
"""Apply each mutant of table.tsv to a copy of the tree and run its test.
A mutant is killed when its test fails; a build error is reported apart
and is no kill."""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys


def load(table):
    rows = []
    with open(table) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            rows.append(dict(zip(["id", "unit", "file", "line", "operator", "old", "new", "test",
                                  "waiver"], fields)))
    return rows


def locate(lines, row):
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    hits = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
    return hits[0] if len(hits) == 1 else None


def suite_tests(copy, test):
    suite, name = test.split(".", 1)
    folder = os.path.join(copy, "dv", "unit", suite) if suite not in ("top", "dev") \
        else os.path.join(copy, "dv", suite)
    entries = []
    known = set()
    with open(os.path.join(folder, "tests.txt")) as handle:
        for line in handle:
            words = line.split()
            if words[:2] == ["#", "known:"] and len(words) > 2:
                known.add(words[2])
            if not words or words[0].startswith("#") or words[0] in known:
                continue
            if name == "*" or words[0] == name:
                entries.append((f"{suite}.{words[0]}", folder, words))
    return entries


def run_one(row, sim, build, out):
    copy = os.path.abspath(os.path.join(out, row["id"]))
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(".", copy, ignore=shutil.ignore_patterns("build", ".git"))
    try:
        path = os.path.join(copy, row["file"])
        with open(path) as handle:
            lines = handle.readlines()
        number = locate(lines, row)
        if number is None:
            return row, "line gone", ""
        lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
        with open(path, "w") as handle:
            handle.writelines(lines)
        entries = suite_tests(copy, row["test"])
        if not entries:
            return row, "test not found", ""
        for name, folder, words in entries:
            files = os.path.join(folder, "files.f")
            compiled = subprocess.run([os.path.abspath(build), files, words[1]], cwd=copy,
                                      capture_output=True, text=True, errors="replace")
            if compiled.returncode != 0:
                return row, "build error", name
            # random_init=MODULE is no plusarg, the simulator script takes it from the environment
            environment = dict(os.environ)
            plusargs = []
            for word in words[3:]:
                if word.startswith("random_init="):
                    environment["SIM_RANDOM_INIT"] = words[2] + ":" + word.split("=", 1)[1]
                else:
                    plusargs.append(word)
            result = subprocess.run([os.path.abspath(sim), files, words[1], words[2]] + plusargs,
                                    cwd=copy, capture_output=True, text=True, errors="replace",
                                    timeout=1800, env=environment)
            text = result.stdout + result.stderr
            if not ("TEST PASSED" in text and result.returncode == 0):
                return row, "killed", name
        return row, "survived", ""
    finally:
        shutil.rmtree(copy, ignore_errors=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--out", default="build/flow/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rows = [r for r in load(args.table) if r.get("test", "-") != "-"]
    survived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, state, test in pool.map(lambda r: run_one(r, args.sim, args.build, args.out), rows):
            waived = row.get("waiver", "")
            proof = os.path.join("dv", "mutants", "eqy", row["id"])
            if state == "survived" and waived:
                state = f"survived, waived: {waived}"
            elif state == "survived" and (os.path.exists(proof + ".eqy") or os.path.exists(proof + ".sby")):
                proved = subprocess.run([sys.executable, "dv/mutants/eqy/prove.py", row["id"], "--out",
                                         os.path.join(args.out, "eqy")], capture_output=True, text=True)
                if proved.returncode == 0:
                    state = "survived, proved equivalent"
                else:
                    state = "survived, equivalence proof failed"
                    survived += 1
            elif state != "killed":
                survived += 1
            print(f"{row['id']} {row['file']}:{row['line']} {row['operator']:14s} {state} {test}",
                  flush=True)
    killed = len(rows) - survived
    print(f"{killed} passed, {survived} failed")
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
