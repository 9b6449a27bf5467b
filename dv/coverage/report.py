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
            if not fields["l"].isdigit():
                sys.exit(f"report: line number '{fields['l']}' on line {number} of {path}")
            if fields["t"] not in KINDS + ("user",):
                sys.exit(f"report: point of unknown type '{fields['t']}' on line {number} "
                         f"of {path}")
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


def read_known_misses(path):
    """Entries 'UNIT line|branch REASON' or 'cover "NAME" REASON', each a
    miss of the target that the known issues list."""
    misses = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = (re.match(r'^(cover)\s+"([^"]+)"\s*(.*)$', line)
                     or re.match(r"^(\w+)\s+(line|branch)(?:\s+(.*))?$", line))
            if not match:
                sys.exit(f"report: unparsed known miss on line {number} of {path}")
            if not (match.group(3) or "").strip():
                sys.exit(f"report: known miss on line {number} of {path} has no reason")
            key = (match.group(1), match.group(2))
            if key in misses:
                sys.exit(f"report: known miss on line {number} of {path} is listed twice")
            misses[key] = match.group(3)
    return misses


def excluded(entries, kind, path, numbers):
    for entry in entries:
        if kind in entry["kinds"] and entry["file"] == path and entry["lines"] & set(numbers):
            entry["used"] += 1
            return True
    return False


def read_results(unit_folder):
    """PASS and FAIL lines of the unit result files."""
    results = [0, 0, []]
    for path in sorted(glob.glob(os.path.join(unit_folder, "*.res"))):
        with open(path) as handle:
            for raw in handle:
                if raw.startswith("PASS "):
                    results[0] += 1
                elif raw.startswith("FAIL "):
                    results[1] += 1
                    results[2].append(raw.strip()[5:])
                elif raw.strip():
                    sys.exit(f"report: unparsed line in {path}: {raw.strip()}")
    if results[0] + results[1] == 0:
        sys.exit("report: no unit run recorded")
    return results


def run_stem(label):
    """Log path of a top-level run without .log, from its result label.

    A label is top.RUN.DISPATCH or top.RUN.PRIVILEGE.DISPATCH, and RUN is a
    program or PROGRAM@VARIANT. The run script names the log
    PROGRAM.DISPATCH[.PRIVILEGE][.VARIANT].log.
    """
    parts = label.split(".")
    if parts[0] != "top" or len(parts) not in (3, 4):
        return None, None
    run, dispatch = parts[1], parts[-1]
    privilege = parts[2] if len(parts) == 4 else ""
    name, _, variant = run.partition("@")
    stem = ".".join(part for part in (name, dispatch, privilege, variant) if part)
    return run, stem


def read_top_runs(top_files, logs, without_data):
    """Top-level runs of the result files, each with its data and log, or none.

    A run named in without_data runs in the simulator and writes no data.
    A passing run without data fails the report. A failing run may have
    stopped before Verilator wrote its data, which the report then lists.
    """
    runs = []
    seen = set()
    for path in top_files:
        if not os.path.exists(path):
            sys.exit(f"report: missing result file {path}")
        with open(path) as handle:
            for raw in handle:
                if not raw.strip():
                    continue
                verdict, _, rest = raw.strip().partition(" ")
                label = rest.split()[0] if rest.split() else ""
                if verdict not in ("PASS", "FAIL") or not label:
                    sys.exit(f"report: unparsed line in {path}: {raw.strip()}")
                run, stem = run_stem(label)
                if stem is None:
                    sys.exit(f"report: unparsed run name in {path}: {label}")
                if stem in seen:
                    sys.exit(f"report: run {label} appears twice, so one run's data replaced "
                             f"the other's")
                seen.add(stem)
                entry = {"label": label, "passed": verdict == "PASS", "rest": rest,
                         "data": None, "log": None}
                if run not in without_data:
                    data = os.path.join(logs, stem + ".dat")
                    log = os.path.join(logs, stem + ".log")
                    if os.path.exists(data):
                        entry["data"], entry["log"] = data, log
                    elif entry["passed"]:
                        sys.exit(f"report: passing run {label} left no coverage data ({data})")
                runs.append(entry)
    for run in without_data:
        if not any(entry["label"].split(".")[1] == run for entry in runs):
            sys.exit(f"report: run {run} given as without data is in no result file")
    if not any(entry["data"] for entry in runs):
        sys.exit("report: no top-level run left coverage data")
    return runs


# Cover properties of the bound checkers and monitors
COVER = re.compile(r"(?:\b(\w+)\s*:\s*)?\bcover\s+property\b")


def strip_comments(text):
    """Text with its comments blanked, line breaks kept."""
    def blank(match):
        return re.sub(r"[^\n]", " ", match.group(0))
    return re.sub(r"/\*.*?\*/|//[^\n]*", blank, text, flags=re.S)


