#!/usr/bin/env python3
"""Lay out each build whole, or unit by unit past the size limit, and summarize."""
import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys

import summary

WHOLE_LIMIT = 40000
MODULE = re.compile(r"^module\s+(\\\S+|\w+)", re.M)
INSTANCE = re.compile(r"^\s*(\\\S+|\w+)\s+(?:#\(.*?\)\s*)?(\\\S+|\w+)\s*\(", re.M)
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "endmodule", "reg", "supply0", "supply1"}


def read_modules(netlist):
    """Map each module of a netlist to the types of the instances it holds."""
    text = netlist.read_text()
    modules = {}
    starts = [(match.start(), match.group(1)) for match in MODULE.finditer(text)]
    for index, (start, name) in enumerate(starts):
        end = starts[index + 1][0] if index + 1 < len(starts) else len(text)
        body = text[start:end]
        body = body[body.find(";") + 1:]
        modules[name] = [match.group(1) for match in INSTANCE.finditer(body)
                         if match.group(1) not in KEYWORDS]
    return modules


def flat_cells(modules, name, memo):
    if name not in memo:
        memo[name] = sum(flat_cells(modules, child, memo) if child in modules else 1
                         for child in modules[name])
    return memo[name]


def plan(netlist, top):
    modules = read_modules(netlist)
    if top not in modules:
        sys.exit(f"run.py: {netlist} has no module {top}")
    memo = {}
    total = flat_cells(modules, top, memo)
    if total <= WHOLE_LIMIT:
        return total, [top], 0, memo
    units = sorted(name for name in modules if name != top)
    glue = sum(1 for child in modules[top] if child not in modules)
    return total, units, glue, memo


def layout(command, netlist, module, work):
    # Each layout reads its own module alone, not the whole netlist
    work.mkdir(parents=True, exist_ok=True)
    text = netlist.read_text()
    start = re.search(rf"^module\s+{re.escape(module)}\b", text, re.M)
    end = re.compile(r"^endmodule\b.*$", re.M).search(text, start.end())
    own = work / f"{module}.v"
    own.write_text(text[start.start():end.end()] + "\n")
    result = subprocess.run([command, str(own), module, str(work)])
    return module, result.returncode


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pnr", required=True, help="command that lays out one module")
    parser.add_argument("--synth", required=True, type=pathlib.Path, help="synthesis output folder")
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--build", nargs=2, action="append", metavar=("BUILD", "TOP"), required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", nargs="*", default=None, help="lay out these modules alone")
    parser.add_argument("--summary-only", action="store_true")
    parser.add_argument("--smallest-first", action="store_true",
                        help="finish as many units as possible in a short time")
    args = parser.parse_args()

    jobs = []
    for build, top in args.build:
        netlist = args.synth / build / f"{top}.v"
        if not netlist.is_file():
            sys.exit(f"run.py: no netlist {netlist}; run make synth first")
        total, units, glue, sizes = plan(netlist, top)
        how = "whole" if units == [top] else f"in {len(units)} units"
        print(f"{build}: {total} cells, laid out {how}")
        if glue:
            print(f"{build}: {glue} cells of the top level are in no unit and are not laid out")
        for unit in units:
            if args.only is None or unit in args.only:
                jobs.append((build, netlist, unit, args.out / build / unit, sizes[unit]))

    failed = []
    if not args.summary_only:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            # Largest first, so the longest layout does not start last
            order = sorted(jobs, key=lambda job: job[4] if args.smallest_first else -job[4])
            futures = [pool.submit(layout, args.pnr, netlist, unit, work)
                       for _, netlist, unit, work, _ in order]
            for future in concurrent.futures.as_completed(futures):
                module, code = future.result()
                print(f"{module}: flow exit {code}", flush=True)
                if code != 0:
                    failed.append(module)

    reports = []
    for build, _, unit, work, _ in jobs:
        found = sorted(work.glob(f"reports/*/{unit}/*"))
        if len(found) != 1:
            print(f"{build} {unit}: no reports in {work}")
            failed.append(unit)
            continue
        reports.append((f"{build} {unit}", found[0]))
    if summary.summarize(reports) != 0:
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
