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

# Causes of the CPI monitor, in the order of its report
CPI_CAUSES = [
    ("complete", "a group completes"),
    ("empty_mispredict", "GCT empty after a mispredict"),
    ("empty_icache", "GCT empty, I-cache miss"),
    ("empty_flush", "GCT empty after a flush"),
    ("empty_decode_redirect", "GCT empty after a decode redirect"),
    ("empty_other", "GCT empty, other"),
    ("head_load", "load at the head"),
    ("head_store", "store at the head"),
    ("head_divider", "divide at the head"),
    ("head_fpu", "FP op at the head"),
    ("head_multiply", "multiply at the head"),
    ("head_integer", "ALU, branch or system op at the head"),
    ("held_gct_full", "dispatch held: GCT full"),
    ("held_int_free_list", "dispatch held: integer free list"),
    ("held_fp_free_list", "dispatch held: FP free list"),
    ("held_issue_side", "dispatch held: issue side full"),
    ("held_branch_queue", "dispatch held: branch queue full"),
    ("held_lq_full", "dispatch held: LQ full"),
    ("held_sq_full", "dispatch held: SQ full"),
    ("held_serializer", "dispatch held behind a serializer"),
    ("other", "other"),
]

PREFETCH_FIELDS = ["hint", "next_line", "demand_hits", "dropped_itlb_miss", "dropped_no_exec",
                   "dropped_pmp", "dropped_other"]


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


REJECT_REASONS = [("set_mispredict", "set mispredict"), ("miss", "miss"),
                  ("bank_conflict", "bank conflict"), ("data_not_ready", "store data not ready"),
                  ("tlb_miss", "TLB miss"), ("store_address", "store address"), ("head", "head")]


def accepted(text, scope):
    """Count, mean and worst case of the loads of a tally that were never rejected."""
    match = re.search(rf"^PIPE load_to_use_accepted {scope} count (\d+) sum (\d+) max (\d+)$",
                      text or "", re.M)
    if not match:
        return None
    count, total, worst = (int(group) for group in match.groups())
    return count, (total / count if count else None), worst


def rejects(text, scope):
    """Rejects of a tally's loads by reason, or None."""
    pattern = rf"^PIPE load_to_use_rejects {scope}" + "".join(
        rf" {reason} (\d+)" for reason, _ in REJECT_REASONS) + "$"
    match = re.search(pattern, text or "", re.M)
    if not match:
        return None
    return {reason: int(value) for (reason, _), value in zip(REJECT_REASONS, match.groups())}


def cpi_stack(text):
    """Cycles of each cause and the instruction count, or None."""
    result = re.search(r"^RESULT cycles (\d+) instructions (\d+)", text or "", re.M)
    total = re.search(r"^CPI cycles (\d+)$", text or "", re.M)
    if not result or not total:
        return None
    counts = {}
    for cause, _ in CPI_CAUSES:
        match = re.search(rf"^CPI {cause} (\d+)$", text, re.M)
        if not match:
            return None
        counts[cause] = int(match.group(1))
    if sum(counts.values()) != int(total.group(1)):
        return None
    return counts, int(total.group(1)), int(result.group(1)), int(result.group(2))


