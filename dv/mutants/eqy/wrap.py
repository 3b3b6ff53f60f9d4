#!/usr/bin/env python3
"""Write a wrapper with plain ports around a module with interface ports, so
that the equivalence tools can take it as the top: every signal of every
interface port becomes a port named <port>_<signal>."""
import re
import sys


def interface_signals(path):
    text = re.sub(r"//[^\n]*", "", open(path).read())
    body = text.split(";", 1)[1]
    signals = {}
    modports = {}
    for statement in body.split(";"):
        statement = " ".join(statement.split())
        found = re.match(r"modport (\w+)\s*\((.*)\)", statement)
        if found:
            modports[found.group(1)] = [tuple(item.split())
                                        for item in found.group(2).split(",")]
            continue
        found = re.match(r"(logic|[\w:]+_t|[\w:]+_e)\s*(\[[^\]]*\])?\s*(\w+)$", statement)
        if found:
            signals[found.group(3)] = f"{found.group(1)} {found.group(2) or ''}".strip()
    return signals, modports


def main():
    module_path, top, out_path = sys.argv[1:4]
    text = open(module_path).read()
    header = re.search(r"module\s+(\w+)(.*?)\);", text, re.S)
    name = header.group(1)
    ports = []
    plain = []
    for line in header.group(2).splitlines():
        line = line.split("//")[0].strip().rstrip(",")
        found = re.match(r"(hu_\w+_if)\.(\w+)\s+(\w+)$", line)
        if found:
            ports.append(found.groups())
        elif re.match(r"(input|output)\b", line):
            plain.append(line)
    lines = [f"module {top}", "  import hu_pkg::*;", "  import hu_own_pkg::*;",
             "  import hu_build_pkg::*;", "("]
    body = []
    for interface, modport, port in ports:
        signals, modports = interface_signals(f"rtl/if/{interface}.sv")
        body.append(f"  {interface} {port} ();")
        for direction, signal in modports[modport]:
            plain.append(f"{direction} {signals[signal]} {port}_{signal}")
            if direction == "input":
                body.append(f"  assign {port}.{signal} = {port}_{signal};")
            else:
                body.append(f"  assign {port}_{signal} = {port}.{signal};")
    lines.append(",\n".join(f"    {p}" for p in plain))
    lines.append(");")
    lines += body
    lines.append(f"  {name} u_dut (.*);")
    lines.append("endmodule")
    open(out_path, "w").write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
