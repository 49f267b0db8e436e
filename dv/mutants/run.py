#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

import schema

TABLE = "dv/mutants/mutants.tsv"
WORK = "build/mutants"
# copies for the equivalence proofs, apart from those of a run
EQUIV_WORK = "build/equiv"
COPIED = ["rtl", "dv", "Makefile"]
BINARY = {"secded": "build/unit/secded/Vtb_secded", "prs_unit": "build/unit/prs/Vtb_prs",
          "pwr_unit": "build/unit/pwr/Vtb_pwr", "rmw_unit": "build/unit/rmw/Vtb_rmw",
          "tcam_unit": "build/unit/tcam/Vtb_tcam", "mtr_unit": "build/unit/mtr/Vtb_mtr"}
# Top-level rows run on the two-stage build, which is also the baseline of make
# test STAGES=2. They are put together into one copy, each behind a run-time
# selector (schema.py), so that one build serves them all.
SCHEMA = os.path.join(WORK, "schema")
# the parser unit rows likewise share one copy, whose parser testbench each runs with its own selector
PRS_SCHEMA = os.path.join(WORK, "schema_prs")
PRS_TEST = "prs_unit"
TOP_STAGES = "2"
TOP_BINARY = "build/tb%s/Vtb_top" % TOP_STAGES
TOP_RESULTS = "build/test%s" % TOP_STAGES
CLOCK_PERIOD = 10.416e-9

print_lock = threading.Lock()
baseline_lock = threading.Lock()


def read_table():
    rows = []
    with open(TABLE) as table:
        for line in table:
            if line.startswith(("#", "id\t")) or not line.strip():
                continue
            row = dict(zip(["id", "file", "line", "class", "old", "new", "test"], line.rstrip("\n").split("\t")))
            row["line"] = int(row["line"])
            rows.append(row)
    return rows


def fits(text, old):
    # the old text is the whole statement of the line, bar indentation and a trailing comment
    start = text.find(old)
    if start < 0:
        return -1
    tail = text[start + len(old):].strip()
    if text[:start].strip() or (tail and not tail.startswith("//")):
        return -1
    return start


def locate(row, lines):
    # the line of the table, or the one line of the file that holds the old text
    if row["line"] <= len(lines) and fits(lines[row["line"] - 1], row["old"]) >= 0:
        return row["line"]
    found = [number for number, text in enumerate(lines, 1) if fits(text, row["old"]) >= 0]
    return found[0] if len(found) == 1 else None


def same(source, destination):
    return os.path.exists(destination) and open(source, "rb").read() == open(destination, "rb").read()


def copy_tree(target, rewrite=None):
    # rewrite only the files whose content changed, so make sees the rest of a reused copy as up to date;
    # rewrite gives the content of some files by their path in the tree
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "build")
    for name in COPIED:
        destination = os.path.join(target, name)
        if os.path.isdir(name):
            shutil.copytree(name, destination + ".new", ignore=ignore, copy_function=shutil.copy)
            for folder, _, files in os.walk(destination + ".new"):
                for file in files:
                    fresh = os.path.join(folder, file)
                    old = destination + fresh[len(destination) + 4:]
                    path = os.path.relpath(old, target)
                    if rewrite and path in rewrite:
                        with open(fresh, "w") as text:
                            text.write(rewrite[path])
                    if same(fresh, old):
                        shutil.copy2(old, fresh)
            shutil.rmtree(destination, ignore_errors=True)
            os.rename(destination + ".new", destination)
        elif not same(name, destination):
            shutil.copy(name, destination)


def build_seconds(copy, test):
    # the testbench build writes its own time, the unit builds none
    path = os.path.join(copy, os.path.dirname(BINARY.get(test, TOP_BINARY)), "build.time")
    if not os.path.exists(path):
        return None
    return int(open(path).read().split()[-2])


def make_env():
    env = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    # every copy shares the compiler cache of this tree, with paths taken relative to it
    env.setdefault("CCACHE_DIR", os.path.abspath("build/ccache"))
    env.setdefault("CCACHE_BASEDIR", os.path.abspath("."))
    return env


