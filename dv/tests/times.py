#!/usr/bin/env python3
# =============================================================================
# times.py : write the run-time table of the test list
# =============================================================================
# usage: dv/tests/times.py [TEST_RESULTS] [VERILATOR_TIMES]
# The defaults are build/test/results.txt and build/verilator/times.txt. A line
# missing from a run keeps the figures of the table it replaces.

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LIST = ROOT / "dv/tests/cases/tests.txt"
TABLE = ROOT / "dv/tests/cases/times.txt"

HEADER = """\
# Wall seconds of each line of tests.txt, written by dv/tests/times.py from
# the results of make test and make test-verilator, each run on its own. The
# runners start the longest lines first, and a line marked - before them.
# name                          simulator  verilator
"""


def list_names():
    names = []
    for line in LIST.read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            names.append(words[0])
    return names


def old_table():
    table = {}
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            words = line.split()
            if len(words) == 3 and not words[0].startswith("#"):
                table[words[0]] = [words[1], words[2]]
    return table


def main():
    results = Path(sys.argv[1] if len(sys.argv) > 1 else ROOT / "build/test/results.txt")
    verilator = Path(sys.argv[2] if len(sys.argv) > 2 else ROOT / "build/verilator/times.txt")
    table = old_table()
    names = list_names()
    for name in names:
        table.setdefault(name, ["-", "-"])

    seen = 0
    if results.exists():
        for line in results.read_text().splitlines():
            match = re.match(r"^(PASS|FAIL)\s+(\S+)\s+(\d+)s\s", line)
            if match and match.group(2) in table:
                table[match.group(2)][0] = match.group(3)
                seen += 1
    if verilator.exists():
        for line in verilator.read_text().splitlines():
            words = line.split()
            if len(words) == 2 and words[0] in table and words[1].isdigit():
                table[words[0]][1] = words[1]
                seen += 1
    if seen == 0:
        sys.exit(f"no run time found in {results} or {verilator}")

    rows = [f"{name:<32}{table[name][0]:>9}{table[name][1]:>11}" for name in names]
    TABLE.write_text(HEADER + "\n".join(rows) + "\n")
    print(f"{TABLE.relative_to(ROOT)}: {len(rows)} lines, {seen} figures from this run")


if __name__ == "__main__":
    main()
