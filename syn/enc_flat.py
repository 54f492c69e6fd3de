#!/usr/bin/env python3
"""Encoder layout wrappers

Writes syn/sqb_enc_<unit>_flat.sv for one encoder layout unit from the encoder top: the unit's
modules are wired to each other as the top wires them, and every interface signal that crosses the
unit's edge becomes a flat port. Run it again whenever an interface or a module header changes.
"""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl" / "enc"

# Layout units and the top's instances that each holds
UNITS = {
    "host": ["u_regs", "u_ctrl"],
    "dma": ["u_dma_rd", "u_dma_wr", "u_srcbuf", "u_side"],
    "window": ["u_refwin", "u_mc"],
    "intra": ["u_intra"],
    "decide": ["u_decide"],
    "tq": ["u_tq"],
    "coder": ["u_cavlc", "u_stream"],
}

TITLES = {
    "host": "Encoder host port and frame control",
    "dma": "Encoder DMA and fetch buffers",
    "window": "Encoder reference window and motion compensation",
    "intra": "Encoder intra prediction",
    "decide": "Encoder mode decision",
    "tq": "Encoder transform unit",
    "coder": "Encoder entropy coder and stream writer",
}


def strip_comments(text):
    return re.sub(r"//[^\n]*", "", text)


def read_interface(name):
    """Return the signal types and the direction of each signal in each modport."""
    text = strip_comments((RTL / f"{name}.sv").read_text())
    body = text.split(f"interface {name};", 1)[1].split("endinterface", 1)[0]
    signals = {}
    modports = {}
    for statement in body.split(";"):
        statement = " ".join(statement.split())
        if not statement or statement.startswith("import "):
            continue
        if statement.startswith("modport "):
            match = re.match(r"modport (\w+)\s*\((.*)\)$", statement)
            if not match:
                sys.exit(f"enc_flat: cannot read modport in {name}: {statement}")
            direction = None
            entries = {}
            for item in match.group(2).split(","):
                words = item.split()
                if words[0] in ("input", "output"):
                    direction = words[0]
                    words = words[1:]
                entries[words[0]] = direction
            modports[match.group(1)] = entries
            continue
        match = re.match(r"(.*?)\s*(\w+)$", statement)
        if not match:
            sys.exit(f"enc_flat: cannot read declaration in {name}: {statement}")
        signals[match.group(2)] = match.group(1)
    return signals, modports


def read_module(name):
    """Return the plain ports and the interface ports of a module header."""
    text = strip_comments((RTL / f"{name}.sv").read_text())
    header = re.search(r"module\s+" + name + r"\b.*?\(\s*(input|output|sqb_)(.*?)\);", text, re.S)
    port_text = header.group(1) + header.group(2)
    plain = []
    interfaces = {}
    for item in port_text.split(","):
        item = " ".join(item.split())
        match = re.match(r"(sqb_enc_\w+_if)\.(\w+) (\w+)$", item)
        if match:
            interfaces[match.group(3)] = (match.group(1), match.group(2))
            continue
        match = re.match(r"(input|output) (.*?)\s*(\w+)$", item)
        if not match:
            sys.exit(f"enc_flat: cannot read port of {name}: {item}")
        plain.append((match.group(1), match.group(2), match.group(3)))
    return plain, interfaces


def read_top():
    """Return the top's interface instances and each module instance with its connections."""
    text = strip_comments((RTL / "sqb_enc_top.sv").read_text())
    interfaces = dict(
        (instance, kind) for kind, instance in re.findall(r"^\s*(sqb_enc_\w+_if)\s+(\w+)\s*\(\)", text, re.M)
    )
    instances = {}
    for module, instance, body in re.findall(r"^\s*(sqb_enc_\w+)\s+(u_\w+)\s*\((.*?)\);", text, re.M | re.S):
        instances[instance] = (module, dict(re.findall(r"\.(\w+)\s*\(\s*(\w+)\s*\)", body)))
    return interfaces, instances


