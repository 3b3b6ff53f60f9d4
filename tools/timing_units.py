#!/usr/bin/env python3
"""Group the failing endpoints of a synthesis endpoint list by unit instance."""
import collections
import re
import sys

ENDPOINT = re.compile(r"Endpoint (\S+), slack (\S+), from (\S+)")


def unit_of(name):
    parts = name.split(".")
    depth = 3 if parts[0] == "u_core" else 2
    unit = ".".join(parts[:depth])
    unit = re.sub(r"\.[^.]*\$.*$", "", unit)
    return re.sub(r"\[\d+\]", "[*]", unit)


def main():
    worst = {}
    count = collections.Counter()
    starts = collections.defaultdict(collections.Counter)
    with open(sys.argv[1]) as handle:
        for line in handle:
            match = ENDPOINT.match(line)
            if not match or float(match.group(2)) >= 0:
                continue
            unit = unit_of(match.group(1))
            count[unit] += 1
            worst[unit] = min(worst.get(unit, 0.0), float(match.group(2)))
            starts[unit][re.sub(r"\[\d+\]", "[*]", match.group(3))] += 1
    print(f"{'worst ps':>9} {'ends':>5}  unit, most frequent start points")
    for unit, slack in sorted(worst.items(), key=lambda item: item[1]):
        common = ", ".join(f"{name} ({n})" for name, n in starts[unit].most_common(3))
        print(f"{slack:9.1f} {count[unit]:5d}  {unit}, {common}")


if __name__ == "__main__":
    main()
