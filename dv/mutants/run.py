#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run the test that should catch it."""

import argparse
import concurrent.futures
import csv
import glob
import os
import shlex
import shutil
import subprocess
import sys

COPIED = ["rtl", "dv", "tools"]
KILL_MARKS = ("TEST FAILED", "ProcAssertFail", "assertion failed", "MISMATCH", "ERROR:")


def read_table(path):
    rows = []
    with open(path) as handle:
        lines = [line.strip() for line in handle if line.startswith("   M")]
    for row in csv.reader(lines):
        entry = dict(zip(["id", "unit", "location", "old", "new", "operator", "kind", "test"],
                         row))
        for key in ("old", "new"):
            entry[key] = entry[key].removeprefix("``").removesuffix("``")
        rows.append(entry)
    return rows


def read_list(path):
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}


def flatten(lists, out):
    """File lists name paths from the tree's root, so the copy reads the same list."""
    sys.path.insert(0, os.path.join("dv", "top"))
    import run_suite

    run_suite.flatten(lists, out)


def run_test(copy, test, sim, timeout):
    kind, _, name = test.partition(":")
    log = os.path.join(copy, "mutant.log")
    if kind == "unit":
        # unit:NAME runs tb_NAME on unit NAME, unit:NAME/BENCH runs tb_BENCH on it
        unit, _, bench = name.partition("/")
        bench = bench or unit
        benches = glob.glob(f"dv/unit/*/tb_{bench}.f")
        lists = ["rtl/common/enc_common.f", f"rtl/{unit}/enc_{unit}.f",
                 f"rtl/{unit}/enc_{unit}_chk.f"] + benches[:1]
        flatten([item for item in lists if os.path.exists(os.path.join(copy, item))],
                os.path.join(copy, "mutant.f"))
        command = shlex.split(sim) + ["-f", "mutant.f", "--top", f"tb_{bench}", "--seed", "1"]
    else:
        command = [sys.executable, "dv/top/run_suite.py", "--sim", sim,
                   "--filelist", "rtl/enc_core.f", "--filelist", "rtl/enc_core_chk_all.f",
                   "--filelist", "dv/top/tb_enc_core.f", "--programs", "prog",
                   "--logs", "logs", "--modes", "grouped", name]
    timed_out = False
    try:
        with open(log, "w") as handle:
            subprocess.run(command, cwd=copy, stdout=handle, stderr=subprocess.STDOUT,
                           timeout=timeout)
    except subprocess.TimeoutExpired:
        timed_out = True
    text = ""
    for folder, _, files in os.walk(copy):
        if folder == copy or folder.endswith(os.sep + "logs"):
            for file in files:
                if file.endswith(".log"):
                    with open(os.path.join(folder, file), errors="replace") as handle:
                        text += handle.read()
    if "TEST PASSED" in text and not any(mark in text for mark in KILL_MARKS):
        return "survived"
    # Only a check of the testbench kills, never the wall clock
    if any(mark in text for mark in KILL_MARKS):
        return "killed"
    if timed_out:
        return "no kill (wall-clock time-out)"
    return "does not build"


def make_copy(where, programs):
    copy = os.path.abspath(where)
    shutil.rmtree(copy, ignore_errors=True)
    for folder in COPIED:
        if os.path.isdir(folder):
            shutil.copytree(folder, os.path.join(copy, folder))
    shutil.copytree(programs, os.path.join(copy, "prog"))
    return copy


def apply(copy, row):
    """Put the fault on its line, or on the one line that still holds the old text."""
    path, number = row["location"].rsplit(":", 1)
    target = os.path.join(copy, path)
    if not os.path.exists(target):
        return False
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        found = [i for i, line in enumerate(lines) if row["old"] in line]
        if len(found) != 1:
            return False
        index = found[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_row(row, args):
    copy = make_copy(os.path.join(args.work, row["id"]), args.programs)
    if not apply(copy, row):
        return "line gone"
    return run_test(copy, row["test"], args.sim, args.timeout)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--table", default="dv/mutants/mutants.rst")
    parser.add_argument("--survivors", default="dv/mutants/known_survivors.txt")
    parser.add_argument("--work", default="build/dv/mutants")
    parser.add_argument("--programs", default="build/dv/prog")
    parser.add_argument("--units", default="", help="units to run, all if empty")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=300)
    args = parser.parse_args()

    units = set(args.units.replace(",", " ").split())
    rows = [row for row in read_table(args.table) if not units or row["unit"] in units]
    known = read_list(args.survivors)

    # A kill only counts when the test passes on the unchanged tree
    tests = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        clean = {test: pool.submit(run_test,
                                   make_copy(os.path.join(args.work, "base_" + test.replace(":", "_")
                                                          .replace("/", "_")),
                                             args.programs),
                                   test, args.sim, args.timeout)
                 for test in tests}
        baseline = {test: future.result() for test, future in clean.items()}
        futures = {row["id"]: pool.submit(run_row, row, args)
                   for row in rows if baseline[row["test"]] == "survived"}

    killed = survived_known = 0
    unexpected = []
    for row in rows:
        if baseline[row["test"]] != "survived":
            outcome = f"not run: {row['test']} does not pass unchanged"
        else:
            outcome = futures[row["id"]].result()
        print(f"{row['id']} {row['unit']} {row['location']} {row['test']}: {outcome}")
        if outcome == "killed":
            killed += 1
        elif outcome == "survived" and row["id"] in known:
            survived_known += 1
        else:
            unexpected.append(row["id"])
    print(f"known survivors (listed in the known issues): {survived_known}")
    print(f"mutants: {killed} killed, {len(rows) - killed} not killed")
    sys.exit(1 if unexpected else 0)


if __name__ == "__main__":
    main()
