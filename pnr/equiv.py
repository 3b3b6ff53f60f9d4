#!/usr/bin/env python3
"""Prove each build, assembled from its routed netlists, equal to its RTL."""
import argparse
import pathlib
import re
import subprocess
import sys

MODULE = re.compile(r"^module\s+(\\\S+|\w+)", re.M)
END = re.compile(r"^endmodule\b.*$", re.M)


def split_modules(text):
    modules = {}
    for match in MODULE.finditer(text):
        end = END.search(text, match.end())
        if not end:
            raise ValueError(f"module {match.group(1)} has no end")
        modules[match.group(1)] = text[match.start():end.end()] + "\n"
    return modules


def routed_module(pnr, build, unit):
    found = sorted((pnr / build / unit).glob(f"results/*/{unit}/*/6_final.v"))
    if len(found) != 1:
        raise ValueError(f"no routed netlist of {unit} under {pnr / build / unit}")
    modules = split_modules(found[0].read_text())
    if unit not in modules:
        raise ValueError(f"{found[0]} has no module {unit}")
    return modules[unit]


def assemble(synthesized, top, pnr, build):
    """The synthesized netlist with every laid-out module replaced by its routed one."""
    modules = split_modules(synthesized.read_text())
    if top not in modules:
        raise ValueError(f"{synthesized} has no module {top}")
    if (pnr / build / top).is_dir():
        return routed_module(pnr, build, top)
    parts = [modules[top]]
    for name in sorted(modules):
        if name != top:
            parts.append(routed_module(pnr, build, name))
    return "".join(parts)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--run", required=True, help="command that proves one netlist")
    parser.add_argument("--synth", required=True, type=pathlib.Path)
    parser.add_argument("--pnr", required=True, type=pathlib.Path)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--build", nargs=2, action="append", metavar=("BUILD", "TOP"), required=True)
    args = parser.parse_args()

    failed = []
    for build, top in args.build:
        try:
            text = assemble(args.synth / build / f"{top}.v", top, args.pnr, build)
        except (OSError, ValueError) as error:
            print(f"{build}: {error}")
            failed.append(build)
            continue
        out = args.out / build
        out.mkdir(parents=True, exist_ok=True)
        routed = out / "routed.v"
        routed.write_text(text)
        command = [args.run, f"rtl/{build}.f", top, str(routed), str(out / "job"),
                   str(args.synth / build / "stages")]
        code = subprocess.run(command).returncode
        print(f"{build}: proof exit {code}", flush=True)
        if code != 0:
            failed.append(build)

    if failed:
        print(f"not proved: {' '.join(failed)}")
        return 1
    print("every routed netlist proved equal to its RTL")
    return 0


if __name__ == "__main__":
    sys.exit(main())
