#!/usr/bin/env python3
"""Sort each unit's outputs by what reads them, from a build's netlist.

An output that another unit reads, or the logic of the top level between
units, is held to the boundary rule of syn/constraints.sdc. An output that
only the router's own outputs read, or nothing, keeps the router's budget.
An output that nothing reads is not timed. For each unit module this writes
UNIT/unit_ports.tcl under OUT, which sets router_outputs and unread_outputs
for the SDC; a module with several places lists an output there only if it
goes to no unit in any place. A unit that holds kept modules of its own is
laid out by parts, each kept module and its own logic (unit_text), and the
parts are sorted in the same way, an output into another part counting as
read by a unit.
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
REGISTER_INPUTS = {"D", "CLK"}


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


def read_netlist(netlist):
    text = netlist.read_text()
    modules = split_modules(text)
    ports = {name: port_bits(text, span) for name, span in modules.items()}
    return text, modules, ports


def analyse_module(text, modules, ports, parent):
    """Drivers and readers of every net bit in PARENT's body. A driver or
    reader is (kind, place, pin): kind "unit" for a kept module, "logic" for
    a cell, "port" for PARENT's own input or output."""
    start, end = modules[parent]
    body = text[start:end]
    widths = {}
    for match in re.finditer(r"^\s*(?:wire|input|output|inout)\s+\[(\d+):(\d+)\]\s+(\\\S+\s|\w+)\s*;", body, re.M):
        widths[clean(match.group(3))] = (int(match.group(1)), int(match.group(2)))

    drivers = {}
    readers = collections.defaultdict(list)
    places = collections.defaultdict(list)   # module -> [place]
    instances = []                           # (kind, place, start, end) in body
    for direction, bits in ports[parent].values():
        for bit in bits:
            if direction == "input":
                drivers[bit] = ("port", None, bit)
            elif direction == "output":
                readers[bit].append(("port", None, bit))
    header_end = body.find(";")
    for match in INSTANCE.finditer(body, header_end):
        kind, place, pins = clean(match.group(1)), clean(match.group(2)), match.group(3)
        if kind in ("module", "input", "output", "wire", "assign"):
            continue
        is_unit = kind in ports and kind != parent
        instances.append((kind, place, match.start(), match.end()))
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
                        drivers[net] = ("unit", place, port_bit)
                    else:
                        readers[net].append(("unit", place, port_bit))
            else:
                for net in bits:
                    if net is None:
                        continue
                    if name in CELL_OUTPUTS:
                        drivers[net] = ("logic", place, name)
                    else:
                        readers[net].append(("logic", place, name))
    return body, places, drivers, readers, instances


def classify_text(text, modules, ports, top):
    """Per unit module: its places, and its output bits read by units (with
    their readers), by the router's outputs only, and by nothing. A unit
    that holds kept modules of its own (the crossbar, with its ingresses and
    schedulers) is laid out by parts: each kept module, and the unit's own
    logic, whose outputs into those modules are read by units."""
    result = {}
    # The class of each output bit of the module whose body is read: for
    # the top, every output is the router's
    pending = [(top, None, {bit: "router" for direction, bits in ports[top].values()
                            if direction == "output" for bit in bits}, {})]
    while pending:
        parent, parent_place, parent_class, parent_reads = pending.pop()
        body, places, drivers, readers, _ = analyse_module(text, modules, ports, parent)
        inside = "" if parent == top else f"{parent_place}."
        if parent != top:
            # The parent's own logic: its outputs into its kept modules are
            # read by units, and its own outputs keep their class
            own = own_ports(text, modules, ports, parent)
            entry = result[parent]
            entry["router"] = [bit for bit in entry["router"] if bit in own["outputs"]]
            entry["unread"] = [bit for bit in entry["unread"] if bit in own["outputs"]]
            entry["unread"] += own["undriven"]
            entry["unit"] = {bit: reads for bit, reads in entry["unit"].items() if bit in own["outputs"]}
            for net in own["new_outputs"]:
                entry["unit"][net] = sorted(set(inside + reader for kind, reader, _ in readers.get(net, [])
                                                if kind == "unit"))
        nets_of = collections.defaultdict(list)   # (place, port bit) -> nets it drives
        for net, (kind, place, pin) in drivers.items():
            if kind == "unit":
                nets_of[(place, pin)].append(net)
        cell_nets = collections.defaultdict(list)  # cell of the parent -> nets it drives
        for net, (kind, place, pin) in drivers.items():
            if kind == "logic":
                cell_nets[place].append(net)

        def through_gates(net, seen):
            """Router output ports that a net reaches only through gates of
            the parent (a reset gate on a top-level ready), or None where it
            also reaches a unit or a register."""
            reached = set()
            for kind, reader, pin in readers.get(net, []):
                if kind == "port":
                    reached.add(pin)
                elif kind == "unit" or reader in seen or pin in REGISTER_INPUTS:
                    return None
                else:
                    seen.add(reader)
                    for out in cell_nets.get(reader, []):
                        further = through_gates(out, seen)
                        if further is None:
                            return None
                        reached |= further
            return reached
        for module, module_places in sorted(places.items()):
            router, unit, unread = [], {}, []
            for direction, bits in ports[module].values():
                if direction != "output":
                    continue
                for bit in bits:
                    kinds, reads = set(), set()
                    for place in module_places:
                        for net in nets_of.get((place, bit), []):
                            for kind, reader, pin in readers.get(net, []):
                                if kind == "port":
                                    kinds.add(parent_class.get(pin, "unread"))
                                    reads.update(parent_reads.get(pin, []))
                                    continue
                                # A gate of the top level that leads to the
                                # router's outputs alone keeps their budget
                                ends = through_gates(net, set()) if kind == "logic" and parent == top else None
                                if ends and all(parent_class.get(end) == "router" for end in ends):
                                    kinds.add("router")
                                    continue
                                kinds.add("unit")
                                if kind == "unit":
                                    reads.add(inside + reader)
                                else:
                                    reads.add(f"{parent_place} own logic" if inside else "top-level logic")
                    if "unit" in kinds:
                        unit[bit] = sorted(reads)
                    elif "router" in kinds:
                        router.append(bit)
                    else:
                        unread.append(bit)
            full_places = [inside + place for place in module_places]
            result[module] = {"places": full_places, "router": router, "unread": unread, "unit": unit}
            if holds_kept(text, modules, ports, module):
                module_class = {bit: "router" for bit in router}
                module_class.update({bit: "unread" for bit in unread})
                module_class.update({bit: "unit" for bit in unit})
                pending.append((module, full_places[0], module_class, dict(unit)))
    return result


