#!/usr/bin/env python3
"""Proves the routed netlist of one unit equal to its RTL with eqcheck.

Usage: equiv.py UNIT_DIR TOP

UNIT_DIR is the unit's layout folder of make pnr. It holds synth/ (the
reference and the stages of synthesis), objects/.../equiv_netlist.v and
liberty_files.txt, both written after routing. The check runs in
UNIT_DIR/equiv with its inputs one folder below, in equiv/in, because eqcheck
refuses inputs in its own folder. Only exit code 0 passes.
"""
import glob
import os
import shutil
import subprocess
import sys


def main():
    unit_dir = os.path.realpath(sys.argv[1])
    top = sys.argv[2]
    synth = os.path.join(unit_dir, "synth")
    stage_dir = glob.glob(os.path.join(unit_dir, "objects", "*", "*", "base"))
    if len(stage_dir) != 1:
        sys.exit("equiv.py: no single objects folder under " + unit_dir)
    netlist = os.path.join(stage_dir[0], "equiv_netlist.v")
    lib_list = os.path.join(stage_dir[0], "liberty_files.txt")
    for path in (netlist, lib_list, os.path.join(synth, "reference.v")):
        if not os.path.isfile(path):
            sys.exit("equiv.py: missing " + path)

    work = os.path.join(unit_dir, "equiv")
    shutil.rmtree(work, ignore_errors=True)
    inputs = os.path.join(work, "in")
    os.makedirs(inputs)
    for name in ("reference.v", "reference.v.boxes"):
        shutil.copy(os.path.join(synth, name), inputs)
    shutil.copy(netlist, os.path.join(inputs, "netlist.v"))
    shutil.copytree(os.path.join(synth, "stages"), os.path.join(inputs, "stages"))
    with open(lib_list) as handle:
        libs = handle.read().split()

    # The reference reads x where an index runs past an array (finding x in
    # reference.v.found), so an x of the RTL may take any value.
    job = [
        "input_paths:",
        "  - ['in/reference.v', 'in/reference.v.boxes']",
        "  - ['in/netlist.v', 'in/reference.v.boxes']",
        "verilog_design1_top: '%s'" % top,
        "verilog_design2_top: '%s'" % top,
        "liberty_files: [%s]" % ", ".join("'%s'" % lib for lib in libs),
        "mode: replace",
        "golden_x: dont_care",
        "coarse_cells: true",
        "clock: ['clk_i']",
        "hints: ['in/stages']",
        "budget_wall_s: 3600",
        "report_json: report.json",
        "log_file: eqcheck.log",
    ]
    with open(os.path.join(work, "job.yaml"), "w") as handle:
        handle.write("\n".join(job) + "\n")

    with open(os.path.join(work, "run.log"), "w") as log:
        result = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=work,
                                stdout=log, stderr=subprocess.STDOUT)
    with open(os.path.join(work, "run.log")) as log:
        tail = log.read().splitlines()[-5:]
    print("\n".join(tail))
    verdict = "PASS" if result.returncode == 0 else "FAIL"
    with open(os.path.join(work, "result.txt"), "w") as handle:
        handle.write("%s eqcheck exit %d\n" % (verdict, result.returncode))
    print("equivalence: %s (eqcheck exit %d)" % (verdict, result.returncode))
    return 0 if result.returncode == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
