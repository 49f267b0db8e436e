#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
TITLE = "# every row is a deliberate test bug, applied only to a copy of rtl/ and dv/ by run.py"
COLUMNS = ["id", "file", "line", "class", "old", "new", "test"]
TOTAL = 30

# units by file
UNITS = [
    ("prs", r"^rtl/prs/"),
    ("csr", r"^rtl/csr/"),
    ("dep", r"^rtl/dep/"),
    ("kx", r"^rtl/stage/kmap_kx\.v$"),
    ("em", r"^rtl/stage/kmap_em(_(prog|cmd|client|way|ad|err|mu))?\.v$"),
    ("seq", r"^rtl/stage/kmap_seq(_(prog|gw|res|req|sel))?\.v$"),
    ("act", r"^rtl/stage/kmap_act"),
    ("pwr", r"^rtl/stage/kmap_pwr\.v$"),
    ("mtr", r"^rtl/stage/kmap_mtr"),
    ("stage", r"^rtl/stage/kmap_stage\.v$"),
    ("tcam", r"^rtl/stage/kmap_tcam"),
    ("top", r"^rtl/top/"),
    ("secded", r"^rtl/lib/kmap_secded_(enc|dec)\.v$"),
    ("rmw", r"^rtl/stage/kmap_rmw\.v$"),
    ("sfu", r"^rtl/stage/kmap_sfu"),
]

# test per file, first match on file and line text
TESTS = [
    (r"^rtl/stage/kmap_(seq|act|tcam|stage)", r"(?i)hash_op|hash_any|seq_hash(?!_idx)|_hop_|opb_hash", "alu_hashop"),
    (r"^rtl/stage/kmap_(seq|act|tcam|stage)",
     r"(?i)bucket|bkt|way_addr|sels_|[xt]sel_|seq_sel_|word_sel\b|sqc_sel_|selc_|ext_sel_|sel_b_w", "sel_basic"),
    (r"^rtl/stage/kmap_seq_sel\.v$", r"", "sel_basic"),
    (r"^rtl/prs/", r"", "prs_unit"),
    (r"^rtl/csr/", r"pass|arb|egr", "egr_regs"),
    (r"^rtl/dep/kmap_dep_cfg", r"rdata", "egr_regs"),
    (r"^rtl/(stage|dep)/", r"pass|egr|bridge", "egr_commit"),
    (r"^rtl/top/", r"egr|pass", "egr_throughput"),
    (r"^rtl/lib/kmap_secded", r"", "secded"),
    (r"^rtl/stage/kmap_pwr", r"", "pwr_unit"),
    (r"^rtl/stage/kmap_(rmw|sfu)", r"", "rmw_unit"),
    (r"^rtl/stage/kmap_tcam", r"", "tcam_unit"),
    (r"^rtl/csr/kmap_csr_err", r"", "errors"),
    (r"^rtl/csr/", r"commit|shadow|flip|epoch|sweep", "commit"),
    (r"^rtl/csr/", r"", "regs"),
    (r"^rtl/dep/kmap_dep_obuf", r"", "random"),
    (r"^rtl/dep/", r"", "zonal"),
    (r"^rtl/stage/kmap_em", r"sec|ded|err|syn|ecc", "errors"),
    (r"^rtl/stage/kmap_em", r"cmd|sweep|move", "cuckoo"),
    (r"^rtl/stage/kmap_(stage|em|act)", r"tbl_rdata", "errors"),
    (r"^rtl/stage/kmap_seq", r"bypass|epoch|shadow|flip", "commit"),
    (r"^rtl/stage/kmap_act", r"err|ded", "errors"),
    (r"^rtl/stage/kmap_act", r"", "alu"),
    (r"^rtl/stage/kmap_mtr", r"", "mtr_unit"),
    (r"^rtl/lib/kmap_slot", r"", "latency"),
    (r"^rtl/top/", r"rst|reset", "reset"),
    (r"", r"", "zonal"),
]

CONTROL_WORDS = {
    "state", "st", "fsm", "vld", "valid", "tvalid", "tready", "ready", "rdy", "en", "ena", "enable",
    "we", "ce", "hold", "phase", "commit", "flip", "cmd", "cnt", "count", "counter", "busy", "req",
    "ack", "done", "start", "stall", "pend", "go", "sweep", "arm", "open", "skip", "rst", "epoch", "awvalid",
    "awready", "wvalid", "wready", "bvalid", "bready", "arvalid", "arready", "rvalid", "rready",
}