def holds_kept(text, modules, ports, module):
    start, end = modules[module]
    names = "|".join(re.escape(name) for name in ports if name != module)
    return re.search(rf"^  (?:{names})\s", text[start:end], re.M) is not None


def classify(netlist, top):
    text, modules, ports = read_netlist(netlist)
    if top not in modules:
        sys.exit(f"ports.py: {netlist} has no module {top}")
    return classify_text(text, modules, ports, top)


def own_ports(text, modules, ports, module):
    """How MODULE's own logic, without its kept modules, meets them."""
    body, places, drivers, readers, instances = analyse_module(text, modules, ports, module)
    new_inputs, new_outputs = [], []
    for net, (kind, _, _) in drivers.items():
        reads = {reader[0] for reader in readers.get(net, [])}
        if kind == "unit" and "logic" in reads:
            new_inputs.append(net)
        elif kind == "logic" and "unit" in reads and "port" not in reads:
            new_outputs.append(net)
    inputs, outputs, undriven = [], [], []
    for name, (direction, bits) in ports[module].items():
        if direction == "input" and any(reader[0] == "logic" for bit in bits for reader in readers.get(bit, [])):
            inputs.append(name)
        elif direction == "output":
            driven = [bit for bit in bits if drivers.get(bit, ("none",))[0] == "logic"]
            if driven:
                outputs.append(name)
                undriven += [bit for bit in bits if bit not in driven]
    return {"inputs": inputs, "outputs": [bit for name in outputs for bit in ports[module][name][1]],
            "output_names": outputs, "new_inputs": sorted(new_inputs), "new_outputs": sorted(new_outputs),
            "undriven": undriven, "places": places, "instances": instances, "body": body}


def escape(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def unit_text(text, modules, ports, module):
    """The netlist of one unit for its own layout or timing: its module, or,
    where it holds kept modules, its own logic alone. Every net between the
    own logic and a kept module becomes a port of it, and its own ports
    that only kept modules use are left out."""
    start, end = modules[module]
    close = re.compile(r"^endmodule\b.*$", re.M).search(text, start)
    if not holds_kept(text, modules, ports, module):
        return text[start:close.end()] + "\n"
    own = own_ports(text, modules, ports, module)
    vectors = {name for name, (_, bits) in ports[module].items() if bits != [name]}
    for net in own["new_inputs"] + own["new_outputs"]:
        if re.sub(r"\[\d+\]$", "", net) in vectors:
            sys.exit(f"ports.py: {module}: {net}, a bit of a port, would become a port of its own")
    body = own["body"]
    header_end = body.find(";") + 1
    first = min(s for _, _, s, _ in own["instances"])
    new = set(own["new_inputs"]) | set(own["new_outputs"])
    keep_names = set(own["inputs"]) | set(own["output_names"])
    declarations = []
    for line in body[header_end:first].splitlines():
        decl = re.match(r"^\s*(input|output|inout|wire)\s+(?:\[\d+:\d+\]\s+)?(\\\S+\s|\w+)\s*;", line)
        if decl:
            name = clean(decl.group(2))
            if decl.group(1) != "wire" and name not in keep_names:
                continue
            if decl.group(1) == "wire" and name in new:
                continue
        declarations.append(line)
    cells = []
    position = first
    for s, e in sorted((s, e) for kind, _, s, e in own["instances"] if kind in ports and kind != module):
        cells.append(body[position:s])
        position = e
    cells.append(body[position:body.rindex("endmodule")])
    names = [escape(name) for name in ports[module] if name in keep_names]
    names += [escape(net) for net in own["new_inputs"] + own["new_outputs"]]
    header = f"module {module}(" + ", ".join(names) + ");"
    added = [f"  input {escape(net)};" for net in own["new_inputs"]]
    added += [f"  output {escape(net)};" for net in own["new_outputs"]]
    return "\n".join([header] + declarations + added) + "\n" + "".join(cells).rstrip() + "\nendmodule\n"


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
