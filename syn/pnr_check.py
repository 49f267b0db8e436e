#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

SLACK = re.compile(r"^(\w+) (setup|hold) (-?\d+\.\d+)$")
COUNT = re.compile(r"^(nets|unrouted) (\d+)$")
CLOCK_OUTPUT = re.compile(r"^clock_output (\S+)$")
MACRO_SLEW = re.compile(r"^macro_addr_slew (\d+\.\d+) (\S+)$")
DRV_HEAD = re.compile(r"^max (slew|capacitance)$")
DRV_COLUMNS = re.compile(r"^Pin\s+Limit\s+(Slew|Cap)\s+Slack$")
DRV_RULE = re.compile(r"^-+$")
DRV_ROW = re.compile(r"^(\S+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \(VIOLATED\)$")
SETUP_HEAD = re.compile(r"^Warning: There (?:are|is) (\d+) (.+?)\.$")
SETUP_ITEM = re.compile(r"^  (\S.*)$")
# the check_setup lists in which a gated clock output may stand
CLOCK_OUTPUT_LISTS = ("output ports missing set_output_delay", "unconstrained endpoints",
                      "unconstrained endpoint")
DRC_TYPE = re.compile(r"^violation type: (.+)$")
DRC_DETAIL = re.compile(r"^\s+(srcs:.*|bbox = .* on Layer .*)$")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")

CORNERS = ("slow", "fast")


class Check:

    def __init__(self):
        self.faults = []

    def fail(self, text):
        self.faults.append(text)

    def read(self, path):
        if not path.is_file():
            self.fail(f"missing report {path}")
            return None
        return path.read_text(errors="replace")


def signoff(check, path):
    text = check.read(path)
    slack = {}
    counts = {}
    clock_outputs = set()
    macro_slew = None
    if text is None:
        return slack, counts, clock_outputs, macro_slew
    for line in text.splitlines():
        if not line.strip():
            continue
        match = SLACK.match(line)
        if match:
            slack[(match[1], match[2])] = float(match[3])
            continue
        match = COUNT.match(line)
        if match:
            counts[match[1]] = int(match[2])
            continue
        match = CLOCK_OUTPUT.match(line)
        if match:
            clock_outputs.add(match[1])
            continue
        match = MACRO_SLEW.match(line)
        if match:
            macro_slew = (float(match[1]), match[2])
            continue
        check.fail(f"{path.name}: cannot parse '{line}'")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            value = slack.get((corner, kind))
            if value is None:
                check.fail(f"no {kind} slack at the {corner} corner")
            elif value < 0:
                check.fail(f"{kind} slack {value:.3f} ns at the {corner} corner")
    if "unrouted" not in counts or "nets" not in counts:
        check.fail(f"{path.name}: no routed net count")
    elif counts["unrouted"] != 0:
        check.fail(f"{counts['unrouted']} of {counts['nets']} nets unrouted")
    elif counts["nets"] == 0:
        check.fail("no signal nets in the final database")
    return slack, counts, clock_outputs, macro_slew


def drv(check, path):
    text = check.read(path)
    if text is None:
        return None
    violators = {"slew": [], "capacitance": []}
    kind = None
    for line in text.splitlines():
        if not line.strip() or DRV_COLUMNS.match(line) or DRV_RULE.match(line):
            continue
        match = DRV_HEAD.match(line)
        if match:
            kind = match[1]
            continue
        match = DRV_ROW.match(line)
        if kind and match:
            violators[kind].append((match[1], float(match[3]), float(match[2])))
            continue
        check.fail(f"{path.name}: cannot parse '{line}'")
    for kind, rows in violators.items():
        if rows:
            pin, value, limit = max(rows, key=lambda row: row[1] - row[2])
            check.fail(f"{path.name}: {len(rows)} max {kind} violations, worst {pin} "
                       f"{value:.2f} against {limit:.2f}")
    return violators


def router_drc(check, path):
    text = check.read(path)
    if text is None:
        return None
    violations = {}
    for line in text.splitlines():
        if not line.strip():
            continue
        match = DRC_TYPE.match(line)
        if match:
            violations[match[1]] = violations.get(match[1], 0) + 1
        elif not DRC_DETAIL.match(line):
            check.fail(f"{path.name}: cannot parse '{line}'")
    total = sum(violations.values())
    if total:
        kinds = ", ".join(f"{name} {count}" for name, count in sorted(violations.items()))
        check.fail(f"{total} router DRC violations ({kinds})")
    return total