SKIP = re.compile(r"^(module|endmodule|input|output|inout|localparam|parameter|integer|genvar|function|"
                  r"endfunction|generate|endgenerate|endcase|always|for\s*\(|`)\b|[\"$]")
BARE = re.compile(r"^((end|else|begin)\b\s*(:\s*\w+)?\s*)+$")
DECL = re.compile(r"^(wire|reg)\b")


def op_if(code):
    match = re.search(r"\bif \(", code)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for pos in range(start, len(code)):
        depth += {"(": 1, ")": -1}.get(code[pos], 0)
        if depth == 0:
            return code[:start + 1] + "!(" + code[start + 1:pos] + ")" + code[pos:]
    return None


def op_sub(pattern, new):
    def apply(code):
        match = re.search(pattern, code)
        if not match:
            return None
        return code[:match.start()] + match.expand(new) + code[match.end():]
    return apply


def op_const(code):
    match = re.search(r"1'b[01]", code)
    if not match:
        return None
    flipped = "1'b1" if match.group() == "1'b0" else "1'b0"
    return code[:match.start()] + flipped + code[match.end():]


OPERATORS = [
    op_sub(r"(?<![=!])==(?!=)", "!="),
    op_sub(r"!=(?!=)", "=="),
    op_sub(r"&&", "||"),
    op_sub(r"\|\|", "&&"),
    op_sub(r"(?<![&~(])&(?!&)", "|"),
    op_sub(r"(?<![|~(])\|(?!\|)", "&"),
    op_sub(r"(?<!~)\^(?!~)", "|"),
    op_sub(r"(?<!\+)\+(?![+:])", "-"),
    op_sub(r"(?<![-\d'])-(?![-:>]|1:)", "+"),
    op_sub(r"(?<![<])<(?![<=])", "<="),
    op_sub(r"(?<![->=])>(?![>=])", ">="),
    op_sub(r"(?<!<)<<(?!<)", ">>"),
    op_sub(r"(?<!>)>>(?!>)", "<<"),
    op_sub(r"~(?![&|^])", ""),
    op_sub(r"!(?!=)", ""),
    op_const,
    op_if,
    op_sub(r"\[(\d+|[A-Za-z_]\w*)\]", r"[\1 + 1]"),
]


def unit_of(path):
    for name, pattern in UNITS:
        if re.search(pattern, path):
            return name
    return None


def test_of(path, text):
    for file_pattern, line_pattern, test in TESTS:
        if re.search(file_pattern, path) and re.search(line_pattern, text):
            return test
    return "zonal"


def is_control(code):
    for name in re.findall(r"[A-Za-z_]\w*", code):
        if set(name.lower().split("_")) & CONTROL_WORDS:
            return True
    return False


def logic_lines(path):
    text = subprocess.run(["git", "show", "HEAD:" + path], capture_output=True, text=True, check=True).stdout
    in_comment = False
    depth = 0
    for number, raw in enumerate(text.split("\n"), 1):
        line = raw.strip()
        if in_comment:
            in_comment = "*/" not in line
            continue
        if line.startswith("/*"):
            in_comment = "*/" not in line
            continue
        if re.match(r"`(ifdef|ifndef)\b", line):
            depth += 1
        elif line.startswith("`endif"):
            depth -= 1
        code = line.split("//")[0].rstrip()
        if depth or not code or "\t" in raw or SKIP.search(code):
            continue
        if DECL.match(code) and "=" not in code:
            continue
        if BARE.match(code) or re.fullmatch(r"[\w,]+|\);?", code):
            continue
        yield number, code


