#!/usr/bin/env python3
"""Lay out each build whole, or unit by unit past the size limit, and summarize."""
import argparse
import fnmatch
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

import ports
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
    """Cells in all, the modules to lay out, and cells of the top level
    outside them. A unit that holds kept modules is laid out by parts: each
    kept module, and the unit's own logic, whose size is that of its own
    cells."""
    modules = read_modules(netlist)
    if top not in modules:
        sys.exit(f"run.py: {netlist} has no module {top}")
    memo = {}
    total = flat_cells(modules, top, memo)
    if total <= WHOLE_LIMIT:
        return total, [top], 0, memo
    units = sorted(name for name in modules if name != top)
    glue = sum(1 for child in modules[top] if child not in modules)
    sizes = {name: sum(1 for child in modules[name] if child not in modules) for name in units}
    return total, units, glue, sizes


def rank(patterns, build, unit):
    """Index of the first --only pattern (MODULE or BUILD:MODULE, with
    wildcards) that names the unit, or None."""
    for index, pattern in enumerate(patterns):
        if fnmatch.fnmatchcase(unit, pattern) or fnmatch.fnmatchcase(f"{build}:{unit}", pattern):
            return index
    return None


def available_gb():
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 1024 / 1024
    return 0.0


PIN_ROOM = re.compile(r"PPL-0024\].*Increase the die perimeter from [\d.]+ ?um to ([\d.]+) ?um")


def layout(command, netlist, module, work):
    # Each layout reads its own module alone (pnr/ports.py's unit_text), with
    # the unit's outputs sorted for the boundary rule (unit_ports.tcl,
    # written by pnr/ports.py beside it)
    own = work / f"{module}.v"
    result = subprocess.run([command, str(own), module, str(work)])
    log = work / "flow.log"
    room = PIN_ROOM.search(log.read_text(errors="replace")) if result.returncode != 0 and log.is_file() else None
    if room:
        # More ports than the edge of a die at the core utilization holds
        # (the scheduler of egress 0: 1,270 ports on 1,000 cells). Lay it out
        # again on a square die with a quarter more edge than the pin placer
        # asked for.
        side = round(float(room.group(1)) / 4 * 1.25, 1)
        for folder in ("logs", "objects", "reports", "results"):
            shutil.rmtree(work / folder, ignore_errors=True)
        print(f"{module}: too many ports for the die, laid out again on {side} um", flush=True)
        env = dict(os.environ, CORE_UTILIZATION="", DIE_AREA=f"0 0 {side} {side}",
                   CORE_AREA=f"2 2 {side - 2} {side - 2}")
        result = subprocess.run([command, str(own), module, str(work)], env=env)
    return module, result.returncode