def build(unit):
    top_interfaces, instances = read_top()
    members = UNITS[unit]

    # Collect the readers and drivers of every interface signal over the whole top
    drivers = {}
    readers = {}
    modules = {}
    for instance, (module, connections) in instances.items():
        plain, ports = read_module(module)
        modules[instance] = (module, plain, ports, connections)
        for port, (kind, modport) in ports.items():
            bundle = connections[port]
            _, modports = read_interface(kind)
            for signal, direction in modports[modport].items():
                table = drivers if direction == "output" else readers
                table.setdefault((bundle, signal), set()).add(instance)

    # Choose the flat ports at the unit's edge
    used = []
    for instance in members:
        _, _, ports, connections = modules[instance]
        for port in ports:
            if connections[port] not in used:
                used.append(connections[port])
    edge = []
    for bundle in used:
        signals, _ = read_interface(top_interfaces[bundle])
        for signal, declared in signals.items():
            inside_drivers = drivers.get((bundle, signal), set()) & set(members)
            inside_readers = readers.get((bundle, signal), set()) & set(members)
            outside_readers = readers.get((bundle, signal), set()) - set(members)
            if inside_readers and not inside_drivers:
                edge.append(("input", declared, bundle, signal))
            elif inside_drivers and (outside_readers or not inside_readers):
                edge.append(("output", declared, bundle, signal))
    return used, edge, [(instance, modules[instance]) for instance in members], top_interfaces


def write(unit):
    used, edge, members, top_interfaces = build(unit)
    lines = [f"// {TITLES[unit]} with flat ports (written by syn/enc_flat.py)", ""]
    lines += [f"module sqb_enc_{unit}_flat", "  import sqb_enc_pkg::*;", "("]
    ports = ["input logic clk", "input logic rst_n"]
    groups = []
    for instance, (module, plain, _, _) in members:
        group = [f"{direction} {kind} {name}" for direction, kind, name in plain if name not in ("clk", "rst_n")]
        if group:
            groups.append((f"Ports of {module}", group))
    for bundle in used:
        group = [f"{direction} {kind} {bundle}_{signal}" for direction, kind, name, signal in
                 [(d, k, b, s) for d, k, b, s in edge if b == bundle]]
        if group:
            groups.append((f"{bundle} interface", group))
    body = [[f"    {port}" for port in ports]]
    for label, group in groups:
        body.append([f"    // {label}"] + [f"    {port}" for port in group])
    flat = []
    for index, block in enumerate(body):
        for position, line in enumerate(block):
            last = index == len(body) - 1 and position == len(block) - 1
            flat.append(line + ("" if last or line.lstrip().startswith("//") else ","))
        if index != len(body) - 1:
            flat.append("")
    lines += flat + [");", ""]

    lines.append("  // Bundles of the unit")
    for bundle in used:
        lines.append(f"  {top_interfaces[bundle]} {bundle} ();")
    lines.append("")

    inputs = [(bundle, signal) for direction, _, bundle, signal in edge if direction == "input"]
    if inputs:
        lines.append("  // Drive the inputs at the edge")
        for bundle, signal in inputs:
            lines.append(f"  assign {bundle}.{signal} = {bundle}_{signal};")
        lines.append("")

    for instance, (module, plain, ports, connections) in members:
        lines.append(f"  {module} {instance} (")
        names = [name for _, _, name in plain]
        items = [f".{name}({name})" for name in names] + [f".{port}({connections[port]})" for port in ports]
        lines += [f"      {item}{',' if position < len(items) - 1 else ''}" for position, item in enumerate(items)]
        lines += ["  );", ""]

    outputs = [(bundle, signal) for direction, _, bundle, signal in edge if direction == "output"]
    if outputs:
        lines.append("  // Return the outputs at the edge")
        for bundle, signal in outputs:
            lines.append(f"  assign {bundle}_{signal} = {bundle}.{signal};")
    lines.append("endmodule")

    path = ROOT / "syn" / f"sqb_enc_{unit}_flat.sv"
    path.write_text("\n".join(lines) + "\n")
    subprocess.run(["verible-verilog-format", "--inplace", "--column_limit", "100", str(path)], check=True)
    print(f"enc_flat: wrote {path.relative_to(ROOT)} ({len(edge)} interface ports)")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("units", nargs="*", help="layout units (all when none is given)")
    args = parser.parse_args()
    for unit in args.units or UNITS:
        if unit not in UNITS:
            sys.exit(f"enc_flat: no layout unit {unit}; the units are {', '.join(UNITS)}")
        write(unit)


if __name__ == "__main__":
    main()
