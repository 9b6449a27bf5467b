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
LTU_LINKS = {"ltu_cache": 64, "ltu_sq": 8}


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


def verdict(met):
    return "met" if met else "MISSED"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", required=True)
    parser.add_argument("--mode", default="grouped")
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

    # Load-to-use
    for program, label, text_name in (("ltu_cache", "cache", "ltu_cache"),
                                      ("ltu_sq", "store queue", "ltu_sq")):
        figure = measure(read(args.logs, program, args.mode), text_name)
        if figure is None:
            print(f"Load-to-use from the {label}: not measured (run missing or failed)")
            missing.append(program)
            continue
        cycles = figure[0] / LTU_LINKS[program]
        print(f"Load-to-use from the {label}: {cycles:.2f} cycles against "
              f"{LOAD_TO_USE_TARGET}, {verdict(cycles <= LOAD_TO_USE_TARGET)}")

    # Branch restart, from the restart monitor
    text = read(args.logs, "branch_restart", args.mode)
    restart = re.search(r"^RESTART measured (\d+), mean ([\d.]+), worst (\d+) cycles$",
                        text or "", re.M)
    if restart is None or int(restart.group(1)) == 0:
        print("First correct-path dispatch after a branch resolves: not measured")
        missing.append("branch_restart")
    else:
        worst = int(restart.group(3))
        print(f"First correct-path dispatch after a branch resolves: worst {worst} cycles, "
              f"mean {float(restart.group(2)):.2f} over {restart.group(1)} mispredicts "
              f"against {RESTART_TARGET}, {verdict(worst <= RESTART_TARGET)}")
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
