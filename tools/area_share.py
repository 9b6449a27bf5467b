#!/usr/bin/env python3
"""Standard-cell area per unit from the synthesis cell report, macros excluded."""

import re
import sys

MACRO = re.compile(r"^fake(ram|regfile)")
SHARE_UNITS = ("enc_map", "enc_isu", "enc_gct")


def read_report(path):
    units = {}
    module = None
    with open(path) as handle:
        for line in handle:
            header = re.match(r"^=== (.+?) ===", line)
            if header:
                module = header.group(1)
                units.setdefault(module, {"cells": 0.0, "macros": 0.0})
                continue
            fields = line.split()
            if module is None or len(fields) < 3:
                continue
            if fields[-1] == "cells":
                units[module]["cells"] = float(fields[1])
            elif MACRO.match(fields[-1]):
                units[module]["macros"] += float(fields[1])
    return units


def main():
    units = read_report(sys.argv[1])
    design = units.pop("design hierarchy")
    total = design["cells"] - design["macros"]
    if total <= 0:
        sys.exit("area report has no standard-cell total")
    print(f"{'unit':10} {'std-cell um2':>14} {'share':>7}")
    for name in sorted(units):
        area = units[name]["cells"] - units[name]["macros"]
        print(f"{name:10} {area:14.1f} {100 * area / total:6.1f}%")
    share = sum(units[n]["cells"] - units[n]["macros"] for n in SHARE_UNITS)
    print(f"{'total':10} {total:14.1f}")
    print(f"map+isu+gct share {100 * share / total:.1f}% (limit 20%)")


if __name__ == "__main__":
    main()