def result_target(test, folder=None):
    # folder puts a top-level run's results apart from those of other runs on the same build
    if test in BINARY:
        return "build/test/%s.result" % test, []
    if folder:
        return "%s/test%s/%s.result" % (folder, TOP_STAGES, test), ["STAGES=" + TOP_STAGES, "BUILD=" + folder]
    return "%s/%s.result" % (TOP_RESULTS, test), ["STAGES=" + TOP_STAGES]


def cycle_limit(test):
    # a mutated top-level run gets twice the cycles of the baseline run, so one that stalls ends on the cycle watchdog
    target, _ = result_target(test)
    if test in BINARY or not os.path.exists(target.replace(".result", ".log")):
        return None
    for line in open(target.replace(".result", ".log"), errors="replace"):
        found = re.search(r"\$finish at ([0-9.]+)(ps|ns|us|ms|s);", line)
        if found:
            seconds = float(found.group(1)) * {"ps": 1e-12, "ns": 1e-9, "us": 1e-6, "ms": 1e-3, "s": 1.0}[found.group(2)]
            return 2 * int(seconds / CLOCK_PERIOD) + 20000
    return None


def run_test(copy, test, timeout, folder=None, selector=0, stop=True, vflags="", hier=False):
    target, options = result_target(test, folder)
    result = os.path.join(copy, target)
    # a mutated run stops at its first error
    command = ["make", "-C", copy, target, "TEST_STOP=%d" % stop] + options
    if selector:
        command.append("TEST_PLUSARGS=+%s=%d" % (schema.SELECTOR, selector))
    if vflags:
        command.append("TB_EXTRA_VFLAGS=" + vflags)
    if hier:
        command.append("TB_HIER=1")
    limit = cycle_limit(test)
    if limit:
        command.append("TEST_MAX_CYCLES=%d" % limit)
    # a unit copy is built with the coverage of this tree's unit builds, whose objects then serve its unchanged files
    if test in BINARY:
        command.append("COVERAGE=" + os.environ.get("UNIT_COVERAGE", "1"))
    else:
        command.append("COVERAGE=0")
    if os.path.exists(result):
        os.remove(result)
    with open(os.path.join(copy, "make.log"), "a") as log:
        try:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, env=make_env(), timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return "not run"
    if not os.path.exists(os.path.join(copy, BINARY.get(test, TOP_BINARY))):
        return "not built"
    if not os.path.exists(result):
        return "not run"
    verdict = open(result).read().strip()
    return {"FAIL": "killed", "PASS": "survived"}.get(verdict, "not run")


def baseline(test, timeout, known):
    # the unmutated design must pass the test in this tree's own build, or a FAIL says nothing about the mutant
    with baseline_lock:
        lock = known.setdefault("lock " + test, threading.Lock())
    with lock:
        if test not in known:
            target, options = result_target(test)
            with open(os.path.join(WORK, "baseline.log"), "a") as log:
                try:
                    subprocess.run(["make", target] + options, stdout=log, stderr=subprocess.STDOUT, env=make_env(),
                                   timeout=timeout, check=False)
                except subprocess.TimeoutExpired:
                    pass
            known[test] = os.path.exists(target) and open(target).read().strip() == "PASS"
        return known[test]


def schema_baseline(test, timeout, known):
    # the schema copy with no row selected must pass the test too, or its FAIL says nothing about a row
    key = "schema " + test
    with baseline_lock:
        lock = known.setdefault("lock " + key, threading.Lock())
    with lock:
        if key not in known:
            known[key] = run_test(SCHEMA, test, timeout, os.path.join("build", "rows", "none"), stop=False) == "survived"
        return known[key]


