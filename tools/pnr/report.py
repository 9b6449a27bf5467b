#!/usr/bin/env python3
"""Summary of one unit's make pnr run, read from the flow's own reports.

Usage: report.py UNIT_DIR UNIT

Reads the router's metrics (logs/.../5_2_route.json, 6_report.json), the
checks written after routing (reports/.../7_checks.rpt), the result of the
equivalence check (equiv/result.txt) and the start time of the run (start).
A missing file or field fails the report. Exit 0 only if every net is
routed, the router left no DRC violation, setup and hold slack are not
negative at any corner, the GDS was written and the routed netlist was
proved equal to the RTL.
"""
import json
import os
import sys
import time


class Missing(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise Missing(path)
    with open(path) as handle:
        return handle.read()


def metric(metrics, key, path):
    if key not in metrics:
        raise Missing("%s in %s" % (key, path))
    return metrics[key]


def main():
    unit_dir = os.path.realpath(sys.argv[1])
    unit = sys.argv[2]
    stage = os.path.join("asap7", unit, "base")
    logs = os.path.join(unit_dir, "logs", stage)
    reports = os.path.join(unit_dir, "reports", stage)
    results = os.path.join(unit_dir, "results", stage)
    lines = []
    failures = []

    try:
        route_path = os.path.join(logs, "5_2_route.json")
        route = json.loads(read(route_path))
        final_path = os.path.join(logs, "6_report.json")
        final = json.loads(read(final_path))
        checks = {}
        for line in read(os.path.join(reports, "7_checks.rpt")).splitlines():
            words = line.split()
            if words[0] in ("setup_slack", "hold_slack"):
                checks[(words[0], words[1])] = float(words[2])
            elif words[0] in ("nets", "unrouted_nets"):
                checks[words[0]] = int(words[1])
            elif words[0] != "unrouted_net":
                raise Missing("unknown line in 7_checks.rpt: " + line)
        equiv = read(os.path.join(unit_dir, "equiv", "result.txt")).strip()
        start = float(read(os.path.join(unit_dir, "start")).strip())

        for key in ("nets", "unrouted_nets"):
            if key not in checks:
                raise Missing(key + " in 7_checks.rpt")
        lines.append("unit                 enc_%s" % unit)
        lines.append("signal nets          %d" % checks["nets"])
        lines.append("unrouted nets        %d" % checks["unrouted_nets"])
        if checks["unrouted_nets"] != 0:
            failures.append("unrouted nets")

        drc = metric(route, "detailedroute__route__drc_errors", route_path)
        lines.append("router DRC count     %d" % drc)
        if drc != 0:
            failures.append("router DRC violations")

        for corner in ("WC", "BC"):
            for check in ("setup_slack", "hold_slack"):
                if (check, corner) not in checks:
                    raise Missing("%s %s in 7_checks.rpt" % (check, corner))
                slack = checks[(check, corner)]
                lines.append("%-5s slack %-2s (ps)  %.1f" % (check.split("_")[0], corner, slack))
                if slack < 0:
                    failures.append("%s slack at %s" % (check.split("_")[0], corner))

        cells = metric(final, "finish__design__instance__count__stdcell", final_path)
        cell_area = metric(final, "finish__design__instance__area__stdcell", final_path)
        macros = metric(final, "finish__design__instance__count__macros", final_path)
        macro_area = metric(final, "finish__design__instance__area__macros", final_path)
        die_area = metric(final, "finish__design__die__area", final_path)
        fill = metric(final, "finish__design__instance__area__class:fill_cell", final_path)
        lines.append("standard cells       %d (%.0f um2)" % (cells, cell_area))
        lines.append("fill and decap       %.0f um2" % fill)
        lines.append("macros               %d (%.0f um2)" % (macros, macro_area))
        lines.append("die area             %.0f um2" % die_area)

        gds = os.path.join(results, "6_final.gds")
        lines.append("GDS                  %s" % ("written" if os.path.isfile(gds) else "missing"))
        if not os.path.isfile(gds):
            failures.append("no GDS")

        lines.append("equivalence          %s" % equiv)
        if not equiv.startswith("PASS"):
            failures.append("equivalence")
        lines.append("run time             %.1f min" % ((time.time() - start) / 60.0))
    except (Missing, ValueError, IndexError) as error:
        lines.append("missing or unreadable: %s" % error)
        failures.append("report incomplete")

    print("\n".join(lines))
    if failures:
        print("RESULT FAIL: " + ", ".join(failures))
        return 1
    print("RESULT PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
