#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict

TARGET = 90.0


def read_points(path):
    lines = defaultdict(lambda: [0, 0])
    users = defaultdict(int)
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                sys.exit("%s:%d: cannot parse line" % (path, number))
            fields = dict(f.split("\x02", 1) for f in match.group(1).split("\x01") if f)
            count = int(match.group(2))
            kind = fields.get("t")
            if kind == "user":
                # a module specialized by its parameters carries a suffix (kmap_rmw_cov__C1)
                module = fields["page"].split("/", 1)[1].split("__", 1)[0]
                users["%s.%s" % (module, fields["o"])] += count
            elif kind in ("line", "branch"):
                key = (fields["f"], int(fields["l"]), fields["n"], kind, fields["o"], fields.get("S", ""))
                lines[key][0] += count
                lines[key][1] = 1
            else:
                sys.exit("%s:%d: unknown point type %s" % (path, number, kind))
    return lines, users


def read_exclusions(path):
    excluded = {}
    with open(path) as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", line)
            if not match:
                sys.exit("%s:%d: want file:line[-line] and a reason" % (path, number))
            first = int(match.group(2))
            last = int(match.group(3) or first)
            for place in range(first, last + 1):
                excluded[(match.group(1), place)] = match.group(4)
    return excluded


def declared_points(sources):
    points = []
    for source in sources:
        module = None
        with open(source) as text:
            for line in text:
                found = re.match(r"module\s+(\w+)", line)
                if found:
                    module = found.group(1)
                found = re.match(r"\s*(c_\w+)\s*:", line)
                if found:
                    points.append("%s.%s" % (module, found.group(1)))
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--cover", nargs="+", required=True, help="sources of the cover points")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("rtl", nargs="+", help="RTL files")
    args = parser.parse_args()

    lines, users = read_points(args.data)
    excluded = read_exclusions(args.exclusions)
    with open(args.known) as text:
        known = {line.split()[0] for line in text if line.strip() and not line.startswith("#")}
    rtl = sorted(args.rtl)

    # line and branch points of the RTL, one per place whatever the instance
    per_file = defaultdict(lambda: [0, 0, 0, 0, 0])
    for (name, place, _, kind, _, _), (count, _) in lines.items():
        if not name.startswith("rtl/"):
            continue
        figure = per_file[name]
        if (name, place) in excluded:
            figure[4] += 1
            continue
        column = 0 if kind == "line" else 2
        figure[column + 1] += 1
        if count:
            figure[column] += 1

    failed = False
    for name in rtl:
        if name not in per_file:
            print("%-32s no line or branch point" % name[4:])

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print("%-32s %14s %14s %9s %8s" % ("file", "lines", "branches", "total", "excluded"))
    sums = [0, 0, 0, 0, 0]
    for name in sorted(per_file):
        figure = per_file[name]
        sums = [a + b for a, b in zip(sums, figure)]
        print("%-32s %6d/%-7d %6d/%-7d %8.1f%% %8d" % (
            name[4:], figure[0], figure[1], figure[2], figure[3],
            percent(figure[0] + figure[2], figure[1] + figure[3]), figure[4]))
    total = percent(sums[0] + sums[2], sums[1] + sums[3])
    print("%-32s %6d/%-7d %6d/%-7d %8.1f%% %8d" % ("total", sums[0], sums[1], sums[2], sums[3], total, sums[4]))
    print("lines %.1f%%, branches %.1f%%" % (percent(sums[0], sums[1]), percent(sums[2], sums[3])))

    missed = []
    if total < TARGET:
        missed.append("total")
        print("MISS  total %.1f%% below %.0f%%%s" % (total, TARGET, " (known issue)" if "total" in known else ""))

    points = declared_points(args.cover)
    hit = 0
    for point in points:
        if point not in users:
            print("  missing  %s (not in the coverage data)" % point)
            failed = True
        elif users[point]:
            hit += 1
        else:
            missed.append(point)
            print("MISS  %s%s" % (point, " (known issue)" if point in known else ""))
    print("cover points: %d of %d hit" % (hit, len(points)))

    unknown = [point for point in missed if point not in known]
    if failed or unknown:
        sys.exit(1)


if __name__ == "__main__":
    main()
