#!/usr/bin/env python3

import re
import sys

UNITS = ["kmap_csr", "kmap_prs", "kmap_dep", "kmap_stage"]


def read(path):
    try:
        with open(path) as file:
            return file.read()
    except OSError:
        sys.exit(f"summary: {path} missing")


def find(pattern, text, path):
    match = re.search(pattern, text, re.M)
    if not match:
        sys.exit(f"summary: no '{pattern}' in {path}")
    return match.group(1)


def stat(path):
    text = read(path)
    cells = int(find(r"^\s+(\d+)\s+\S+\s+cells$", text, path))
    area = float(find(r"^\s+Chip area for module '\\\S+': ([0-9.]+)$", text, path))
    boxes = {name: int(count) for count, name in re.findall(r"^\s+(\d+)\s+-\s+(kmap_\w+)$", text, re.M)}
    return cells, area, boxes


def run(path):
    text = read(path)
    memory = int(find(r"Maximum resident set size \(kbytes\): (\d+)", text, path)) / 1e6
    clock = find(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text, path)
    return f"{memory:.1f} GB, {clock}"


def main():
    top_dir, unit_dir = sys.argv[1], sys.argv[2]
    glue_cells, glue_area, instances = stat(f"{top_dir}/kmap_top.stat")
    glue_cells -= sum(instances.values())
    total_cells, total_area = glue_cells, glue_area
    worst = []
    rows = []
    for unit in UNITS:
        folder = top_dir if unit == "kmap_csr" else unit_dir
        cells, area, _ = stat(f"{folder}/{unit}.stat")
        report = f"{folder}/{unit}.sta.rpt"
        text = read(report)
        slack = float(find(r"^worst slack max (\S+)$", text, report))
        internal = float(find(r"^internal worst slack max (\S+)$", text, report))
        count = instances.get(unit, 0)
        total_cells += count * cells
        total_area += count * area
        worst.append(internal)
        rows.append((unit, count, cells, area, f"{slack:+.3f}", f"{internal:+.3f}",
                     run(f"{folder}/{unit}.time"), run(f"{folder}/{unit}.sta.time")))

    report = f"{top_dir}/kmap_top.sta.rpt"
    text = read(report)
    between = float(find(r"^worst slack max (\S+)$", text, report))
    unregistered = int(find(r"^paths between units registered at neither end: (\d+)$", text, report))
    worst.append(between)
    rows.append(("kmap_top (own cells)", 1, glue_cells, glue_area, "-", f"{between:+.3f} (between units)",
                 run(f"{top_dir}/kmap_top.time"), run(f"{top_dir}/kmap_top.sta.time")))

    print("| unit | instances | cells | area (um2) | worst slack, port budgets (ns) "
          "| worst slack, internal (ns) | yosys | sta |")
    for unit, count, cells, area, slack, internal, synth, timing in rows:
        print(f"| {unit} | {count} | {cells:,} | {area / 1e6:.2f} M | {slack} | {internal} | {synth} | {timing} |")
    print(f"whole kmap_top: {total_cells:,} cells, {total_area / 1e6:.2f} M um2, "
          f"worst setup slack {min(worst):+.3f} ns, "
          f"{unregistered} paths between units registered at neither end")
    return 1 if unregistered or min(worst) < 0 else 0


if __name__ == "__main__":
    sys.exit(main())
