#!/usr/bin/env python3
"""Line and branch coverage of rtl/ per unit from merged Verilator coverage data."""

import argparse
import collections
import glob
import os
import re
import sys

TARGET = 90.0
KINDS = ("line", "branch")


def read_points(path):
    """Points of a Verilator coverage file as dicts, with the count under 'count'."""
    points = []
    with open(path, errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            if raw.startswith("#") or not raw.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", raw.rstrip("\n"))
            if not match:
                sys.exit(f"report: unparsed line {number} of {path}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    sys.exit(f"report: point without '{key}' on line {number} of {path}")
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def span(text):
    """Line numbers of a span such as '12-14,17'."""
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "core"


def read_exclusions(path):
    """Entries 'FILE:FIRST[-LAST] KINDS "TEXT" REASON'.

    KINDS is line, branch or both. TEXT is on the first line, and the range
    moves to the line holding TEXT nearest to FIRST, so an entry follows its
    code when lines above it change.
    """
    entries = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r'^(\S+):(\d+)(?:-(\d+))?\s+(\S+)\s+"([^"]+)"\s*(.*)$', line)
            if not match:
                sys.exit(f"report: unparsed exclusion on line {number} of {path}")
            name, first, last, kinds, anchor, reason = match.groups()
            if not reason.strip():
                sys.exit(f"report: exclusion on line {number} of {path} has no reason")
            kinds = kinds.split(",")
            if any(kind not in KINDS for kind in kinds):
                sys.exit(f"report: unknown kind on line {number} of {path}")
            first = int(first)
            last = int(last or first)
            try:
                with open(name) as source:
                    found = [index for index, text in enumerate(source, 1) if anchor in text]
            except OSError:
                sys.exit(f"report: exclusion on line {number} of {path} names a missing file")
            if not found:
                sys.exit(f"report: exclusion on line {number} of {path}: '{anchor}' not in {name}")
            shift = min(found, key=lambda index: abs(index - first)) - first
            entries.append({"file": name, "lines": set(range(first + shift, last + shift + 1)),
                            "kinds": kinds, "reason": reason,
                            "where": f"{name}:{first + shift}-{last + shift}", "used": 0})
    return entries


def excluded(entries, kind, path, numbers):
    for entry in entries:
        if kind in entry["kinds"] and entry["file"] == path and entry["lines"] & set(numbers):
            entry["used"] += 1
            return True
    return False


def read_results(unit_folder, top_files):
    """PASS and FAIL lines of the unit and top-level result files."""
    results = {"unit": [0, 0, []], "top": [0, 0, []]}
    scoped = []
    if unit_folder:
        scoped += [("unit", path) for path in sorted(glob.glob(os.path.join(unit_folder, "*.res")))]
    scoped += [("top", path) for path in top_files]
    for scope, path in scoped:
        if not os.path.exists(path):
            sys.exit(f"report: missing result file {path}")
        with open(path) as handle:
            for raw in handle:
                if raw.startswith("PASS "):
                    results[scope][0] += 1
                elif raw.startswith("FAIL "):
                    results[scope][1] += 1
                    results[scope][2].append(raw.strip()[5:])
                elif raw.strip():
                    sys.exit(f"report: unparsed line in {path}: {raw.strip()}")
    if unit_folder and results["unit"][0] + results["unit"][1] == 0:
        sys.exit("report: no unit run recorded")
    if results["top"][0] + results["top"][1] == 0:
        sys.exit("report: no top-level run recorded")
    return results


# Cover points of the test plan that the testbench counts in the log rather
# than as cover properties: name, pattern, group of the count
LOG_COVERS = (
    ("interrupt taken", r"^RESULT interrupts taken (\d+)", 1),
    ("interrupt taken within 16 cycles of a scalar flush",
     r"^MONITOR interrupts raised \d+, on a scalar flush \d+, taken close after one (\d+)", 1),
    ("snoop ReadOnce answered", r"^L2 snoops ReadOnce (\d+)", 1),
    ("snoop ReadShared answered", r"^L2 snoops ReadOnce \d+ ReadShared (\d+)", 1),
    ("snoop ReadClean answered", r"^L2 snoops .* ReadClean (\d+)", 1),
    ("snoop ReadNotSharedDirty answered", r"^L2 snoops .* ReadNotSharedDirty (\d+)", 1),
    ("snoop ReadUnique answered", r"^L2 snoops ReadUnique (\d+)", 1),
    ("snoop CleanShared answered", r"^L2 snoops ReadUnique \d+ CleanShared (\d+)", 1),
    ("snoop CleanInvalid answered", r"^L2 snoops .* CleanInvalid (\d+)", 1),
    ("snoop MakeInvalid answered", r"^L2 snoops .* MakeInvalid (\d+)", 1),
    ("snoop answered with data", r"^L2 snoop answers with data (\d+)", 1),
    ("snoop answered with PassDirty", r"^L2 snoop answers with data \d+, PassDirty (\d+)", 1),
    ("mispredicted branch in the last slot",
     r"^MONITOR mispredicts in the last slot (\d+)", 1),
    ("mispredicted branch in the last slot behind an older trap",
     r"^MONITOR mispredicts in the last slot \d+, completed \d+, behind an older trap (\d+)", 1),
)


def read_log_covers(folder):
    counts = collections.Counter()
    logs = sorted(glob.glob(os.path.join(folder, "*.log")))
    if not logs:
        sys.exit(f"report: no top-level log in {folder}")
    for path in logs:
        with open(path, errors="replace") as handle:
            text = handle.read()
        for name, pattern, group in LOG_COVERS:
            for match in re.finditer(pattern, text, re.M):
                counts[name] += int(match.group(group))
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--units", help="folder of the unit result files, if the units ran")
    parser.add_argument("--top", action="append", default=[], help="a top-level result file")
    parser.add_argument("--logs", required=True, help="folder of the top-level logs")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    points = read_points(args.data)
    entries = read_exclusions(args.exclusions)
    results = read_results(args.units, args.top)

    # Sum every instance of a point: a line counts once, whatever the hierarchy
    merged = collections.Counter()
    for point in points:
        key = (point["f"], int(point["l"]), point.get("n", ""), point["t"], point.get("o", ""),
               point.get("S", ""), point.get("page", ""))
        merged[key] += point["count"]

    # Lines are those spanned by a line or branch point, hit when one of them was
    lines = {}
    branches = {}
    covers = []
    for (path, number, column, kind, comment, lines_spanned, page), count in merged.items():
        if kind == "user":
            covers.append((path, number, page.split("/")[-1], comment, count))
            continue
        if not path.startswith("rtl/") or path.endswith("_chk.sv"):
            continue
        if kind not in KINDS:
            continue
        for line in span(lines_spanned) if lines_spanned else [number]:
            lines[(path, line)] = max(lines.get((path, line), 0), count)
        if kind == "branch":
            key = (path, number, column, comment)
            branches[key] = branches.get(key, 0) + count

    totals = collections.defaultdict(lambda: collections.Counter())
    missed = collections.defaultdict(lambda: collections.defaultdict(list))
    for (path, line), count in lines.items():
        figure = totals[unit_of(path)]
        if excluded(entries, "line", path, [line]):
            figure["line_excluded"] += 1
            continue
        figure["line"] += 1
        figure["line_hit"] += count > 0
        if count == 0:
            missed[path]["line"].append(line)
    for (path, line, column, comment), count in branches.items():
        figure = totals[unit_of(path)]
        if excluded(entries, "branch", path, [line]):
            figure["branch_excluded"] += 1
            continue
        figure["branch"] += 1
        figure["branch_hit"] += count > 0
        if count == 0:
            missed[path]["branch"].append(f"{line}:{comment}")

    unused = [entry["where"] for entry in entries if entry["used"] == 0]
    if unused:
        sys.exit("report: exclusions that match no point: " + ", ".join(unused))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    report = []
    unit_runs, top_runs = results["unit"], results["top"]
    if args.units:
        report.append(f"Unit tests under Verilator: {unit_runs[0]} passed, {unit_runs[1]} failed")
    else:
        report.append("Unit tests under Verilator: not run (COV_UNITS=1 adds them)")
    report.append(f"Top-level runs of make test: {top_runs[0]} passed, {top_runs[1]} failed")
    for scope in ("unit", "top"):
        for name in results[scope][2]:
            report.append(f"  failed: {name}")
    report.append("Failed runs count: their data up to the failure is merged.")
    report.append("")
    report.append(f"Coverage of rtl/ without the bound checkers (*_chk.sv), target {TARGET:.0f}%")
    report.append("")
    header = f"{'unit':8} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excluded':>9}  verdict"
    report.append(header)
    report.append("-" * len(header))
    grand = collections.Counter()
    short = []
    for unit in sorted(totals):
        figure = totals[unit]
        grand.update(figure)
        line_pct = percent(figure["line_hit"], figure["line"])
        branch_pct = percent(figure["branch_hit"], figure["branch"])
        verdict = "met" if line_pct >= TARGET and branch_pct >= TARGET else "missed"
        if verdict == "missed":
            short.append(unit)
        report.append(f"{unit:8} {figure['line_hit']:>7}/{figure['line']:<7} {line_pct:6.1f} "
                      f"{figure['branch_hit']:>7}/{figure['branch']:<7} {branch_pct:6.1f} "
                      f"{figure['line_excluded'] + figure['branch_excluded']:>9}  {verdict}")
    report.append("-" * len(header))
    line_pct = percent(grand["line_hit"], grand["line"])
    branch_pct = percent(grand["branch_hit"], grand["branch"])
    verdict = "met" if line_pct >= TARGET and branch_pct >= TARGET else "missed"
    report.append(f"{'total':8} {grand['line_hit']:>7}/{grand['line']:<7} {line_pct:6.1f} "
                  f"{grand['branch_hit']:>7}/{grand['branch']:<7} {branch_pct:6.1f} "
                  f"{grand['line_excluded'] + grand['branch_excluded']:>9}  {verdict}")
    report.append("")
    report.append("Units below the target: " + (", ".join(short) if short else "none"))
    report.append("")
    report.append("Exclusions (dv/coverage/exclusions.txt):")
    for entry in entries:
        report.append(f"  {entry['where']} {','.join(entry['kinds'])}: {entry['used']} excluded, "
                      f"{entry['reason']}")
    report.append("")
    report.append("Cover properties, hits in all runs:")
    for path, number, module, name, count in sorted(covers):
        report.append(f"  {path}:{number} {module}.{name} {count}"
                      + ("" if count else "  NOT HIT"))
    report.append("")
    report.append("Cover points of the test plan counted in the top-level logs:")
    log_counts = read_log_covers(args.logs)
    for name, _, _ in LOG_COVERS:
        report.append(f"  {name} {log_counts[name]}" + ("" if log_counts[name] else "  NOT HIT"))
    report.append("")

    with open(args.out, "w") as handle:
        handle.write("\n".join(report) + "\n")
    detail = os.path.join(os.path.dirname(args.out), "uncovered.txt")
    with open(detail, "w") as handle:
        for path in sorted(missed):
            for kind in KINDS:
                if missed[path][kind]:
                    items = sorted(missed[path][kind], key=lambda x: int(str(x).split(":")[0]))
                    handle.write(f"{path} {kind}: {' '.join(str(item) for item in items)}\n")
    print("\n".join(report))
    print(f"Uncovered lines and branches: {detail}")


if __name__ == "__main__":
    main()
