#!/usr/bin/env python3
"""Print an RTL file with one row of the mutant table applied and its module renamed."""

import re
import sys

sys.path.insert(0, "dv/mutants")
import run  # noqa: E402


def main():
    row_id, path, name = sys.argv[1:4]
    row = next(row for row in run.read_table("dv/mutants/mutants.rst") if row["id"] == row_id)
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["location"].rsplit(":", 1)[1]) - 1
    if row["old"] not in lines[index]:
        found = [i for i, line in enumerate(lines) if row["old"] in line]
        if len(found) != 1:
            sys.exit(f"make_mutant: the text of {row_id} is not on one line of {path}")
        index = found[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    text = "\n".join(lines)
    text, count = re.subn(r"^module \w+", f"module {name}", text, count=1, flags=re.M)
    if count != 1:
        sys.exit(f"make_mutant: no module in {path}")
    sys.stdout.write(text)


if __name__ == "__main__":
    main()
