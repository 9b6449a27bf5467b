#!/usr/bin/env python3
"""Run programs on the core in the simulator and print one line per run."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys

from spike_trace import RUN_MODES

MODES = {"grouped": 0, "scalar": 1}

# Privilege and translation modes. Each but M runs its own image from a
# folder of that name, written with its trace by spike_trace.py.
PRIVILEGE_MODES = tuple(RUN_MODES)


def flatten(lists, out_path):
    """Write one file list with nested -f lists expanded."""
    lines = []

    def visit(path):
        with open(path) as handle:
            for raw in handle:
                line = raw.split("//")[0].strip()
                if not line:
                    continue
                if line.startswith("-f "):
                    visit(line[3:].strip())
                else:
                    lines.append(line)

    for path in lists:
        visit(path)
    with open(out_path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def run_one(args, filelist, run, privilege, mode, extra, options):
    """A run is a program name, or NAME@VARIANT for the same program with other settings."""
    name, _, variant = run.partition("@")
    suffix = f".{variant}" if variant else ""
    if privilege == "m":
        base = os.path.join(args.programs, name)
        label = f"{run}.{mode}"
    else:
        base = os.path.join(args.programs, privilege, name)
        label = f"{run}.{privilege}.{mode}"
        suffix = f".{privilege}{suffix}"
    log_path = os.path.join(args.logs, f"{name}.{mode}{suffix}.log")
    if options is not None and not options.strip():
        return label, False, "simulator option for this run is not set"
    for needed in (base + ".elf", base + ".trace"):
        if not os.path.exists(needed):
            return label, False, f"missing {needed}"
    plusargs = [f"+ELF={base}.elf", f"+TRACE={base}.trace", f"+SCALAR={MODES[mode]}",
                f"+SEED={args.seed}"] + extra
    if args.prebuilt:
        # A built testbench takes run options only; {seed} and {stem} (the
        # log path without .log) name per-run files such as coverage data.
        sim = args.sim.format(seed=args.seed, stem=log_path[:-len(".log")])
        command = shlex.split(sim) + shlex.split(options or "") + plusargs
    else:
        command = (shlex.split(args.sim) + shlex.split(options or "")
                   + ["-f", filelist, "--top", args.top, "--seed", str(args.seed)] + plusargs)
    with open(log_path, "w") as log:
        log.write(" ".join(shlex.quote(part) for part in command) + "\n")
        log.flush()
        try:
            status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            return label, False, "time-out"
    with open(log_path, errors="replace") as log:
        text = log.read()
    passed = re.search(r"^TEST PASSED$", text, re.M) is not None
    failed = re.search(r"^TEST FAILED$", text, re.M) is not None
    if passed and not failed and status == 0:
        return label, True, ""
    reason = "no verdict" if not (passed or failed) else f"status {status}"
    for pattern in (r"^MISMATCH .*$", r"^ERROR: .*\n.*Scope: .*$", r"^.*: error: .*$",
                    r"^L2 ERROR .*$", r"%Error.*$", r"^TB: .*at cycle.*$"):
        match = re.search(pattern, text, re.M)
        if match:
            reason = " ".join(match.group(0).split())
            break
    return label, False, reason


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="simulator command that compiles and runs")
    parser.add_argument("--sim-options", action="append", default=[],
                        help="RUN=OPTIONS: simulator options for one run, which fails when empty")
    parser.add_argument("--prebuilt", action="store_true",
                        help="--sim is a built testbench that takes no file list or top")
    parser.add_argument("--filelist", action="append", default=[])
    parser.add_argument("--top", default="tb_enc_core")
    parser.add_argument("--programs", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--modes", default="grouped,scalar")
    parser.add_argument("--privileges", default="m",
                        help="privilege and translation modes, from " + ", ".join(PRIVILEGE_MODES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--tag", default="")
    parser.add_argument("--plusargs", action="append", default=[],
                        help="NAME=+ARG+ARG applied to one program")
    parser.add_argument("names", nargs="+")
    args = parser.parse_args()
    if not args.prebuilt and not args.filelist:
        parser.error("--filelist is needed unless the testbench is prebuilt")

    os.makedirs(args.logs, exist_ok=True)
    filelist = os.path.join(args.logs, f"files{args.tag}.f")
    if not args.prebuilt:
        flatten(args.filelist, filelist)
    extras = {}
    for item in args.plusargs:
        name, _, value = item.partition("=")
        extras.setdefault(name, []).extend(value.split())
    options = {}
    for item in args.sim_options:
        name, _, value = item.partition("=")
        options[name] = value

    privileges = args.privileges.split(",")
    for privilege in privileges:
        if privilege not in PRIVILEGE_MODES:
            parser.error(f"unknown privilege mode {privilege}")
    jobs = [(name, privilege, mode) for name in args.names for privilege in privileges
            for mode in args.modes.split(",")]
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, args, filelist, name, privilege, mode,
                               extras.get(name, []), options.get(name))
                   for name, privilege, mode in jobs]
        for future in futures:
            label, passed, reason = future.result()
            results.append(passed)
            tail = "" if passed else f"  {reason}"
            print(f"{'PASS' if passed else 'FAIL'} {label}{tail}", flush=True)
    failed = results.count(False)
    print(f"{results.count(True)} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
