#!/usr/bin/env python3
"""Write a netlist with every ASAP7 cell replaced by the gates and UDPs of its model."""

import argparse
import re
import sys

PRIMITIVE = re.compile(r"^\s*(\w+)\s*\((.*)\);\s*$")
HEADER = re.compile(r"^module (\w+) \((.*)\);")
INSTANCE = re.compile(r"^  (\S+) (\\\S+ |\S+) \($")
PIN = re.compile(r"^    \.(\w+)\((.*)\),?$")


# Function part of each cell model: its ports, its own nets and its gates. The timing part only
# feeds the timing checks, which Icarus skips without -gspecify, and its delayed_ nets then follow
# the pins they delay.
def read_cells(paths):
    cells = {}
    for path in paths:
        with open(path) as file:
            lines = file.read().splitlines()
        name = None
        for line in lines:
            header = HEADER.match(line)
            if header:
                name = header.group(1)
                ports = [port.strip() for port in header.group(2).split(",")]
                cells[name] = {"ports": ports, "outputs": [], "nets": [], "gates": []}
                section = None
                continue
            if name is None:
                continue
            text = line.strip()
            if text == "// Function":
                section = "function"
            elif text == "// Timing" or text == "endmodule":
                section = None
                if text == "endmodule":
                    name = None
            elif section is None and text.startswith("output "):
                cells[name]["outputs"] += [net.strip() for net in text[7:].rstrip(";").split(",")]
            elif section == "function" and text.startswith("wire "):
                cells[name]["nets"] += [net.strip() for net in text[5:].rstrip(";").split(",")]
            elif section == "function" and text:
                gate = PRIMITIVE.match(text)
                if not gate:
                    sys.exit(f"inline_cells: cannot read '{text}' in {name}")
                terminals = [re.sub(r"^delayed_", "", term.strip()) for term in gate.group(2).split(",")]
                cells[name]["gates"].append((gate.group(1), terminals))
    return cells


def local_name(instance, net):
    return "\\" + instance.strip().lstrip("\\") + "/" + net + " "


def inline(netlist, cells, output):
    counts = {"cells": 0, "gates": 0}
    lines = iter(netlist.splitlines())
    notifier = "\\gls/notifier "
    header = False
    for line in lines:
        match = INSTANCE.match(line)
        if not match or match.group(1) not in cells:
            output.write(line + "\n")
            header = header or line.startswith("module ")
            if header and line.endswith(");"):
                output.write(f"  reg {notifier};\n")
                header = False
            continue

        cell = cells[match.group(1)]
        instance = match.group(2)
        pins = {}
        for pin_line in lines:
            if pin_line.strip() == ");":
                break
            pin = PIN.match(pin_line)
            if not pin:
                sys.exit(f"inline_cells: cannot read '{pin_line}' of {instance}")
            pins[pin.group(1)] = pin.group(2)

        # An open output drives a net of its own and an open input floats, as on a module port.
        names = {"notifier": notifier, "1'b0": "1'b0", "1'b1": "1'b1"}
        for port in cell["ports"]:
            if pins.get(port, "") != "":
                names[port] = pins[port]
            elif port in cell["outputs"]:
                names[port] = local_name(instance, port)
                output.write(f"  wire {names[port]};\n")
            else:
                names[port] = "1'bz"
        for net in cell["nets"]:
            names[net] = local_name(instance, net)
            output.write(f"  wire {names[net]};\n")
        for kind, terminals in cell["gates"]:
            output.write(f"  {kind} ({', '.join(names[term] for term in terminals)});\n")
            counts["gates"] += 1
        counts["cells"] += 1
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("models", nargs="+")
    args = parser.parse_args()

    cells = read_cells(args.models)
    with open(args.netlist) as file:
        netlist = file.read()
    with open(args.output, "w") as output:
        counts = inline(netlist, cells, output)
    print(f"inline_cells: {counts['cells']} cells as {counts['gates']} gates and UDPs")


if __name__ == "__main__":
    main()