def print_stack(logs, run_mode, where):
    """Table of cycles per committed instruction by cause, one column a kernel."""
    stacks = {kernel: cpi_stack(read(logs, kernel, run_mode)) for kernel in KERNELS}
    print(f"CPI stack{where} (cycles per committed instruction):")
    width = max(len(label) for _, label in CPI_CAUSES) + 2
    print("  " + "cause".ljust(width) + "".join(kernel.rjust(9) for kernel in KERNELS))
    for cause, label in CPI_CAUSES:
        cells = []
        for kernel in KERNELS:
            stack = stacks[kernel]
            cells.append("-" if stack is None
                         else f"{stack[0][cause] / max(stack[3], 1):.3f}")
        print("  " + label.ljust(width) + "".join(cell.rjust(9) for cell in cells))
    cells = ["-" if stacks[kernel] is None else f"{stacks[kernel][1] / max(stacks[kernel][3], 1):.3f}"
             for kernel in KERNELS]
    print("  " + "total".ljust(width) + "".join(cell.rjust(9) for cell in cells))
    missing = []
    for kernel in KERNELS:
        stack = stacks[kernel]
        if stack is None:
            print(f"  {kernel}{where}: no CPI stack (run missing or failed, or CPI lines "
                  f"missing or not adding up)")
            missing.append(f"stack {kernel}{where}")
        elif stack[1] != stack[2]:
            print(f"  {kernel}{where}: the stack counts {stack[1]} cycles, RESULT {stack[2]}")
    return missing


def prefetch(logs, run_mode, where):
    """Prefetch counts of each kernel, from the IFU's PREFETCH line."""
    missing = []
    for kernel in KERNELS:
        text = read(logs, kernel, run_mode)
        if text is None:
            print(f"Prefetch in {kernel}{where}: not measured (run missing or failed)")
            missing.append(f"prefetch {kernel}{where}")
            continue
        lines = re.findall(r"^PREFETCH hint=.*$", text, re.M)
        if not lines:
            print(f"Prefetch in {kernel}{where}: no PREFETCH line")
            continue
        pattern = "^PREFETCH " + " ".join(rf"{field}=(\d+)" for field in PREFETCH_FIELDS) + "$"
        match = re.match(pattern, lines[-1])
        if not match:
            print(f"Prefetch in {kernel}{where}: PREFETCH line not parsed: {lines[-1]}")
            missing.append(f"prefetch {kernel}{where}")
            continue
        print(f"Prefetch in {kernel}{where}: " + ", ".join(
            f"{field} {value}" for field, value in zip(PREFETCH_FIELDS, match.groups())))
    return missing


