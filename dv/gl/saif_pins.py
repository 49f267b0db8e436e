#!/usr/bin/env python3
"""Moves the net activity of the flattened stage netlist onto cell output pins."""

import argparse
import re
import sys

INSTANCE = re.compile(r"^  (sg13g2_\w+) (\\\S+ |\S+) \($")
PIN = re.compile(r"^    \.(\w+)\((.*)\),?$")
NET = re.compile(r"^\s*\((\S+) (\(T0 .*\))\)$")


def output_pins(cells_path):
    outputs = {}
    module = None
    with open(cells_path) as cells:
        for line in cells:
            match = re.match(r"^module (\w+)\(", line)
            if match:
                module = match.group(1)
                outputs[module] = set()
            match = re.match(r"^\s*output (\w+);", line)
            if match and module:
                outputs[module].add(match.group(1))
    return outputs


# Verilator traces no name with a leading underscore, so the nets of the
# synthesized netlist (_123_) become n_123_ and the nodes inside the cell
# models get a leading underscore.
TOKEN = re.compile(r"\\(\S+) |(?<![\w$\\])(_\d+_)(?!\w)")
INTERNAL = re.compile(r".*\.(_\d+_|IQN?)$")


def traced_name(match):
    if match.group(2):
        return "n" + match.group(2)
    name = match.group(1)
    if INTERNAL.match(name) and not name.startswith("_"):
        name = "_" + name
    return "\\" + name + " "


def rename_netlist(path_in, path_out):
    with open(path_in) as netlist_in, open(path_out, "w") as netlist_out:
        for line in netlist_in:
            netlist_out.write(TOKEN.sub(traced_name, line))


def net_name(text):
    text = text.strip()
    if text.startswith("\\"):
        text = text[1:]
    if re.fullmatch(r"_\d+_", text):
        text = "n" + text
    return text


def drivers(netlist_path, outputs):
    driver = {}
    cell = None
    with open(netlist_path) as netlist:
        for line in netlist:
            match = INSTANCE.match(line)
            if match:
                cell = (match.group(1), net_name(match.group(2)))
                continue
            if cell is None:
                continue
            if line.startswith("  );"):
                cell = None
                continue
            match = PIN.match(line)
            # the clock gate is simulated as an instance and keeps its own pins
            if match and cell[0] in outputs and match.group(1) in outputs[cell[0]]:
                net = net_name(match.group(2))
                if net and "'" not in net:
                    driver[net] = (cell[1], match.group(1))
    return driver


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--names", action="store_true", help="rename the flattened netlist for tracing")
    parser.add_argument("--netlist")
    parser.add_argument("--cells")
    parser.add_argument("--scope", help="instance name of the stage module in the file")
    parser.add_argument("path_in")
    parser.add_argument("path_out")
    args = parser.parse_args()
    if args.names:
        rename_netlist(args.path_in, args.path_out)
        return

    driver = drivers(args.netlist, output_pins(args.cells))
    if not driver:
        sys.exit(f"saif_pins: no cell output found in {args.netlist}")

    opened = []
    moved = {}
    in_stage_nets = False
    wrapped = False
    stages = 0
    with open(args.path_in) as saif_in, open(args.path_out, "w") as saif_out:
        for line in saif_in:
            text = line.strip()
            if text.startswith("(INSTANCE "):
                # OpenSTA reads one top instance, and every stage model is one here
                if not opened and not wrapped:
                    saif_out.write(" (INSTANCE stages\n")
                    wrapped = True
                opened.append(("instance", text.split(" ", 1)[1]))
            elif text == "(NET":
                opened.append(("net", None))
                in_stage_nets = len(opened) >= 2 and opened[-2] == ("instance", args.scope)
            elif text == ")" and not opened and wrapped:
                saif_out.write(" )\n")
                wrapped = False
            elif text == ")" and opened:
                kind, _ = opened.pop()
                if kind == "net" and in_stage_nets:
                    saif_out.write(line)
                    for (instance, pin), activity in moved.items():
                        saif_out.write(f"    (INSTANCE {instance} (NET ({pin} {activity})))\n")
                    stages += 1
                    moved = {}
                    in_stage_nets = False
                    continue
            elif in_stage_nets:
                match = NET.match(line)
                if match:
                    name = match.group(1).replace("\\", "")
                    if name in driver:
                        moved[driver[name]] = match.group(2)
            saif_out.write(line)

    if not stages:
        sys.exit(f"saif_pins: no instance {args.scope} in {args.path_in}")
    print(f"saif_pins: {stages} instances of {args.scope}, {len(driver)} cell outputs in the netlist")


if __name__ == "__main__":
    main()