def build_schema(rows, jobs):
    """the copy with every top-level row that takes a selector, built once; returns the rows it holds by id"""
    held = {}
    files = {}
    for row in rows:
        if not os.path.exists(row["file"]):
            continue
        if row["file"] not in files:
            files[row["file"]] = open(row["file"]).read().split("\n")
        lines = files[row["file"]]
        number = locate(row, lines)
        if number is None:
            continue
        try:
            schema.rewrite(lines, number, row["old"], row["new"], int(row["id"][1:]))
        except schema.Unfit as reason:
            print("%s: cannot take a selector (%s), so it runs on its own copy" % (row["id"], reason), flush=True)
            continue
        held[row["id"]] = number
    for lines in files.values():
        schema.declare(lines)
    copy_tree(SCHEMA, {path: "\n".join(lines) for path, lines in files.items()})
    start = time.time()
    with open(os.path.join(WORK, "schema.log"), "a") as log:
        built = subprocess.run(["make", "-C", SCHEMA, TOP_BINARY, "STAGES=" + TOP_STAGES, "COVERAGE=0",
                                "TB_JOBS=%d" % jobs], stdout=log, stderr=subprocess.STDOUT, env=make_env(),
                               check=False)
    print("schema copy of %d rows: %s, %d s" % (len(held), "built" if built.returncode == 0 else "NOT BUILT",
                                              time.time() - start), flush=True)
    return held if built.returncode == 0 else None


def build_prs_schema(rows):
    """the copy with every parser row that takes a selector, its testbench built and run with no row enabled once;
    returns the rows it holds by id, or None when it was not built or did not pass"""
    held = {}
    files = {}
    for row in rows:
        if not os.path.exists(row["file"]):
            continue
        lines = files.setdefault(row["file"], open(row["file"]).read().split("\n"))
        number = locate(row, lines)
        if number is None:
            continue
        try:
            schema.rewrite(lines, number, row["old"], row["new"], int(row["id"][1:]))
        except schema.Unfit as reason:
            print("%s: cannot take a selector (%s), so it runs on its own copy" % (row["id"], reason), flush=True)
            continue
        held[row["id"]] = number
    for lines in files.values():
        schema.declare(lines)
    copy_tree(PRS_SCHEMA, {path: "\n".join(lines) for path, lines in files.items()})
    result = os.path.join(PRS_SCHEMA, "build", "test", PRS_TEST + ".result")
    if os.path.exists(result):
        os.remove(result)
    start = time.time()
    with open(os.path.join(WORK, "schema_prs.log"), "a") as log:
        subprocess.run(["make", "-C", PRS_SCHEMA, "build/test/%s.result" % PRS_TEST, "COVERAGE=0"], stdout=log,
                       stderr=subprocess.STDOUT, env=make_env(), check=False)
    built = os.path.exists(os.path.join(PRS_SCHEMA, BINARY[PRS_TEST]))
    passed = os.path.exists(result) and open(result).read().strip() == "PASS"
    print("parser schema copy of %d rows: %s, %d s" % (
        len(held), "passed with no row enabled" if passed else "built, FAILED with no row enabled" if built
        else "NOT BUILT", time.time() - start), flush=True)
    return held if passed else None


def prs_schema(rows, known):
    # built by the first row that needs it, while the others wait
    with baseline_lock:
        lock = known.setdefault("lock parser schema", threading.Lock())
    with lock:
        if "parser schema" not in known:
            known["parser schema"] = build_prs_schema(rows)
        return known["parser schema"]


def run_prs_row(row, timeout):
    # the parser schema copy's testbench with this row enabled, its result apart from those of the other rows
    folder = os.path.join("build", "rows", row["id"])
    result = os.path.join(PRS_SCHEMA, folder, "test", PRS_TEST + "_rerun.result")
    if os.path.exists(result):
        os.remove(result)
    command = ["make", "-C", PRS_SCHEMA, os.path.join(folder, "test", PRS_TEST + "_rerun.result"), "BUILD=" + folder,
               "PRS_UNIT_DIR=" + os.path.dirname(BINARY[PRS_TEST]),
               "TEST_PLUSARGS=+%s=%d" % (schema.SELECTOR, int(row["id"][1:]))]
    with open(os.path.join(PRS_SCHEMA, "make.log"), "a") as log:
        try:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, env=make_env(), timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return "not run"
    if not os.path.exists(result):
        return "not run"
    return {"FAIL": "killed", "PASS": "survived"}.get(open(result).read().strip(), "not run")


