#!/usr/bin/env python3
"""Maps the activity of an RTL simulation onto the stage netlist of make synth."""

import argparse
import re
import sys

INSTANCE = re.compile(r"^  (\S+) (\\\S+ |\S+) \($")
PIN = re.compile(r"^    \.(\w+)\((.*)\),?$")
PORT = re.compile(r"^  (input|output) (?:\[(\d+):(\d+)\] )?(\\\S+ |\S+);$")
ACTIVITY = re.compile(r"^\s*\((\S+) (\(T0 .*\))\)$")
CONSTANT = re.compile(r"^(\d+)'[bhd][0-9a-fA-FxzXZ_]+$")

# cells whose outputs take the simulated activity: flops, latches, clock
# gates and memory macros
STATE_CELL = re.compile(r"^(sg13g2_s?df|sg13g2_dl|sg13g2_lgcp|RM_IHPSG13_)")

# OpenSTA gives a tie cell output the default activity of an input, so the
# constants are written with no toggle.
TIE_CELL = {"sg13g2_tiehi": ("L_HI", 1), "sg13g2_tielo": ("L_LO", 0)}
CLOCK_PORT = re.compile(r"^(clk|gclk_\w+)$")


def liberty_outputs(paths):
    outputs = {}
    for path in paths:
        cell = None
        name = None
        with open(path) as liberty:
            for line in liberty:
                match = re.match(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    outputs.setdefault(cell, set())
                    continue
                match = re.match(r"^\s*(?:pin|bus)\s*\(\s*\"?(\w+)", line)
                if match:
                    name = match.group(1)
                    continue
                if cell and name and re.match(r"^\s*direction\s*:\s*\"?output", line):
                    outputs[cell].add(name)
    return outputs


def unescape(text):
    text = text.strip()
    return text[1:] if text.startswith("\\") else text


def bits(expr, widths):
    """Net names of a pin connection, most significant bit first."""
    expr = expr.strip()
    if expr.startswith("{"):
        parts = []
        for part in re.findall(r"\\\S+ |[^,{}\s][^,{}]*", expr[1:-1]):
            parts.extend(bits(part, widths))
        return parts
    if CONSTANT.match(expr):
        return [None] * int(CONSTANT.match(expr).group(1))
    name = unescape(expr)
    if name in widths:
        msb, lsb = widths[name]
        step = -1 if msb >= lsb else 1
        return [f"{name}[{i}]" for i in range(msb, lsb + step, step)]
    return [name]


def netlist(path, outputs):
    ports = {}
    drivers = {}
    ties = []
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
                if cell[0] in TIE_CELL:
                    ties.append((cell[1],) + TIE_CELL[cell[0]])
                continue
            if cell is None:
                continue
            if line.startswith("  );"):
                cell = None
                continue
            match = PIN.match(line)
            if not match or not STATE_CELL.match(cell[0]) or match.group(1) not in outputs.get(cell[0], ()):
                continue
            pin = match.group(1)
            widths = {name: width for name, (_, width) in ports.items() if width}
            nets = bits(match.group(2), widths)
            for index, net in enumerate(nets):
                if net is None:
                    continue
                pin_name = f"{pin}\\[{len(nets) - 1 - index}\\]" if len(nets) > 1 else pin
                drivers[net] = (cell[0], cell[1], pin_name)
    return ports, drivers, ties


def saif_key(scope, name):
    return ".".join(scope + [name.replace("\\[", "[").replace("\\]", "]")])


def rtl_activity(path, scope_pattern, stages):
    """Activity per stage, keyed by the hierarchical name inside the stage."""
    roots = {tuple(scope_pattern.replace("%d", str(stage)).split("/")): stage for stage in range(stages)}
    activity = [dict() for _ in range(stages)]
    header = []
    scope = []
    stage = None
    depth = 0
    in_net = False
    with open(path) as saif:
        for line in saif:
            text = line.strip()
            if text.startswith("(INSTANCE "):
                scope.append(text.split(" ", 1)[1])
                if stage is None and tuple(scope) in roots:
                    stage = roots[tuple(scope)]
                    depth = len(scope)
            elif text == "(NET":
                in_net = True
            elif text == ")":
                if in_net:
                    in_net = False
                elif scope:
                    if stage is not None and len(scope) == depth:
                        stage = None
                    scope.pop()
            elif in_net:
                if stage is not None:
                    match = ACTIVITY.match(line)
                    if match:
                        activity[stage][saif_key(scope[depth:], match.group(1))] = match.group(2)
            elif not scope and re.match(r"^\((DURATION|TIMESCALE|DIVIDER) ", text):
                header.append(text)
    return header, activity


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--liberty", action="append", required=True)
    parser.add_argument("--scope", required=True, help="instance path of stage %%d in the file, / between levels")
    parser.add_argument("--stages", type=int, default=8)
    parser.add_argument("--name", default="kmap_stage", help="instance path of each stage in the file written")
    parser.add_argument("path_in")
    parser.add_argument("path_out")
    args = parser.parse_args()

    ports, drivers, ties = netlist(args.netlist, liberty_outputs(args.liberty))
    if not drivers:
        sys.exit(f"saif_rtl: no register output found in {args.netlist}")
    header, activity = rtl_activity(args.path_in, args.scope, args.stages)
    duration = [int(line.split()[1].rstrip(")")) for line in header if line.startswith("(DURATION")]
    if not duration:
        sys.exit(f"saif_rtl: no DURATION in {args.path_in}")

    inputs = []
    for name, (direction, width) in ports.items():
        if direction != "input" or CLOCK_PORT.match(name):
            continue
        if width:
            msb, lsb = width
            inputs.extend(f"{name}[{i}]" for i in range(min(msb, lsb), max(msb, lsb) + 1))
        else:
            inputs.append(name)

    kinds = {}
    for net, (cell, _, _) in drivers.items():
        kind = "clock gate" if "lgcp" in cell else "macro" if cell.startswith("RM_") else "register"
        kinds.setdefault(kind, []).append(net)

    scope_out = args.name.split("/")
    with open(args.path_out, "w") as saif:
        saif.write('(SAIFILE\n(SAIFVERSION "2.0")\n(DIRECTION "backward")\n(PROGRAM_NAME "saif_rtl")\n')
        for line in header:
            saif.write(line + "\n")
        saif.write(" (INSTANCE stages\n")
        for stage in range(args.stages):
            found = activity[stage]
            if not found:
                sys.exit(f"saif_rtl: no activity of stage {stage} ({args.scope % stage}) in {args.path_in}")
            saif.write(f"  (INSTANCE {args.scope.replace('/', '.') % stage}\n")
            for level in scope_out:
                saif.write(f"   (INSTANCE {level}\n")
            saif.write("    (NET\n")
            annotated_inputs = 0
            for name in inputs:
                if name in found:
                    saif.write(f"     ({name.replace('[', chr(92) + '[').replace(']', chr(92) + ']')} {found[name]})\n")
                    annotated_inputs += 1
            saif.write("    )\n")
            counts = {}
            for kind, nets in kinds.items():
                counts[kind] = 0
                for net in nets:
                    if net in found:
                        _, instance, pin = drivers[net]
                        saif.write(f"    (INSTANCE {instance} (NET ({pin} {found[net]})))\n")
                        counts[kind] += 1
            for instance, pin, level in ties:
                high = duration[0] if level else 0
                saif.write(f"    (INSTANCE {instance} (NET ({pin} (T0 {duration[0] - high}) (T1 {high}) "
                           "(TZ 0) (TX 0) (TB 0) (TC 0))))\n")
            for _ in scope_out:
                saif.write("   )\n")
            saif.write("  )\n")
            print(f"saif_rtl: stage {stage}: input ports {annotated_inputs} of {len(inputs)} bits, "
                  + ", ".join(f"{kind} outputs {counts[kind]} of {len(kinds[kind])}" for kind in sorted(kinds))
                  + f", tie cell outputs {len(ties)}")
        saif.write(" )\n)\n")


if __name__ == "__main__":
    main()