def write_unit_netlists(jobs, tops):
    """Write the netlist of every unit to lay out beside its layout, each
    build's netlist read once. A build laid out whole takes all of it."""
    for netlist in sorted({job[1] for job in jobs}):
        text, modules, module_ports = ports.read_netlist(netlist)
        for _, job_netlist, unit, work, _ in jobs:
            if job_netlist != netlist:
                continue
            work.mkdir(parents=True, exist_ok=True)
            whole = (netlist, unit) in tops
            (work / f"{unit}.v").write_text(text if whole else ports.unit_text(text, modules, module_ports, unit))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pnr", required=True, help="command that lays out one module")
    parser.add_argument("--synth", required=True, type=pathlib.Path, help="synthesis output folder")
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--build", nargs=2, action="append", metavar=("BUILD", "TOP"), default=[])
    parser.add_argument("--parts", nargs=2, action="append", metavar=("BUILD", "FOLDER"), default=[],
                        help="modules synthesized alone, FOLDER/NAME/NAME.v each, laid out as units of BUILD")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", nargs="*", default=None,
                        help="lay out these modules alone (MODULE, or BUILD:MODULE for one build; wildcards allowed)")
    parser.add_argument("--summary-only", action="store_true")
    parser.add_argument("--spare-gb", type=float, default=6.0,
                        help="memory to leave free for others when starting a layout")
    parser.add_argument("--gb-per-kcell", type=float, default=0.025,
                        help="memory a layout is expected to take per 1000 cells")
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
            if args.only is None or rank(args.only, build, unit) is not None:
                jobs.append((build, netlist, unit, args.out / build / unit, sizes[unit]))

    # A part synthesized alone: every output goes to other logic of the
    # build, so every output is held to the boundary rule
    part_outputs = []
    for build, folder in args.parts:
        for part in sorted(pathlib.Path(folder).iterdir()):
            netlist = part / f"{part.name}.v"
            if not netlist.is_file() or (args.only is not None and rank(args.only, build, part.name) is None):
                continue
            cells = re.search(r"^cells (\d+)", (part / "results.txt").read_text(), re.M)
            jobs.append((build, netlist, part.name, args.out / build / part.name, int(cells.group(1))))
            part_outputs.append(args.out / build / part.name)

    failed = []
    if not args.summary_only:
        write_unit_netlists(jobs, {(args.synth / build / f"{top}.v", top) for build, top in args.build})
        for work in part_outputs:
            work.mkdir(parents=True, exist_ok=True)
            ports.write_ports(work / "unit_ports.tcl", [], [])
        # Sort every unit's outputs for the boundary rule of the SDC
        for build, top in args.build:
            netlist = args.synth / build / f"{top}.v"
            subprocess.run([sys.executable, str(pathlib.Path(__file__).with_name("ports.py")),
                            str(netlist), top, str(args.out / build)], check=True,
                           stdout=subprocess.DEVNULL)
        # Largest first, so the longest layout does not start last, or in
        # the order that --only names them. A job starts only while the
        # machine keeps --spare-gb free after the memory that it and the
        # running jobs are expected to take.
        order = sorted(jobs, key=lambda job: job[4] if args.smallest_first else -job[4])
        if args.only and not args.smallest_first:
            order = sorted(order, key=lambda job: rank(args.only, job[0], job[2]))
        running = {}
        lock = threading.Lock()

        def expected_gb(cells):
            return 0.25 + cells * args.gb_per_kcell / 1000

        def layouts_running():
            # Layouts under this output folder, of this run or another
            count = 0
            folder = str(args.out.resolve())
            for proc in pathlib.Path("/proc").iterdir():
                try:
                    words = (proc / "cmdline").read_bytes().split(b"\0")
                except OSError:
                    continue
                if words and words[0].endswith(b"make") and any(folder.encode() in w for w in words):
                    count += 1
            return count

        def run_one(build, netlist, unit, work):
            module, code = layout(args.pnr, netlist, unit, work)
            with lock:
                running.pop((build, unit), None)
                print(f"{build} {module}: flow exit {code}", flush=True)
                if code != 0:
                    failed.append(module)

        threads = []
        while order:
            with lock:
                busy = len(running)
                held = sum(running.values())
            # The largest that fits now; a smaller one fills a gap that the
            # next in line does not fit
            free = available_gb()
            pick = None
            for index, job in enumerate(order):
                if free - expected_gb(job[4]) - held / 2 >= args.spare_gb or (
                        busy == 0 and layouts_running() == 0):
                    pick = index
                    break
            if busy < args.jobs and pick is not None:
                build, netlist, unit, work, cells = order.pop(pick)
                need = expected_gb(cells)
                with lock:
                    running[(build, unit)] = need
                print(f"{build} {unit}: started ({cells} cells, {available_gb():.1f} GB free)", flush=True)
                thread = threading.Thread(target=run_one, args=(build, netlist, unit, work))
                thread.start()
                threads.append(thread)
                time.sleep(5)
            else:
                time.sleep(30)
        for thread in threads:
            thread.join()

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
