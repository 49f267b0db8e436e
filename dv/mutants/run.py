#!/usr/bin/env python3
import argparse
import fcntl
import os
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
WORK = "build/mutants"
COPIED = ["rtl", "dv", "Makefile"]
BINARY = {"secded": "build/unit/secded/Vtb_secded", "prs_unit": "build/unit/prs/Vtb_prs",
          "pwr_unit": "build/unit/pwr/Vtb_pwr", "rmw_unit": "build/unit/rmw/Vtb_rmw",
          "tcam_unit": "build/unit/tcam/Vtb_tcam", "mtr_unit": "build/unit/mtr/Vtb_mtr"}
# top-level rows run on the two-stage build, which builds in a fraction of the time of the full one
TOP_STAGES = "2"
TOP_BINARY = "build/tb%s/Vtb_top" % TOP_STAGES
TOP_RESULTS = "build/test%s" % TOP_STAGES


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


def same(source, destination):
    return os.path.exists(destination) and open(source, "rb").read() == open(destination, "rb").read()


def copy_tree(target):
    # rewrite only the files whose content changed, so make sees the rest of a reused copy as up to date
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "build")
    for name in COPIED:
        destination = os.path.join(target, name)
        if os.path.isdir(name):
            shutil.copytree(name, destination + ".new", ignore=ignore, copy_function=shutil.copy)
            for folder, _, files in os.walk(destination + ".new"):
                for file in files:
                    fresh = os.path.join(folder, file)
                    old = destination + fresh[len(destination) + 4:]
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


def run_test(copy, test, timeout):
    top = test not in BINARY
    target = "%s/%s.result" % (TOP_RESULTS if top else "build/test", test)
    result = os.path.join(copy, target)
    command = ["make", "-C", copy, target, "COVERAGE=0"] + (["STAGES=" + TOP_STAGES] if top else [])
    env = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    with open(os.path.join(copy, "make.log"), "a") as log:
        try:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, env=env, timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return "not run"
    if not os.path.exists(os.path.join(copy, BINARY.get(test, TOP_BINARY))):
        return "not built"
    if not os.path.exists(result):
        return "not run"
    verdict = open(result).read().strip()
    return {"FAIL": "killed", "PASS": "survived"}.get(verdict, "not run")


def baseline(test, timeout, known):
    # the unmutated copy must pass, or a FAIL says nothing about the mutant
    if test not in known:
        base = os.path.join(WORK, "base")
        os.makedirs(base, exist_ok=True)
        with open(os.path.join(WORK, "base.lock"), "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            copy_tree(base)
            known[test] = run_test(base, test, timeout) == "survived"
    return known[test]


def apply(row, copy):
    path = os.path.join(copy, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as source:
        lines = source.read().split("\n")
    if row["line"] > len(lines):
        return False
    text = lines[row["line"] - 1]
    start = text.find(row["old"])
    if start < 0:
        return False
    tail = text[start + len(row["old"]):].strip()
    if text[:start].strip() or (tail and not tail.startswith("//")):
        return False
    lines[row["line"] - 1] = text[:start] + row["new"] + text[start + len(row["old"]):]
    with open(path, "w") as source:
        source.write("\n".join(lines))
    return True


def write_summary(rows):
    with open(os.path.join(WORK, "summary.tsv"), "w") as summary:
        summary.write("id\tfile\tline\tclass\ttest\tstatus\tbuild_s\ttotal_s\n")
        for row in rows:
            status_file = os.path.join(WORK, row["id"], "status")
            status = "not run\t\t"
            if os.path.exists(status_file):
                status = open(status_file).read().strip("\n")
            summary.write("%s\t%s\t%d\t%s\t%s\t%s\n" % (row["id"], row["file"], row["line"], row["class"],
                                                      row["test"], status))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help="mutant ids or test names, every row if none")
    parser.add_argument("--timeout", type=int, default=2400, help="seconds per build and test")
    parser.add_argument("--apply", action="store_true", help="make the mutated copies only, for an equivalence proof")
    args = parser.parse_args()

    rows = read_table()
    chosen = rows
    if args.select:
        chosen = [row for name in args.select for row in rows if name in (row["id"], row["test"])]
    known = {}
    counts = {"killed": 0, "survived": 0, "not built": 0, "not run": 0}
    for row in chosen:
        copy = os.path.join(WORK, row["id"])
        shutil.rmtree(copy, ignore_errors=True)
        os.makedirs(copy)
        copy_tree(copy)
        start = time.time()
        if args.apply:
            if not apply(row, copy):
                sys.exit("%s: line gone" % row["id"])
            continue
        if not apply(row, copy):
            status = "line gone"
        elif not baseline(row["test"], args.timeout, known):
            status = "not run"
        else:
            start = time.time()
            status = run_test(copy, row["test"], args.timeout)
        total = int(time.time() - start)
        build = build_seconds(copy, row["test"])
        with open(os.path.join(copy, "status"), "w") as out:
            out.write("%s\t%s\t%d\n" % (status, "" if build is None else build, total))
        counts["not run" if status == "line gone" else status] += 1
        print("%s  %-9s %-10s %s:%d  %s s build, %d s in all" % (row["id"], row["test"], status, row["file"], row["line"],
                                                                "-" if build is None else build, total), flush=True)
        write_summary(rows)
    if args.apply:
        return
    write_summary(rows)

    if counts["not run"]:
        print("%d not run (line gone, timeout, or the test fails or is missing without the mutant)" % counts["not run"])
    print("%d killed, %d survived, %d not built" % (counts["killed"], counts["survived"], counts["not built"]))
    sys.exit(0 if counts["killed"] == len(chosen) else 1)


if __name__ == "__main__":
    main()