def changed_lines(path, since):
    diff = subprocess.run(["git", "diff", "-U0", since, "HEAD", "--", path], capture_output=True, text=True,
                          check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def mutate(code, number):
    # a wider declaration or part-select only pads with zeros, so ranges are left alone
    declaration = re.match(r"(wire|reg)\b[^=]*=", code)
    head = declaration.group() if declaration else ""
    for step in range(len(OPERATORS)):
        new = OPERATORS[(number + step) % len(OPERATORS)](code[len(head):])
        if new is not None and new != code[len(head):]:
            return head + new
    return None


def draw(candidates, count, seed, taken):
    keys = "".join("%s:%d\n" % (path, number) for path, number, _ in candidates)
    by_key = {"%s:%d" % (path, number): (path, number, code) for path, number, code in candidates}
    order = subprocess.run(["bash", "-c", 'shuf --random-source=<(yes "$1")', "shuf", seed], input=keys,
                           capture_output=True, text=True, check=True)
    rows = []
    for key in order.stdout.split():
        if len(rows) == count:
            break
        path, number, code = by_key[key]
        if (path, number) in taken:
            continue
        new = mutate(code, number)
        if new is None:
            continue
        taken.add((path, number))
        rows.append((path, number, code, new))
    return rows


def quotas(weights, total):
    whole = {key: total * weight // sum(weights.values()) for key, weight in weights.items()}
    rest = sorted(weights, key=lambda key: (-(total * weights[key] % sum(weights.values())), key))
    for key in rest[:total - sum(whole.values())]:
        whole[key] += 1
    return whole


def unit_quotas(weights, total):
    # one row per unit first, so the smallest units are not left out
    if total < len(weights):
        return quotas(weights, total)
    extra = quotas(weights, total - len(weights))
    return {key: extra[key] + 1 for key in weights}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--add", type=int, default=0, help="rows to append to an existing table")
    parser.add_argument("--units", nargs="*", help="draw only from these units, for a unit that joins later")
    parser.add_argument("--since", help="draw only from lines added or changed after this commit")
    args = parser.parse_args()
    if args.since and not args.add:
        sys.exit("--since only adds rows (--add N)")

    files = subprocess.run(["git", "ls-files", "rtl/"], capture_output=True, text=True, check=True).stdout.split()
    pools = {}
    for path in files:
        unit = unit_of(path)
        if args.units and unit not in args.units:
            continue
        if unit and path.endswith(".v"):
            fresh = changed_lines(path, args.since) if args.since else None
            for number, code in logic_lines(path):
                if fresh is not None and number not in fresh:
                    continue
                kind = "control" if is_control(code) else "data"
                pools.setdefault(unit, {"control": [], "data": []})[kind].append((path, number, code))

    if not pools:
        sys.exit("no lines of logic drawn from %s" % (",".join(args.units) if args.units else "rtl/"))

    rows = []
    taken = set()
    if args.units and not args.add:
        sys.exit("--units only adds rows (--add N)")
    if os.path.exists(TABLE):
        if not args.add:
            sys.exit("%s exists, later draws only add rows (--add N)" % TABLE)
        with open(TABLE) as table:
            rows = [line.rstrip("\n").split("\t") for line in table if not line.startswith(("#", "id\t"))]
        taken = {(row[1], int(row[2])) for row in rows}
        seed = "kitchener-%d" % (len(rows) + 1)
        total = args.add
    else:
        seed = "kitchener"
        total = TOTAL

    # units in proportion to their lines of logic, then half control
    sizes = {unit: len(pool["control"]) + len(pool["data"]) for unit, pool in pools.items()}
    per_unit = unit_quotas(sizes, total)
    share = {unit: per_unit[unit] * len(pools[unit]["control"]) / sizes[unit] for unit in pools}
    control = {unit: per_unit[unit] // 2 for unit in pools}
    odd = sorted((unit for unit in pools if per_unit[unit] % 2), key=lambda unit: (-share[unit], unit))
    for unit in odd[:total // 2 - sum(control.values())]:
        control[unit] += 1

    drawn = []
    for unit in sorted(pools):
        for kind, count in (("control", control[unit]), ("data", per_unit[unit] - control[unit])):
            for path, number, code, new in draw(pools[unit][kind], count, seed, taken):
                drawn.append((path, number, kind, code, new))

    with open(TABLE, "a" if rows else "w") as table:
        if not rows:
            table.write(TITLE + "\n" + "\t".join(COLUMNS) + "\n")
        for index, (path, number, kind, code, new) in enumerate(drawn, len(rows) + 1):
            table.write("\t".join(["m%02d" % index, path, str(number), kind, code, new, test_of(path, code)]) + "\n")
    for unit in sorted(pools):
        print("%-7s %5d lines, %2d drawn, %d control" % (unit, sizes[unit], per_unit[unit], control[unit]))


if __name__ == "__main__":
    main()
