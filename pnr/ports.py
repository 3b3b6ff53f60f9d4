#!/usr/bin/env python3
"""Sort each unit's outputs by what reads them, from a build's netlist.

An output that another unit reads, or the logic of the top level between
units, is held to the boundary rule of syn/constraints.sdc. An output that
only the router's own outputs read, or nothing, keeps the router's budget.
An output that nothing reads is not timed. For each unit module this writes
UNIT/unit_ports.tcl under OUT, which sets router_outputs and unread_outputs
for the SDC; a module with several places lists an output there only if it
goes to no unit in any place.
"""
import argparse
import collections
import json
import pathlib
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|\w+)", re.M)
END = re.compile(r"^endmodule\b", re.M)
DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+\s|\w+)\s*;", re.M)
INSTANCE = re.compile(r"^  (\\\S+|\w+)\s+(\\\S+\s|\w+)\s*\((.*?)^  \);", re.M | re.S)
PIN = re.compile(r"\.(\\\S+\s|\w+)\s*\((.*?)\)\s*(?:,|$)", re.S)
# Outputs of the platform's cells that the top level's own logic uses
CELL_OUTPUTS = {"Y", "QN", "Q", "CON", "SN", "H", "L"}


def clean(name):
    name = name.strip()
    return name[1:] if name.startswith("\\") else name


def split_modules(text):
    starts = [(m.start(), clean(m.group(1))) for m in MODULE.finditer(text)]
    modules = {}
    for index, (start, name) in enumerate(starts):
        end = starts[index + 1][0] if index + 1 < len(starts) else len(text)
        modules[name] = (start, end)
    return modules


def port_bits(text, span):
    """Ports of a module in order: name -> (direction, [bit names])."""
    header_end = text.find(";", span[0])
    body = text[header_end + 1:span[1]]
    ports = {}
    for match in DECL.finditer(body):
        direction, msb, lsb, name = match.group(1), match.group(2), match.group(3), clean(match.group(4))
        if msb is None:
            bits = [name]
        else:
            msb, lsb = int(msb), int(lsb)
            step = -1 if msb >= lsb else 1
            bits = [f"{name}[{i}]" for i in range(msb, lsb + step, step)]
        ports[name] = (direction, bits)
    return ports


def expression_bits(expr, widths):
    """The bits of a connection, most significant first; constants are None."""
    expr = expr.strip()
    if not expr:
        return []
    if expr.startswith("{"):
        inner = expr[1:expr.rindex("}")]
        bits = []
        for part in split_top(inner):
            bits.extend(expression_bits(part, widths))
        return bits
    const = re.fullmatch(r"(\d+)'[bhd]([0-9a-fA-FxXzZ_]+)", expr)
    if const:
        return [None] * int(const.group(1))
    sel = re.fullmatch(r"(\\\S+\s|[\w$.]+)\s*\[(\d+)(?::(\d+))?\]", expr)
    if sel:
        name = clean(sel.group(1))
        msb = int(sel.group(2))
        lsb = int(sel.group(3)) if sel.group(3) is not None else msb
        step = -1 if msb >= lsb else 1
        return [f"{name}[{i}]" for i in range(msb, lsb + step, step)]
    name = clean(expr)
    width = widths.get(name)
    if width is None:
        return [name]
    msb, lsb = width
    step = -1 if msb >= lsb else 1
    return [f"{name}[{i}]" for i in range(msb, lsb + step, step)]


def split_top(text):
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        elif char == "," and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    parts.append(text[start:])
    return [part for part in parts if part.strip()]


