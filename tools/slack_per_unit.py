#!/usr/bin/env python3
"""Worst setup slack per unit from the synthesis endpoint report of the whole core."""

import re
import sys

LINE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")


def unit_of(pin):
    match = re.match(r"(u_[a-z0-9_]+)[./]", pin)
    return match.group(1) if match else "ports"


def main():
    worst = {}
    failing = {}
    with open(sys.argv[1]) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.strip():
                continue
            match = LINE.match(line)
            if not match:
                sys.exit(f"unparsed endpoint line: {line}")
            unit = unit_of(match.group(1))
            slack = float(match.group(2))
            if unit not in worst or slack < worst[unit][0]:
                worst[unit] = (slack, match.group(3))
            failing[unit] = failing.get(unit, 0) + (slack < 0)
    if not worst:
        sys.exit("endpoint report has no endpoint")
    print(f"{'unit':12} {'worst ps':>10} {'failing':>8}  start of the worst path")
    for unit in sorted(worst):
        slack, start = worst[unit]
        print(f"{unit:12} {slack:10.1f} {failing[unit]:8d}  {start}")
    total = sum(failing.values())
    print(f"endpoints failing 2.5 ns: {total}")


if __name__ == "__main__":
    main()