def unconstrained(check, path, clock_outputs):
    text = check.read(path)
    if text is None:
        return
    heading = None
    listed = 0
    for line in text.splitlines() + ["Warning: There are 0 end."]:
        if not line.strip():
            continue
        match = SETUP_HEAD.match(line)
        if match:
            if heading and listed != heading[0]:
                check.fail(f"{path.name}: {heading[0]} {heading[1]}, {listed} listed")
            heading = (int(match[1]), match[2])
            listed = 0
            continue
        match = SETUP_ITEM.match(line)
        if heading and match:
            listed += 1
            if heading[1] in CLOCK_OUTPUT_LISTS and match[1] in clock_outputs:
                continue
            check.fail(f"{path.name}: {heading[1]}: {match[1]}")
            continue
        check.fail(f"{path.name}: cannot parse '{line}'")


def metrics(check, path, keys):
    text = check.read(path)
    if text is None:
        return {}
    try:
        data = json.loads(text)
    except json.JSONDecodeError as error:
        check.fail(f"{path.name}: {error}")
        return {}
    found = {}
    for key in keys:
        if key in data:
            found[key] = data[key]
        else:
            check.fail(f"{path.name}: no {key}")
    return found


def runtime(check, logs):
    total = 0.0
    check.read(logs / "6_report.log")
    for path in sorted(logs.glob("*.log")):
        if path.name.endswith(".tmp.log"):
            continue
        times = [ELAPSED.match(line) for line in path.read_text(errors="replace").splitlines()]
        times = [match for match in times if match]
        if not times:
            check.fail(f"{path.name}: no elapsed time")
        for match in times:
            total += int(match[1] or 0) * 3600 + int(match[2]) * 60 + float(match[3])
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flow-dir", required=True, type=Path)
    parser.add_argument("--design", required=True)
    parser.add_argument("--platform", default="ihp-sg13g2")
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()

    check = Check()
    tail = Path(args.platform) / args.design / args.variant
    reports = args.flow_dir / "reports" / tail
    logs = args.flow_dir / "logs" / tail

    check.read(reports / "6_finish.rpt")
    slack, counts, clock_outputs, macro_slew = signoff(check, reports / "6_signoff.rpt")
    violators = {corner: drv(check, reports / f"6_drv_{corner}.rpt") for corner in CORNERS}
    drc = router_drc(check, reports / "5_route_drc.rpt")
    unconstrained(check, reports / "6_check_setup.rpt", clock_outputs)
    route = metrics(check, logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    if route and drc is not None and route["detailedroute__route__drc_errors"] != drc:
        check.fail(f"router metric has {route['detailedroute__route__drc_errors']} DRC "
                   f"violations, the report {drc}")
    final = metrics(check, logs / "6_report.json",
                    ["finish__design__instance__count__stdcell",
                     "finish__design__instance__area"])
    seconds = runtime(check, logs)

    figures = [args.design]
    if final:
        figures.append(f"cells {final['finish__design__instance__count__stdcell']}")
        figures.append(f"area {final['finish__design__instance__area']:.0f} um2")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if (corner, kind) in slack:
                figures.append(f"{corner} {kind} {slack[(corner, kind)]:+.3f} ns")
    if drc is not None:
        figures.append(f"router DRC {drc}")
    for corner in CORNERS:
        if violators[corner] is not None:
            figures.append(f"{corner} max slew/cap violations {len(violators[corner]['slew'])}/"
                           f"{len(violators[corner]['capacitance'])}")
    if macro_slew:
        figures.append(f"macro address slew {macro_slew[0]:.3f} ns at {macro_slew[1]}")
    if "nets" in counts:
        figures.append(f"nets {counts['nets']} unrouted {counts.get('unrouted', '?')}")
    figures.append(f"runtime {seconds / 60:.0f} min")
    print("pnr: " + ", ".join(figures))

    for fault in check.faults:
        print(f"pnr: FAIL {fault}")
    if check.faults:
        return 1
    print("pnr: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
