#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run the test that should catch it."""

import argparse
import csv
import os
import shlex
import shutil
import subprocess
import sys

COPIED = ["rtl", "dv", "tools"]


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


def flatten(root, lists, out):
    sys.path.insert(0, os.path.join(root, "dv", "top"))
    import run_suite

    here = os.getcwd()
    os.chdir(root)
    try:
        run_suite.flatten(lists, out)
    finally:
        os.chdir(here)


def run_test(copy, test, sim, timeout):
    kind, _, name = test.partition(":")
    log = os.path.join(copy, "mutant.log")
    if kind == "unit":
        lists = ["rtl/common/enc_common.f", f"rtl/{name}/enc_{name}.f",
                 f"rtl/{name}/enc_{name}_chk.f", f"dv/unit/{name}/tb_{name}.f"]
        filelist = os.path.join(copy, "mutant.f")
        flatten(copy, [item for item in lists if os.path.exists(os.path.join(copy, item))],
                filelist)
        command = shlex.split(sim) + ["-f", "mutant.f", "--top", f"tb_{name}", "--seed", "1"]
    else:
        command = [sys.executable, "dv/top/run_suite.py", "--sim", sim,
                   "--filelist", "rtl/enc_core.f", "--filelist", "rtl/enc_core_chk_all.f",
                   "--filelist", "dv/top/tb_enc_core.f", "--programs", "prog",
                   "--logs", "logs", "--modes", "grouped", name]
    try:
        with open(log, "w") as handle:
            status = subprocess.run(command, cwd=copy, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return "killed (time-out)"
    with open(log, errors="replace") as handle:
        text = handle.read()
    if kind == "unit":
        passed = status == 0 and "\nTEST PASSED" in text
    else:
        passed = status == 0 and "1 passed, 0 failed" in text
    return "survived" if passed else "killed"


def make_copy(where, programs):
    copy = os.path.abspath(where)
    shutil.rmtree(copy, ignore_errors=True)
    for folder in COPIED:
        if os.path.isdir(folder):
            shutil.copytree(folder, os.path.join(copy, folder))
    shutil.copytree(programs, os.path.join(copy, "prog"))
    return copy


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--table", default="dv/mutants/mutants.rst")
    parser.add_argument("--work", default="build/dv/mutants")
    parser.add_argument("--programs", default="build/dv/prog")
    parser.add_argument("--units", default="", help="comma-separated units to run, all if empty")
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    units = set(filter(None, args.units.split(",")))
    results = []
    baseline = {}
    for row in read_table(args.table):
        if units and row["unit"] not in units:
            continue

        # A kill only counts when the test passes on the unchanged tree
        if row["test"] not in baseline:
            clean = make_copy(os.path.join(args.work, "baseline"), args.programs)
            baseline[row["test"]] = run_test(clean, row["test"], args.sim, args.timeout)
        if baseline[row["test"]] != "survived":
            outcome = "test fails without the mutant"
            results.append(outcome)
            print(f"{row['id']} {row['unit']} {row['location']} {row['test']}: {outcome}",
                  flush=True)
            continue

        copy = make_copy(os.path.join(args.work, row["id"]), args.programs)

        path, number = row["location"].rsplit(":", 1)
        target = os.path.join(copy, path)
        with open(target) as handle:
            lines = handle.read().split("\n")
        index = int(number) - 1
        if index >= len(lines) or row["old"] not in lines[index]:
            outcome = "line gone"
        else:
            lines[index] = lines[index].replace(row["old"], row["new"], 1)
            with open(target, "w") as handle:
                handle.write("\n".join(lines))
            outcome = run_test(copy, row["test"], args.sim, args.timeout)
        results.append(outcome)
        print(f"{row['id']} {row['unit']} {row['location']} {row['test']}: {outcome}", flush=True)

    killed = sum(outcome.startswith("killed") for outcome in results)
    failed = len(results) - killed
    print(f"{killed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
