#!/usr/bin/env python3
"""Read the target measurements out of the simulation logs."""

import argparse
import os
import re
import sys

KERNELS = ["sort", "hash", "list", "memcpy"]
IPC_TARGET = 1.1
LOAD_TO_USE_TARGET = 4
RESTART_TARGET = 10


def read(logs, name, mode):
    path = os.path.join(logs, f"{name}.{mode}.log")
    if not os.path.exists(path):
        return None
    with open(path, errors="replace") as handle:
        text = handle.read()
    if not re.search(r"^TEST PASSED$", text, re.M):
        return None
    return text


def measure(text, name):
    match = re.search(rf"^MEASURE {name} cycles (\d+) instructions (\d+)$", text or "", re.M)
    return (int(match.group(1)), int(match.group(2))) if match else None


def pipe(text, figure, scope):
    """Count, mean and worst case of one pipe monitor tally, or None."""
    match = re.search(rf"^PIPE {figure} {scope} count (\d+) sum (\d+) max (\d+) rejected (\d+)$",
                      text or "", re.M)
    if not match or int(match.group(1)) == 0:
        return None
    count, total, worst, rejected = (int(group) for group in match.groups())
    return count, total / count, worst, rejected


def verdict(met):
    return "met" if met else "MISSED"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", required=True)
    parser.add_argument("--mode", default="grouped")
    parser.add_argument("--load-to-use-in", action="append", default=[],
                        help="privilege and translation mode of extra load-to-use runs")
    args = parser.parse_args()
    missing = []

    # IPC
    figures = []
    for kernel in KERNELS:
        text = read(args.logs, kernel, args.mode)
        match = re.search(r"^RESULT cycles (\d+) instructions (\d+)", text or "", re.M)
        if not match:
            print(f"IPC {kernel}: not measured (run missing or failed)")
            missing.append(kernel)
            continue
        ipc = int(match.group(2)) / max(int(match.group(1)), 1)
        figures.append(ipc)
        print(f"IPC {kernel}: {ipc:.3f}")
    if len(figures) == len(KERNELS):
        average = sum(figures) / len(figures)
        print(f"IPC average of the four kernels: {average:.3f} against {IPC_TARGET}, "
              f"{verdict(average >= IPC_TARGET)}")

    # Load-to-use, from the issue of a load to the first issue of an op that reads it.
    # Cache loads are those of the marked chase; every load of ltu_sq that took its
    # data from the SQ counts, because the last stores of that program drain
    # during the marked chase.
    for run_mode, where in [(args.mode, "")] + [(f"{args.mode}.{privilege}", f" in {privilege}")
                                               for privilege in args.load_to_use_in]:
        for program, label, scope in (("ltu_cache", "cache", "ltu_cache cache"),
                                      ("ltu_sq", "SQ", "all sq")):
            figure = pipe(read(args.logs, program, run_mode), "load_to_use", scope)
            if figure is None:
                print(f"Load-to-use from the {label}{where}: not measured (run missing, failed "
                      f"or no such load)")
                missing.append(program + where)
                continue
            count, mean, worst, rejected = figure
            print(f"Load-to-use from the {label}{where}: {mean:.2f} cycles mean over {count} "
                  f"loads (worst {worst}, {rejected} rejected) against {LOAD_TO_USE_TARGET}, "
                  f"{verdict(mean <= LOAD_TO_USE_TARGET)}")

    # First correct-path dispatch, from the EX cycle of a mispredicted branch of
    # the random-direction loop to the dispatch of the group at its target
    figure = pipe(read(args.logs, "branch_restart", args.mode), "branch_restart",
                  "restart_random restart")
    if figure is None:
        print("First correct-path dispatch after a branch resolves: not measured")
        missing.append("branch_restart")
    else:
        count, mean, worst, _ = figure
        print(f"First correct-path dispatch after a branch resolves: worst {worst} cycles, "
              f"mean {mean:.2f} over {count} mispredicts, against {RESTART_TARGET}, "
              f"{verdict(worst <= RESTART_TARGET)}")

    # Restarts and dispatch in the kernels, from the restart monitor
    for kernel in KERNELS:
        text = read(args.logs, kernel, args.mode)
        counts = re.search(r"^RESTART mispredicts (\d+), decode redirects (\d+)", text or "", re.M)
        restart = re.search(r"^RESTART measured (\d+), mean ([\d.]+), worst (\d+) cycles$",
                            text or "", re.M)
        if counts and restart:
            print(f"Restart in {kernel}: {counts.group(1)} mispredicts, {counts.group(2)} decode "
                  f"redirects, mean {float(restart.group(2)):.2f} and worst {restart.group(3)} "
                  f"cycles to the first correct-path dispatch")
        stalls = re.search(r"^DISPATCH cycles with a group (\d+), group held (\d+), empty after a "
                           r"mispredict (\d+), empty otherwise (\d+)$", text or "", re.M)
        if stalls:
            print(f"Dispatch in {kernel}: {stalls.group(1)} cycles with a group, {stalls.group(2)} "
                  f"held by the back end, {stalls.group(3)} empty after a mispredict, "
                  f"{stalls.group(4)} empty otherwise")

    sys.exit(1 if missing else 0)


if __name__ == "__main__":
    main()
