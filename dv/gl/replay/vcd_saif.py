#!/usr/bin/env python3
"""Writes the net activity of a unit replay's VCD onto the cell outputs and input ports of its netlist."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from saif_rtl import INSTANCE, PIN, PORT, bits, liberty_outputs, unescape  # noqa: E402

CLOCK_PORT = "clk"


def netlist(path, outputs):
    """Input port bits and the cell output pin that drives each net."""
    ports = {}
    drivers = {}
    cell = None
    with open(path) as text:
        for line in text:
            match = PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                ports[unescape(name)] = (direction, None if msb is None else (int(msb), int(lsb)))
                continue
            match = INSTANCE.match(line)
            if match:
                cell = (match.group(1), unescape(match.group(2)))
                continue
            if cell is None:
                continue
            if line.startswith("  );"):
                cell = None
                continue
            match = PIN.match(line)
            if not match or match.group(1) not in outputs.get(cell[0], ()):
                continue
            widths = {name: width for name, (_, width) in ports.items() if width}
            nets = bits(match.group(2), widths)
            for index, net in enumerate(nets):
                if net is not None:
                    pin = f"{match.group(1)}\\[{len(nets) - 1 - index}\\]" if len(nets) > 1 else match.group(1)
                    drivers[net] = (cell[1], pin)
    inputs = []
    for name, (direction, width) in ports.items():
        if direction != "input" or name == CLOCK_PORT:
            continue
        if width:
            inputs.extend(f"{name}[{i}]" for i in range(min(width), max(width) + 1))
        else:
            inputs.append(name)
    return inputs, drivers


class Bit:
    __slots__ = ("value", "since", "t0", "t1", "tx", "tc")

    def __init__(self, value, time):
        self.value = value
        self.since = time
        self.t0 = self.t1 = self.tx = self.tc = 0

    def close(self, time):
        span = time - self.since
        if self.value == "0":
            self.t0 += span
        elif self.value == "1":
            self.t1 += span
        else:
            self.tx += span
        self.since = time

    def change(self, value, time):
        if value == self.value:
            return
        self.close(time)
        if {value, self.value} == {"0", "1"}:
            self.tc += 1
        self.value = value


def read_vcd(path, scope):
    """Activity of every bit in the scope, from the first to the last time of the file."""
    names = {}
    level = []
    time = None
    start = None
    state = {}
    with open(path) as vcd:
        for line in vcd:
            if line.startswith("$scope"):
                level.append(line.split()[2])
            elif line.startswith("$upscope"):
                level.pop()
            elif line.startswith("$var") and ".".join(level) == scope:
                fields = line.split()
                width, code, name = int(fields[2]), fields[3], fields[4].lstrip("\\")
                if width == 1:
                    names.setdefault(code, []).append([name])
                else:
                    msb, lsb = (int(x) for x in fields[5].strip("[]").split(":"))
                    step = -1 if msb >= lsb else 1
                    names.setdefault(code, []).append([f"{name}[{i}]" for i in range(msb, lsb + step, step)])
            elif line[0] == "#":
                time = int(line[1:])
                if start is None:
                    start = time
            elif line[0] in "01xzXZ":
                code = line[1:].strip()
                if code in names:
                    value = line[0].lower()
                    bit = state.get(code)
                    if bit is None:
                        state[code] = [Bit(value, time)]
                    else:
                        bit[0].change(value, time)
            elif line[0] in "bB":
                value, code = line[1:].split()
                if code in names:
                    width = len(names[code][0])
                    value = value.lower().rjust(width, "0" if value[0] in "01" else value[0])
                    bit = state.get(code)
                    if bit is None:
                        state[code] = [Bit(v, time) for v in value]
                    else:
                        for one, v in zip(bit, value):
                            one.change(v, time)
    if start is None:
        sys.exit(f"vcd_saif: no time in {path}")
    activity = {}
    for code, groups in names.items():
        for one in state.get(code, []):
            one.close(time)
        for group in groups:
            for name, one in zip(group, state.get(code, [])):
                activity[name] = one
    return activity, time - start


def saif_text(one):
    return f"(T0 {one.t0}) (T1 {one.t1}) (TX {one.tx}) (TC {one.tc}) (IG 0)"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--liberty", action="append", required=True)
    parser.add_argument("--scope", default="kmap_replay_tb.u_unit", help="instance of the netlist in the VCD")
    parser.add_argument("vcd")
    parser.add_argument("saif")
    args = parser.parse_args()

    inputs, drivers = netlist(args.netlist, liberty_outputs(args.liberty))
    if not drivers:
        sys.exit(f"vcd_saif: no cell output in {args.netlist}")
    activity, duration = read_vcd(args.vcd, args.scope)
    if not activity:
        sys.exit(f"vcd_saif: no net of {args.scope} in {args.vcd}")

    ports = pins = unknown = 0
    with open(args.saif, "w") as saif:
        saif.write('(SAIFILE\n(SAIFVERSION "2.0")\n(DIRECTION "backward")\n(PROGRAM_NAME "vcd_saif")\n')
        saif.write(f"(DIVIDER / )\n(TIMESCALE 1 ps)\n(DURATION {duration})\n")
        saif.write(" (INSTANCE kmap_replay_tb\n  (INSTANCE u_unit\n   (NET\n")
        for name in inputs:
            if name in activity:
                saif.write(f"    ({name.replace('[', chr(92) + '[').replace(']', chr(92) + ']')} "
                           f"{saif_text(activity[name])})\n")
                ports += 1
        saif.write("   )\n")
        for net, (instance, pin) in drivers.items():
            if net in activity:
                one = activity[net]
                saif.write(f"   (INSTANCE {instance} (NET ({pin} {saif_text(one)})))\n")
                pins += 1
                unknown += one.tx > 0
        saif.write("  )\n )\n)\n")
    print(f"vcd_saif: {ports} of {len(inputs)} input port bits, {pins} of {len(drivers)} cell outputs, "
          f"{unknown} of them unknown for a while, over {duration} ps")


if __name__ == "__main__":
    main()
