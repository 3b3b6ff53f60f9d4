#!/usr/bin/env python3
"""Time every unit of the synthesized builds alone under the boundary rule,
and list each unit output that misses it, with its worst slack and start.

Each unit module is cut from its build's netlist (a unit that holds kept
modules, its own logic alone) and timed by itself at the slow corner with
syn/constraints.sdc, its outputs sorted by pnr/ports.py.
Synthesis optimized the build whole, without the rule, so these are figures
of the unplaced netlist, with ideal clocks and wires by fan-out.
"""
import argparse
import collections
import concurrent.futures
import fnmatch
import pathlib
import re
import shlex
import subprocess
import sys
import time

import ports as port_sort

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (\S+), from (\S+)\s*$")


def bus(bit):
    return re.sub(r"\[\d+\]$", "", bit)


def start_name(name):
    # A register's clock pin stands for the register, a port for itself
    name = re.sub(r"/CLK$", "", name)
    return re.sub(r"\$_\w+$", "", name)


def place_list(places):
    """u_core.g_port[0].u_buf, u_core.g_port[1].u_buf -> u_core.g_port[0..1].u_buf"""
    groups = collections.OrderedDict()
    for place in places:
        key = re.sub(r"\[(\d+)\]", "[#]", place, count=1)
        index = re.search(r"\[(\d+)\]", place)
        groups.setdefault(key, []).append(int(index.group(1)) if index else None)
    names = []
    for key, indexes in groups.items():
        if indexes == [None]:
            names.append(key)
        elif len(indexes) == 1:
            names.append(key.replace("[#]", f"[{indexes[0]}]"))
        else:
            names.append(key.replace("[#]", f"[{min(indexes)}..{max(indexes)}]"))
    return ", ".join(names)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--time", required=True, help="command that times one unit (netlist module sdc ports out)")
    parser.add_argument("--synth", required=True, type=pathlib.Path)
    parser.add_argument("--out", required=True, type=pathlib.Path, help="work folder")
    parser.add_argument("--report", required=True, type=pathlib.Path)
    parser.add_argument("--build", nargs=2, action="append", metavar=("BUILD", "TOP"), required=True)
    parser.add_argument("--sdc", default="syn/constraints.sdc")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--rtl", default="", help="the RTL the netlists are from, for the heading")
    parser.add_argument("--only", nargs="*", default=None,
                        help="time these modules alone (name patterns, such as hu_xbar*)")
    args = parser.parse_args()

    jobs = []
    meta = {}
    for build, top in args.build:
        netlist = args.synth / build / f"{top}.v"
        if not netlist.is_file():
            print(f"{build}: no netlist {netlist}, left out")
            continue
        work = args.out / build
        work.mkdir(parents=True, exist_ok=True)
        text, modules, module_ports = port_sort.read_netlist(netlist)
        units = port_sort.classify_text(text, modules, module_ports, top)
        for module, unit in units.items():
            if args.only is not None and not any(fnmatch.fnmatchcase(module, name) for name in args.only):
                continue
            folder = work / module
            folder.mkdir(parents=True, exist_ok=True)
            port_sort.write_ports(folder / "unit_ports.tcl", unit["router"], unit["unread"])
            module_places, reads, unit_count = unit["places"], unit["unit"], len(unit["unit"])
            (folder / f"{module}.v").write_text(port_sort.unit_text(text, modules, module_ports, module))
            meta[(build, module)] = (module_places, reads, unit_count)
            jobs.append((build, module, folder))

    command = shlex.split(args.time)

    def run(job):
        build, module, folder = job
        begin = time.time()
        result = subprocess.run(command + [str(folder / f"{module}.v"), module, args.sdc,
                                           str(folder / "unit_ports.tcl"), str(folder / "timing")],
                                capture_output=True, text=True)
        (folder / "timing.log").write_text(result.stdout + result.stderr)
        return job, result.returncode, time.time() - begin

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for (build, module, folder), code, seconds in pool.map(run, sorted(jobs, key=lambda j: j[1])):
            results[(build, module)] = code
            print(f"{build} {module}: timed in {seconds:.0f} s, exit {code}", flush=True)

    lines = []
    totals = []
    for build, module, folder in jobs:
        module_places, reads, unit_count = meta[(build, module)]
        ends = folder / "timing.ends"
        if results[(build, module)] != 0 or not ends.is_file():
            lines.append(f"{build:<7} {module:<24} not timed, see {folder / 'timing.log'}")
            continue
        worst = {}
        for line in ends.read_text().splitlines():
            match = ENDPOINT.match(line)
            if not match:
                continue
            port, slack, start = match.group(1), float(match.group(2)), match.group(3)
            if slack >= 0:
                continue
            key = bus(port)
            entry = worst.setdefault(key, [slack, port, start, 0, set()])
            entry[3] += 1
            entry[4].update(reads.get(port, ()))
            if slack < entry[0]:
                entry[:3] = [slack, port, start]
        comb = sum(1 for entry in worst.values() if "/" not in entry[2] and "$" not in entry[2])
        totals.append((build, module, place_list(module_places), len(worst), comb,
                       min((e[0] for e in worst.values()), default=None)))
        for key, (slack, port, start, count, readers) in sorted(worst.items(), key=lambda item: item[1][0]):
            kind = "register" if ("/" in start or "$" in start) else "input"
            receivers = sorted(readers)
            lines.append(f"{build:<7} {module:<24} {key:<34} {slack:9.1f} {count:5d}  "
                         f"{kind:<8} {start_name(start)}  -> {', '.join(receivers)}")

    stamp = time.strftime("%Y-%m-%d %H:%M UTC", time.gmtime())
    with open(args.report, "w") as handle:
        handle.write(f"Unit outputs that miss the boundary rule ({stamp})\n")
        if args.rtl:
            handle.write(f"Netlists of make synth at RTL {args.rtl}\n")
        handle.write(
            "Rule: every unit input is assumed to arrive 733.26 ps after the clock edge\n"
            "(a third of 2222 ps). An output that another unit reads must arrive by\n"
            "633.26 ps (733.26 ps less 100 ps for the wire between units): output delay\n"
            "2222 - 733.26 + 100 - 50 = 1538.74 ps, since the check at an output already\n"
            "takes off the 50 ps setup uncertainty, which the receiving unit counts once\n"
            "for the whole path. (The 1589 ps first proposed took the 50 ps off twice and\n"
            "asked for 583 ps.) Hold: output min delay 15 - 10 = 5 ps, so an output must\n"
            "not change before 10 ps, the earliest the receiving unit assumes. Outputs\n"
            "read only by the router's own outputs keep the router's 733.26 ps budget.\n"
            "Every combinational path from a unit input to such an output misses by at\n"
            "least 100 ps, so each must be registered, on one side or the other.\n"
            "Slack is static timing of the unplaced netlist at the slow corner, unit alone.\n\n")
        handle.write(f"{'build':<7} {'unit module':<24} {'places':<44} {'ports':>5} {'comb':>5} {'worst ps':>9}\n")
        for build, module, places, count, comb, worst in totals:
            figure = f"{worst:9.1f}" if worst is not None else "     none"
            handle.write(f"{build:<7} {module:<24} {places:<44} {count:5d} {comb:5d} {figure}\n")
        handle.write("\nOne line per output port (bus) that misses: worst slack over its bits, bits\n"
                     "that miss, start point of the worst (input: combinational from that unit\n"
                     "input; register: from that register), and the units that read it.\n\n")
        handle.write(f"{'build':<7} {'unit module':<24} {'port':<34} {'slack ps':>9} {'bits':>5}  "
                     f"{'start':<8} start point  -> read by\n")
        for line in lines:
            handle.write(line + "\n")
    print(f"wrote {args.report}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
