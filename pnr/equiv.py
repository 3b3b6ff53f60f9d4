#!/usr/bin/env python3
"""Prove each routed netlist equal to its RTL, unit by unit where the build was split."""
import argparse
import fnmatch
import pathlib
import re
import shlex
import subprocess
import sys

import ports

MODULE = re.compile(r"^module\s+(\\\S+|\w+)", re.M)
END = re.compile(r"^endmodule\b.*$", re.M)


def module_names(path):
    return [match.group(1) for match in MODULE.finditer(path.read_text())]


def named(patterns, unit, build=None):
    """Whether an --only pattern (MODULE or BUILD:MODULE, with wildcards)
    names the unit; every unit when there is none."""
    return patterns is None or any(fnmatch.fnmatchcase(unit, pattern) or
                                   (build is not None and fnmatch.fnmatchcase(f"{build}:{unit}", pattern))
                                   for pattern in patterns)


def routed_netlist(pnr, build, unit):
    found = sorted((pnr / build / unit).glob(f"results/*/{unit}/*/6_final.v"))
    if len(found) != 1:
        raise ValueError(f"no routed netlist of {unit} under {pnr / build / unit}")
    return found[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--run", required=True, help="command that proves one netlist")
    parser.add_argument("--synth", required=True, type=pathlib.Path)
    parser.add_argument("--pnr", required=True, type=pathlib.Path)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--build", nargs=2, action="append", metavar=("BUILD", "TOP"), required=True)
    parser.add_argument("--only", nargs="*", default=None,
                        help="prove these modules alone (MODULE, or BUILD:MODULE for one build; wildcards allowed)")
    parser.add_argument("--unit-stages", default=None,
                        help="command that synthesizes one unit of the elaborated RTL alone "
                             "(FILELIST TOP SDC OUTDIR NAME), whose stages then guide its proof")
    args = parser.parse_args()

    jobs = []
    failed = []
    top_of = dict(args.build)
    for build, top in args.build:
        netlist = args.synth / build / f"{top}.v"
        if not netlist.is_file():
            print(f"{build}: no netlist {netlist}; run make synth first")
            failed.append(build)
            continue
        if (args.pnr / build / top).is_dir():
            # Laid out whole: the reference is the build's own RTL
            jobs.append((build, top, pathlib.Path(f"rtl/{build}.f").resolve()))
            continue
        # Laid out by unit: each unit's reference is its module of the
        # elaborated RTL, with the parameters of its places in this build
        elaborated = (args.synth / build / "units.sv").resolve()
        if not elaborated.is_file():
            print(f"{build}: no elaborated units {elaborated}; run make synth first")
            failed.append(build)
            continue
        listing = args.out / build / "units.f"
        listing.parent.mkdir(parents=True, exist_ok=True)
        listing.write_text(f"{elaborated}\n")
        text, modules, module_ports = ports.read_netlist(netlist)
        for unit in module_names(netlist):
            if unit == top:
                continue
            if ports.holds_kept(text, modules, module_ports, unit):
                # Its layout holds its own logic alone, which its RTL module
                # does not describe; the proof of the unit put together from
                # its routed parts is not written
                print(f"{build} {unit}: laid out by parts, its own logic has no proof")
                if named(args.only, unit, build):
                    failed.append(f"{build} {unit}")
                continue
            jobs.append((build, unit, listing.resolve()))

    # A pattern that names no unit is a mistake, not a pass
    for pattern in args.only or []:
        if not any(named([pattern], unit, build) for build, unit, _ in jobs):
            print(f"--only {pattern}: names no unit that has a proof")
            failed.append(pattern)

    for build, unit, listing in jobs:
        if not named(args.only, unit, build):
            continue
        try:
            routed = routed_netlist(args.pnr, build, unit)
        except ValueError as error:
            print(f"{build} {unit}: {error}")
            failed.append(f"{build} {unit}")
            continue
        # The synthesis stages guide the search, which large units need. The
        # build's own stages are too large for the proof of one unit, so
        # the unit is synthesized alone from its elaborated RTL for its own.
        hints = args.synth / build / "stages"
        if args.unit_stages and unit != top_of[build]:
            alone = args.out / build / "alone" / unit
            if not (alone / "stages" / "ladder.txt").is_file():
                alone.mkdir(parents=True, exist_ok=True)
                code = subprocess.run(shlex.split(args.unit_stages) + [
                    str(listing), unit, "syn/constraints.sdc", str(alone), unit],
                    stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL).returncode
                print(f"{build} {unit}: synthesized alone for its stages, exit {code}")
            if (alone / "stages" / "ladder.txt").is_file():
                hints = alone / "stages"
        command = [args.run, str(listing), unit, str(routed), str(args.out / build / unit), str(hints)]
        code = subprocess.run(command).returncode
        # The job folder is made again by each proof, so its exit code is
        # written after it for pnr/table.py
        (args.out / build / unit).mkdir(parents=True, exist_ok=True)
        (args.out / build / unit / "exit").write_text(f"{code}\n")
        if code != 0:
            failed.append(f"{build} {unit}")

    if failed:
        print(f"not proved: {', '.join(failed)}")
        return 1
    print("every routed netlist proved equal to its RTL")
    return 0


if __name__ == "__main__":
    sys.exit(main())