def verdict(met):
    return "met" if met else "MISSED"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", required=True)
    parser.add_argument("--mode", default="grouped")
    parser.add_argument("--load-to-use-in", action="append", default=[],
                        help="privilege and translation mode of extra load-to-use runs")
    parser.add_argument("--guest-beside", action="append", default=[],
                        help="GUEST=HOST: load-to-use of a guest mode beside that of a host mode, "
                             "both also given to --load-to-use-in")
    parser.add_argument("--stack-in", action="append", default=[],
                        help="privilege and translation mode of extra kernel runs")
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
    # Cache loads are those of the marked chase of ltu_cache. SQ loads are the loads
    # of ltu_sq's chases, from main to the end mark, that took their data from the
    # SQ (the window ltu_sq_chase, set by a plusarg). Loads that missed the DTLB in
    # any of their issues are counted apart. The figure is taken over the loads that
    # were never rejected, and the mean over every load and the rejects by reason
    # are given beside it.
    rows = []
    for run_mode, where, privilege in [(args.mode, "", "m")] + [
            (f"{args.mode}.{privilege}", f" in {privilege}", privilege)
            for privilege in args.load_to_use_in]:
        for program, label, window, kind in (("ltu_cache", "cache", "ltu_cache", "cache"),
                                             ("ltu_sq", "SQ", "ltu_sq_chase", "sq")):
            text = read(args.logs, program, run_mode)
            figure = pipe(text, "load_to_use", f"{window} {kind}")
            clean = accepted(text, f"{window} {kind}")
            counts = rejects(text, f"{window} {kind}")
            if figure is None or clean is None or counts is None:
                print(f"Load-to-use from the {label}{where}: not measured (run missing, failed, "
                      f"no such load or no reject lines)")
                missing.append(program + where)
                continue
            count, mean, worst, rejected = figure
            clean_count, clean_mean, clean_worst = clean
            if clean_mean is None:
                print(f"Load-to-use from the {label}{where}: every one of {count} loads was "
                      f"rejected, MISSED")
                missing.append(program + where)
                continue
            reasons = ", ".join(f"{name} {counts[reason]}" for reason, name in REJECT_REASONS
                                if counts[reason])
            print(f"Load-to-use from the {label}{where}: {clean_mean:.2f} cycles mean over "
                  f"{clean_count} loads not rejected (worst {clean_worst}) against "
                  f"{LOAD_TO_USE_TARGET}, {verdict(clean_mean <= LOAD_TO_USE_TARGET)}; "
                  f"over every load {mean:.2f} (worst {worst}, {count} loads, {rejected} "
                  f"rejected{': ' + reasons if reasons else ''})")
            rows.append((label, privilege, clean_count, clean_mean, clean_worst, count, mean,
                         worst, sum(counts.values()), reasons or "none"))
            for other, what in ((f"{kind}_dtlb_miss", "missed the DTLB"),
                                ("cache" if kind == "sq" else None, "read the cache")):
                if other is None:
                    continue
                apart = pipe(text, "load_to_use", f"{window} {other}")
                if apart is None:
                    print(f"  {window}{where}: no load {what}")
                else:
                    apart_counts = rejects(text, f"{window} {other}") or {}
                    apart_reasons = ", ".join(f"{name} {apart_counts[reason]}"
                                              for reason, name in REJECT_REASONS
                                              if apart_counts.get(reason))
                    print(f"  {window}{where}: {apart[0]} loads {what}, mean {apart[1]:.2f}, "
                          f"worst {apart[2]} cycles, {apart[3]} rejected"
                          f"{': ' + apart_reasons if apart_reasons else ''}")
    if rows:
        print(f"Load-to-use table (target {LOAD_TO_USE_TARGET} cycles over the loads not "
              f"rejected):")
        width = max(len(row[1]) for row in rows) + 1
        print(f"  source {'mode'.ljust(width)}loads  mean worst | all loads  mean worst | rejects")
        for label, privilege, clean_count, clean_mean, clean_worst, count, mean, worst, \
                total, reasons in rows:
            print(f"  {label:<6} {privilege:<{width}}{clean_count:>5} {clean_mean:>5.2f} "
                  f"{clean_worst:>5} | {count:>9} {mean:>5.2f} {worst:>5} | {total} ({reasons})")

    # Guest figures beside the host ones of the same translation. The target
    # holds for the guest alone, and the host figure is given for comparison.
    by_mode = {(row[0], row[1]): row for row in rows}
    for pair in args.guest_beside:
        guest, _, host = pair.partition("=")
        for label in ("cache", "SQ"):
            guest_row = by_mode.get((label, guest))
            host_row = by_mode.get((label, host))
            if guest_row is None:
                print(f"Load-to-use from the {label} in {guest} beside {host}: guest not measured")
                missing.append(f"{label} {guest}")
                continue
            beside = "host not measured" if host_row is None else \
                f"{host_row[3]:.2f} in {host} (worst {host_row[4]})"
            print(f"Load-to-use from the {label} in {guest}: {guest_row[3]:.2f} cycles (worst "
                  f"{guest_row[4]}) against {LOAD_TO_USE_TARGET}, "
                  f"{verdict(guest_row[3] <= LOAD_TO_USE_TARGET)}, beside {beside}")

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

    # CPI stacks and prefetch counts of the kernels
    for run_mode, where in [(args.mode, "")] + [(f"{args.mode}.{privilege}", f" in {privilege}")
                                               for privilege in args.stack_in]:
        missing += print_stack(args.logs, run_mode, where)
    for run_mode, where in [(args.mode, "")] + [(f"{args.mode}.{privilege}", f" in {privilege}")
                                               for privilege in args.stack_in]:
        missing += prefetch(args.logs, run_mode, where)

    sys.exit(1 if missing else 0)


if __name__ == "__main__":
    main()