def read_expected_covers(folders):
    """(file, name) of every labelled cover property in the sources of the folders.

    The sources are searched rather than the file lists of the build, so a
    checker dropped from its list fails as absent from the data.
    """
    files = []
    for folder in folders:
        found = sorted(glob.glob(os.path.join(folder, "**", "*.sv"), recursive=True))
        if not found:
            sys.exit(f"report: no source in {folder}")
        files.extend(found)
    expected = set()
    for path in files:
        with open(path) as handle:
            text = strip_comments(handle.read())
        for match in COVER.finditer(text):
            number = text.count("\n", 0, match.start()) + 1
            if not match.group(1):
                sys.exit(f"report: cover property without a label at {path}:{number}")
            expected.add((path, match.group(1)))
    if not expected:
        sys.exit("report: no cover property found in " + ", ".join(folders))
    return expected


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


def read_log_covers(logs):
    """Counts of the log points, None for a point no log printed."""
    counts = {name: None for name, _, _ in LOG_COVERS}
    if not logs:
        sys.exit("report: no top-level log to read")
    for path in logs:
        if not os.path.exists(path):
            sys.exit(f"report: missing log {path}")
        with open(path, errors="replace") as handle:
            text = handle.read()
        for name, pattern, group in LOG_COVERS:
            for match in re.finditer(pattern, text, re.M):
                counts[name] = (counts[name] or 0) + int(match.group(group))
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", help="merged coverage data")
    parser.add_argument("--exclusions")
    parser.add_argument("--known-misses", help="misses of the target listed as known issues")
    parser.add_argument("--units", help="folder of the unit result files, if the units ran")
    parser.add_argument("--top", action="append", default=[], help="a top-level result file")
    parser.add_argument("--without-data", action="append", default=[],
                        help="a top-level run in the simulator, which writes no data")
    parser.add_argument("--logs", required=True, help="folder of the top-level logs")
    parser.add_argument("--covers", action="append", default=[],
                        help="folder of checkers and monitors whose cover properties must all "
                             "be in the data")
    parser.add_argument("--rtl-unit", action="append", default=[],
                        help="a unit of rtl/ that must have line and branch points")
    parser.add_argument("--list-data", help="write the top-level data files to merge and stop")
    parser.add_argument("--out")
    args = parser.parse_args()

    runs = read_top_runs(args.top, args.logs, set(args.without_data))
    if args.list_data:
        with open(args.list_data, "w") as handle:
            handle.writelines(entry["data"] + "\n" for entry in runs if entry["data"])
        return
    for option in ("data", "exclusions", "known_misses", "out"):
        if getattr(args, option) is None:
            parser.error(f"--{option.replace('_', '-')} is needed for the report")
    if not args.covers or not args.rtl_unit:
        parser.error("--covers and --rtl-unit are needed for the report")

    points = read_points(args.data)
    entries = read_exclusions(args.exclusions)
    known = read_known_misses(args.known_misses)
    unit_runs = read_results(args.units) if args.units else None
    expected = read_expected_covers(args.covers)
    merged_runs = [entry for entry in runs if entry["data"]]
    log_counts = read_log_covers([entry["log"] for entry in merged_runs])

    # Sum every instance of a point: a line counts once, whatever the hierarchy
    merged = collections.Counter()
    for point in points:
        key = (point["f"], int(point["l"]), point.get("n", ""), point["t"], point.get("o", ""),
               point.get("S", ""), point.get("page", ""))
        merged[key] += point["count"]

    # Lines are those spanned by a line or branch point, hit when one of them was
    lines = {}
    branches = {}
    covers = collections.Counter()
    for (path, number, column, kind, comment, lines_spanned, page), count in merged.items():
        if kind == "user":
            covers[(path, page.split("/")[-1], comment)] += count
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

    # A unit without points fails rather than counting as met
    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    report = []
    if unit_runs:
        report.append(f"Unit tests under Verilator: {unit_runs[0]} passed, {unit_runs[1]} failed")
        for name in unit_runs[2]:
            report.append(f"  failed: {name}")
    else:
        report.append("Unit tests under Verilator: not run (COV_UNITS=1 adds them)")
    passed = sum(entry["passed"] for entry in merged_runs)
    report.append(f"Top-level runs of make test merged: {passed} passed, "
                  f"{len(merged_runs) - passed} failed")
    for entry in merged_runs:
        if not entry["passed"]:
            report.append(f"  failed: {entry['rest']}")
    report.append("Failed runs count: their data up to the failure is merged.")
    for entry in runs:
        if entry["data"] is None:
            if entry["label"].split(".")[1] in args.without_data:
                why = "runs in the simulator, no data"
            else:
                why = "failed before writing its data"
            report.append(f"  not merged: {entry['label']} ({why})")
    listed = {os.path.abspath(entry["data"]) for entry in merged_runs}
    strays = [path for path in sorted(glob.glob(os.path.join(args.logs, "*.dat")))
              if os.path.abspath(path) not in listed]
    if strays:
        report.append(f"Data files in {args.logs} of no run of make test, not merged: "
                      f"{len(strays)}")
    report.append("")
    report.append(f"Coverage of rtl/ without the bound checkers (*_chk.sv), target {TARGET:.0f}%")
    report.append("")
    header = f"{'unit':8} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excluded':>9}  verdict"
    report.append(header)
    report.append("-" * len(header))
    grand = collections.Counter()
    short = []
    shortfalls = []
    for unit in sorted(set(totals) | set(args.rtl_unit)):
        figure = totals[unit]
        grand.update(figure)
        line_pct = percent(figure["line_hit"], figure["line"])
        branch_pct = percent(figure["branch_hit"], figure["branch"])
        verdict = "met" if line_pct >= TARGET and branch_pct >= TARGET else "missed"
        if verdict == "missed":
            short.append(unit)
        for kind, figure_pct in (("line", line_pct), ("branch", branch_pct)):
            if figure_pct < TARGET:
                noun = "lines" if kind == "line" else "branches"
                text = (f"{unit} {noun} {figure_pct:.1f}%" if figure[kind]
                        else f"{unit}: no {noun} counted")
                shortfalls.append((unit, kind, text))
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
    report.append("The excluded column counts excluded lines and excluded branches together.")
    report.append("")
    report.append("Units below the target: " + (", ".join(short) if short else "none"))
    report.append("")
    report.append("Exclusions (dv/coverage/exclusions.txt):")
    for entry in entries:
        report.append(f"  {entry['where']} {','.join(entry['kinds'])}: {entry['used']} excluded, "
                      f"{entry['reason']}")
    report.append("")

    # Every cover property of the lists must be in the data, and every log
    # point in some log, or its check could not run
    found = {(path, name) for path, _, name in covers}
    absent = sorted(f"{path}:{name}" for path, name in expected - found)
    absent += [f"log: {name}" for name, count in log_counts.items() if count is None]
    hits = [(f"{module}.{name}", count) for (path, module, name), count in sorted(covers.items())]
    hits += [(name, count) for name, count in log_counts.items() if count is not None]
    not_hit = [name for name, count in hits if count == 0]
    total = len(hits) + len(absent)

    report.append(f"Cover points: {len(hits) - len(not_hit)} of {total} hit")
    report.append("Not hit: " + (", ".join(not_hit) if not_hit else "none"))
    report.append("Absent from the data: " + (", ".join(absent) if absent else "none"))
    report.append("")
    report.append("Cover properties, hits in all runs:")
    for (path, module, name), count in sorted(covers.items()):
        report.append(f"  {path} {module}.{name} {count}" + ("" if count else "  NOT HIT"))
    report.append("")
    report.append("Cover points of the test plan counted in the top-level logs:")
    for name, _, _ in LOG_COVERS:
        count = log_counts[name]
        report.append(f"  {name} " + ("ABSENT" if count is None
                                      else f"{count}" + ("" if count else "  NOT HIT")))
    report.append("")
    # Every miss of the target fails, unless the known issues list it
    misses = [(key, text) for *key, text in shortfalls]
    misses += [(("cover", name), f"cover point {name} not hit") for name in not_hit]
    unlisted = [text for key, text in misses if tuple(key) not in known]
    listed = [f"{text} ({known[tuple(key)]})" for key, text in misses if tuple(key) in known]
    stale = [" ".join(key) for key in known if key not in {tuple(k) for k, _ in misses}]
    report.append("Known misses (dv/coverage/known_misses.txt): "
                  + ("; ".join(listed) if listed else "none"))
    failures = []
    if unlisted:
        failures.append(f"{len(unlisted)} misses of the target: " + ", ".join(unlisted))
    if stale:
        failures.append("known misses that are now met: " + ", ".join(stale))
    if absent:
        failures.append(f"{len(absent)} cover points are absent from the data, so their "
                        f"checks did not run: " + ", ".join(absent))
    report.append("")
    if failures:
        outcome = ["FAILED: " + failure for failure in failures]
    else:
        outcome = ["PASSED: coverage target met"
                   + (f" but for {len(listed)} known misses" if listed else "")]

    with open(args.out, "w") as handle:
        handle.write("\n".join(report + outcome) + "\n")
    detail = os.path.join(os.path.dirname(args.out), "uncovered.txt")
    with open(detail, "w") as handle:
        for path in sorted(missed):
            for kind in KINDS:
                if missed[path][kind]:
                    items = sorted(missed[path][kind], key=lambda x: int(str(x).split(":")[0]))
                    handle.write(f"{path} {kind}: {' '.join(str(item) for item in items)}\n")
    print("\n".join(report))
    print(f"Uncovered lines and branches: {detail}")
    print("\n".join(outcome))
    if failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
