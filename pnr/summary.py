#!/usr/bin/env python3
"""Summarize the routed layouts of one or more units from the flow's reports."""
import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
KEYS = ["cells", "area", "nets", "routed_nets"] + [
    f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")
]
NUMBER = r"-?\d+(?:\.\d+)?(?:e[+-]?\d+)?"


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(rf"(\w+) ({NUMBER})", line.strip())
        if not match or match.group(1) not in KEYS or match.group(1) in figures:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        figures[match.group(1)] = float(match.group(2))
    missing = [key for key in KEYS if key not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def count_drc(path):
    # The router writes its last violation list here, empty when clean
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if text.startswith("violation type:"):
            count += 1
        elif not re.match(r"(srcs:|comment:|bbox = |\s*$)", text):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return count


def worst_path(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    text = path.read_text()
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    slack = re.search(rf"^\s*({NUMBER})\s+slack", text, re.M)
    if not (start and end and slack):
        raise ReportError(f"{path}: no start, end or slack")
    return start.group(1), end.group(1), float(slack.group(1))


def internal(reports):
    """Worst register to register slack per check and corner, where the
    layout wrote it (6_internal_*.rpt), else None."""
    figures = {}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            path = reports / f"6_internal_{check}_{corner}.rpt"
            if not path.is_file():
                return None
            text = path.read_text()
            slack = re.search(rf"^\s*({NUMBER})\s+slack", text, re.M)
            figures[f"{check}_{corner}"] = float(slack.group(1)) if slack else None
    return figures


def summarize(layouts):
    """Print one line per (name, REPORTS_DIR) and return 1 unless all pass."""
    header = f"{'unit':<34} {'cells':>7} {'area um2':>10} {'nets':>7} {'routed':>7} {'drc':>4}"
    header += "".join(f" {check + ' ' + corner:>9}" for corner in CORNERS for check in ("setup", "hold"))
    print(header)
    failed = []
    misses = []
    for name, reports in layouts:
        try:
            figures = read_signoff(reports / "6_signoff.rpt")
            drc = count_drc(reports / "5_route_drc.rpt")
        except ReportError as error:
            print(f"{name:<34} error: {error}")
            failed.append(name)
            continue
        line = (f"{name:<34} {figures['cells']:7.0f} {figures['area']:10.1f} "
                f"{figures['nets']:7.0f} {figures['routed_nets']:7.0f} {drc:4d}")
        line += "".join(f" {figures[f'{check}_{corner}']:9.1f}"
                        for corner in CORNERS for check in ("setup", "hold"))
        inside = internal(reports)
        if inside is not None:
            line += "  inside:" + "".join(
                f" {inside[f'{check}_{corner}']:.1f}" if inside[f"{check}_{corner}"] is not None else " -"
                for corner in CORNERS for check in ("setup", "hold"))
        print(line)
        ok = figures["routed_nets"] == figures["nets"] and drc == 0
        for corner in CORNERS:
            for check in ("setup", "hold"):
                if figures[f"{check}_{corner}"] >= 0:
                    continue
                ok = False
                try:
                    start, end, slack = worst_path(reports / f"6_worst_{check}_{corner}.rpt")
                except ReportError as error:
                    misses.append(f"{name} error: {error}")
                    continue
                misses.append(f"{name} {check} {corner}: {slack:.1f} ps from {start} to {end}")
        if not ok:
            failed.append(name)

    for miss in misses:
        print(miss)
    if failed:
        print(f"failed: {', '.join(failed)}")
        return 1
    print("every layout routed and clean at both corners")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", nargs="+", type=pathlib.Path,
                        help="REPORTS_DIR of each layout")
    args = parser.parse_args()
    return summarize([(reports.parent.name, reports) for reports in args.reports])


if __name__ == "__main__":
    sys.exit(main())