def analyse(netlist, top):
    text = netlist.read_text()
    modules = split_modules(text)
    if top not in modules:
        sys.exit(f"ports.py: {netlist} has no module {top}")
    ports = {name: port_bits(text, span) for name, span in modules.items()}
    start, end = modules[top]
    body = text[start:end]
    widths = {}
    for match in re.finditer(r"^\s*(?:wire|input|output|inout)\s+\[(\d+):(\d+)\]\s+(\\\S+\s|\w+)\s*;", body, re.M):
        widths[clean(match.group(3))] = (int(match.group(1)), int(match.group(2)))
    top_outputs = {bit for direction, bits in ports[top].values() if direction == "output" for bit in bits}

    drivers = {}                           # net bit -> (place, port bit)
    readers = collections.defaultdict(list)  # net bit -> [(kind, place, pin)]
    places = collections.defaultdict(list)   # module -> [place]
    header_end = body.find(";")
    for match in INSTANCE.finditer(body, header_end):
        kind, place, pins = clean(match.group(1)), clean(match.group(2)), match.group(3)
        if kind in ("module", "input", "output", "wire", "assign"):
            continue
        is_unit = kind in ports and kind != top
        if is_unit:
            places[kind].append(place)
        for pin in PIN.finditer(pins):
            name = clean(pin.group(1))
            bits = expression_bits(pin.group(2), widths)
            if is_unit:
                direction, port = ports[kind][name]
                if len(port) != len(bits):
                    sys.exit(f"ports.py: {place}.{name}: {len(bits)} bits for {len(port)}")
                for port_bit, net in zip(port, bits):
                    if net is None:
                        continue
                    if direction == "output":
                        drivers[net] = (place, port_bit)
                    else:
                        readers[net].append(("unit", place, port_bit))
            else:
                for net in bits:
                    if net is None:
                        continue
                    if name in CELL_OUTPUTS:
                        drivers[net] = (place, name)
                    else:
                        readers[net].append(("logic", place, name))
    return ports, places, drivers, readers, top_outputs


def classify(netlist, top):
    """Per unit module: its places, and its output bits read by units (with
    their readers), by the router's outputs only, and by nothing."""
    ports, places, drivers, readers, top_outputs = analyse(netlist, top)
    to_unit = collections.defaultdict(set)
    top_read = collections.defaultdict(bool)
    reads = collections.defaultdict(list)
    for net, (place, port_bit) in drivers.items():
        if net in top_outputs:
            top_read[(place, port_bit)] = True
        for kind, reader, pin in readers.get(net, []):
            to_unit[(place, port_bit)].add(kind)
            reads[(place, port_bit)].append(reader if kind == "unit" else "top-level logic")
    result = {}
    for module, module_places in sorted(places.items()):
        router, unit, unread = [], {}, []
        for direction, bits in ports[module].values():
            if direction != "output":
                continue
            for bit in bits:
                if any(to_unit.get((place, bit)) for place in module_places):
                    unit[bit] = sorted(set(r for place in module_places for r in reads.get((place, bit), [])))
                elif any(top_read.get((place, bit)) for place in module_places):
                    router.append(bit)
                else:
                    unread.append(bit)
        result[module] = {"places": module_places, "router": router, "unread": unread, "unit": unit}
    return result


def write_ports(path, router, unread):
    def names(bits):
        return " ".join("{" + bit + "}" for bit in bits)
    path.write_text(
        "# Outputs of this unit that no other unit reads in any place: those that\n"
        "# drive the router's own outputs, and those that nothing reads\n"
        f"set router_outputs [list {names(router)}]\n"
        f"set unread_outputs [list {names(unread)}]\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("top")
    parser.add_argument("out", type=pathlib.Path, help="folder that gets UNIT/unit_ports.tcl")
    args = parser.parse_args()

    units = classify(args.netlist, args.top)
    for module, unit in units.items():
        folder = args.out / module
        folder.mkdir(parents=True, exist_ok=True)
        write_ports(folder / "unit_ports.tcl", unit["router"], unit["unread"])
        print(f"{module}: {len(unit['places'])} places, {len(unit['unit'])} outputs read by units, "
              f"{len(unit['router'])} by the router's outputs only, {len(unit['unread'])} by nothing")
    (args.out / "ports.json").write_text(json.dumps(units, indent=1))
    return 0


if __name__ == "__main__":
    sys.exit(main())