def apply(row, copy):
    path = os.path.join(copy, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as source:
        lines = source.read().split("\n")
    number = locate(row, lines)
    if number is None:
        return None
    text = lines[number - 1]
    start = fits(text, row["old"])
    lines[number - 1] = text[:start] + row["new"] + text[start + len(row["old"]):]
    with open(path, "w") as source:
        source.write("\n".join(lines))
    return number


def write_summary(rows):
    with open(os.path.join(WORK, "summary.tsv"), "w") as summary:
        summary.write("id\tfile\tline\tclass\ttest\tfound_at\tstatus\tbuild_s\ttotal_s\n")
        for row in rows:
            status_file = os.path.join(WORK, row["id"], "status")
            status = "\tnot run\t\t"
            if os.path.exists(status_file):
                status = open(status_file).read().strip("\n")
            summary.write("%s\t%s\t%d\t%s\t%s\t%s\n" % (row["id"], row["file"], row["line"], row["class"],
                                                      row["test"], status))


def run_row(row, args, known, held, prs_rows):
    copy = os.path.join(WORK, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    top = row["test"] not in BINARY
    alone = row["id"] in args.alone.split()
    start = time.time()
    build = None
    prs_held = prs_schema(prs_rows, known) if row["test"] == PRS_TEST and row["id"] not in args.alone.split() else {}
    if top and not alone and held is None:
        number = None
        status = "not built"
    elif top and row["id"] in held:
        # on the schema copy, selected at run time
        number = held[row["id"]]
        if not baseline(row["test"], args.timeout, known) or not schema_baseline(row["test"], args.timeout, known):
            status = "no baseline"
        else:
            start = time.time()
            status = run_test(SCHEMA, row["test"], args.timeout, os.path.join("build", "rows", row["id"]),
                              int(row["id"][1:]))
    elif prs_held is None:
        number = None
        status = "not built"
    elif row["id"] in prs_held:
        # on the parser schema copy, whose build ran the test with no row enabled
        number = prs_held[row["id"]]
        if not baseline(row["test"], args.timeout, known):
            status = "no baseline"
        else:
            start = time.time()
            status = run_prs_row(row, args.timeout)
    elif top:
        # A top-level row of its own is applied to a copy of this tree and built
        # hierarchically, so the stage, parser and deparser blocks come from the
        # compiler cache of the eight-stage build, which it waits for. Only the
        # top model is compiled, once as the design, whose run is the baseline of
        # this build, and again with the row applied.
        copy_tree(copy)
        source = os.path.join(copy, row["file"])
        number = locate(row, open(source).read().split("\n")) if os.path.exists(source) else None
        while args.alone_after and not os.path.exists(args.alone_after):
            time.sleep(10)
        if number is None:
            status = "line gone"
        elif not baseline(row["test"], args.timeout, known) or run_test(
                copy, row["test"], args.timeout, os.path.join("build", "rows", "none"), stop=False,
                vflags=args.alone_vflags, hier=True) != "survived":
            status = "no baseline"
        else:
            apply(row, copy)
            start = time.time()
            status = run_test(copy, row["test"], args.timeout, vflags=args.alone_vflags, hier=True)
        build = build_seconds(copy, row["test"])
    else:
        copy_tree(copy)
        number = apply(row, copy)
        if number is None:
            status = "line gone"
        elif not baseline(row["test"], args.timeout, known):
            status = "no baseline"
        else:
            start = time.time()
            status = run_test(copy, row["test"], args.timeout)
        build = build_seconds(copy, row["test"])
    total = int(time.time() - start)
    found = "" if number is None else str(number)
    with open(os.path.join(copy, "status"), "w") as out:
        out.write("%s\t%s\t%s\t%d\n" % (found, status, "" if build is None else build, total))
    moved = "" if number in (None, row["line"]) else " (moved from %d)" % row["line"]
    where = "own copy"
    if top and held is not None and row["id"] in held:
        where = "schema copy"
    elif prs_held and row["id"] in prs_held:
        where = "parser schema copy"
    with print_lock:
        print("%s  %-14s %-11s %s:%s%s  %s, %s s build, %d s in all" % (
            row["id"], row["test"], status, row["file"], found or row["line"], moved, where,
            "-" if build is None else build, total), flush=True)
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help="mutant ids or test names, every row if none")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per build and test")
    parser.add_argument("--jobs", type=int, default=1, help="rows built and run at once")
    parser.add_argument("--apply", action="store_true", help="make the mutated copies only, for an equivalence proof")
    parser.add_argument("--schema", action="store_true", help="build the schema copy of the top-level rows only")
    parser.add_argument("--waived", default="", help="rows that may survive, with their reasons in the known issues")
    parser.add_argument("--equivalent", default="", help="rows that may survive, proved equivalent by make mutants-equiv")
    parser.add_argument("--alone", default="", help="top-level rows that cannot take a run-time selector")
    parser.add_argument("--alone-vflags", default="", help="Verilator options of the builds of those rows")
    parser.add_argument("--alone-after", default="", help="a file whose presence those builds wait for")
    args = parser.parse_args()

    rows = read_table()
    chosen = rows
    if args.select:
        chosen = [row for name in args.select for row in rows if name in (row["id"], row["test"])]
        missing = [name for name in args.select if not any(name in (row["id"], row["test"]) for row in rows)]
        if missing:
            sys.exit("no row for %s" % " ".join(missing))
    os.makedirs(WORK, exist_ok=True)

    if args.apply:
        for row in chosen:
            copy = os.path.join(EQUIV_WORK, row["id"])
            shutil.rmtree(copy, ignore_errors=True)
            os.makedirs(copy)
            copy_tree(copy)
            if apply(row, copy) is None:
                sys.exit("%s: line gone" % row["id"])
        return

    top_rows = [row for row in rows if row["test"] not in BINARY and row["id"] not in args.alone.split()]
    prs_rows = [row for row in rows if row["test"] == PRS_TEST and row["id"] not in args.alone.split()]
    jobs = max(args.jobs, int(os.environ.get("TB_JOBS", "1")))
    if args.schema:
        sys.exit(0 if build_schema(top_rows, jobs) is not None else 1)

    # the baseline runs share this tree's two-stage build, so it is made once ahead of them
    held = {}
    if any(row["test"] not in BINARY for row in chosen):
        with open(os.path.join(WORK, "baseline.log"), "a") as log:
            subprocess.run(["make", TOP_BINARY, "STAGES=" + TOP_STAGES], stdout=log, stderr=subprocess.STDOUT,
                           env=make_env(), check=False)
        # every top-level row of the table, so that the schema build is the same whichever rows are chosen;
        # it is built alone, so it takes the jobs of all the rows that follow it
        if any(row in top_rows for row in chosen):
            held = build_schema(top_rows, jobs)
    known = {}
    # Rows with a build of their own first, because a late build would run
    # alone at the end. The first parser row builds the parser schema copy, so
    # it goes with them, and the other parser rows, which wait for that build,
    # after the unit rows.
    first_prs = next((row["id"] for row in chosen if row in prs_rows), None)

    def rank(row):
        if row["id"] == first_prs or row["id"] in args.alone.split():
            return 0
        if row in prs_rows:
            return 2
        if row["test"] in BINARY:
            return 1
        return 3

    order = sorted(chosen, key=rank)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        found = dict(zip((row["id"] for row in order),
                         pool.map(lambda row: run_row(row, args, known, held, prs_rows), order)))
    statuses = [found[row["id"]] for row in chosen]
    write_summary(rows)

    waived = args.waived.split()
    equivalent = args.equivalent.split()
    counts = {}
    for row, status in zip(chosen, statuses):
        if status == "survived" and row["id"] in waived:
            status = "survived, waived"
        elif status == "survived" and row["id"] in equivalent:
            status = "survived, equivalent"
        counts.setdefault(status, []).append(row["id"])
    for status in ("line gone", "no baseline", "not built", "not run", "survived", "survived, waived",
                   "survived, equivalent"):
        if status in counts:
            print("%s: %s" % (status.upper(), " ".join(counts[status])))
    failed = sum(len(counts.get(status, [])) for status in ("line gone", "no baseline", "not built", "not run", "survived"))
    print("%d rows: %d killed, %d survived (%d waived, %d proved equivalent), %d not built, %d line gone, "
          "%d without a passing baseline, %d not run" % (
              len(chosen), len(counts.get("killed", [])),
              sum(len(counts.get(status, [])) for status in ("survived", "survived, waived", "survived, equivalent")),
              len(counts.get("survived, waived", [])), len(counts.get("survived, equivalent", [])),
              len(counts.get("not built", [])), len(counts.get("line gone", [])),
              len(counts.get("no baseline", [])), len(counts.get("not run", []))))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
