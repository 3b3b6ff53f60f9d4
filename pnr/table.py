#!/usr/bin/env python3
"""One table row per laid-out unit or part, with its proof, for the READMEs."""
import argparse
import pathlib
import sys

import summary

PROOF = {0: "equivalent (exit 0)", 1: "not equivalent (exit 1)", 2: "no answer (exit 2)"}
COLUMNS = ["Build", "Unit module", "Cells", "Area", "Setup WC", "Hold WC", "Setup BC", "Hold BC",
           "DRC", "Routed nets", "Layout", "Worst path", "Proof"]


def proof(equiv, build, unit):
    status = equiv / build / unit / "exit"
    if not status.is_file():
        return "not run"
    code = int(status.read_text().split()[0])
    return PROOF.get(code, f"failed to run (exit {code})")


def row(pnr, equiv, build, unit):
    reports = sorted((pnr / build / unit).glob(f"reports/*/{unit}/*"))
    cells = [build, f"``{unit}``"]
    if len(reports) != 1:
        return cells + [""] * 8 + ["not finished", "", proof(equiv, build, unit)]
    try:
        figures = summary.read_signoff(reports[0] / "6_signoff.rpt")
        drc = summary.count_drc(reports[0] / "5_route_drc.rpt")
    except summary.ReportError:
        try:
            drc = summary.count_drc(reports[0] / "5_route_drc.rpt")
        except summary.ReportError:
            drc = ""
        return cells + [""] * 6 + [str(drc), "", "no sign-off", "", proof(equiv, build, unit)]

    slacks = {f"{check}_{corner}": figures[f"{check}_{corner}"]
              for corner in summary.CORNERS for check in ("setup", "hold")}
    routed = figures["routed_nets"] == figures["nets"]
    worst = ""
    failing = sorted((value, key) for key, value in slacks.items() if value < 0)
    if failing:
        check, corner = failing[0][1].split("_")
        try:
            start, end, slack = summary.worst_path(reports[0] / f"6_worst_{check}_{corner}.rpt")
            worst = f"``{start}`` to ``{end}`` ({check} {corner})"
        except summary.ReportError as error:
            worst = str(error)
    passed = routed and drc == 0 and not failing
    cells += [f"{figures['cells']:,.0f}", f"{figures['area']:,.0f}"]
    cells += [f"{slacks[f'{check}_{corner}']:.1f}" for corner in summary.CORNERS for check in ("setup", "hold")]
    cells += [str(drc), f"{figures['routed_nets']:.0f}/{figures['nets']:.0f}",
              "pass" if passed else "miss", worst, proof(equiv, build, unit)]
    return cells


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pnr", type=pathlib.Path, default=pathlib.Path("build/flow/pnr"))
    parser.add_argument("--equiv", type=pathlib.Path, default=pathlib.Path("build/flow/equiv"))
    parser.add_argument("units", nargs="*", help="BUILD/MODULE folders to list (default: all)")
    args = parser.parse_args()

    names = args.units or sorted(f"{path.parent.name}/{path.name}" for path in args.pnr.glob("*/*")
                                 if path.is_dir())
    rows = [COLUMNS] + [row(args.pnr, args.equiv, *name.split("/", 1)) for name in names]
    widths = [max(len(line[index]) for line in rows) for index in range(len(COLUMNS))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    for number, line in enumerate(rows):
        print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())
        if number == 0:
            print(rule)
    print(rule)
    return 0


if __name__ == "__main__":
    sys.exit(main())
