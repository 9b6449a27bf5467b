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
# Cycles from dispatch to the finish of a dependent ALU op (D3, IS, RF, EX, WB),
# taken off the lost cycles to estimate the restart after a mispredict.
REFILL_CYCLES = 5
RANDOM_ENTRIES = 256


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

    # Branch restart
    text = read(args.logs, "branch_restart", args.mode)
    random_run = measure(text, "restart_random")
    fixed_run = measure(text, "restart_fixed")
    if random_run is None or fixed_run is None:
        print("First correct-path dispatch after a branch resolves: not measured")
        missing.append("branch_restart")
    elif random_run[0] <= fixed_run[0]:
        # The method needs the predictable loop to be the faster one
        print(f"First correct-path dispatch after a branch resolves: not measured, the "
              f"constant-direction loop took {fixed_run[0]} cycles and the random one "
              f"{random_run[0]}")
        missing.append("branch_restart")
    else:
        lost = (random_run[0] - fixed_run[0]) / (RANDOM_ENTRIES / 2)
        restart = lost - REFILL_CYCLES
        print(f"First correct-path dispatch after a branch resolves: about {restart:.1f} cycles "
              f"({lost:.1f} lost per mispredict) against {RESTART_TARGET}, "
              f"{verdict(restart <= RESTART_TARGET)}")

    sys.exit(1 if missing else 0)


if __name__ == "__main__":
    main()
