#!/usr/bin/env python3
# =============================================================================
# apply.py : put one mutant into a copy of an RTL file
# =============================================================================
"""usage: apply.py FILE LINE OLD NEW

The old text is looked for at its line first and then as the only line of the
file that holds it. Exits 3 when the line is gone.
"""

import sys


def main():
    path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    text = open(path).read().split("\n")
    stripped = [entry.strip() for entry in text]
    if line <= len(text) and stripped[line - 1] == old:
        target = line
    elif stripped.count(old) == 1:
        target = stripped.index(old) + 1
    else:
        return 3
    current = text[target - 1]
    indent = current[:len(current) - len(current.lstrip())]
    text[target - 1] = indent + new
    open(path, "w").write("\n".join(text))
    return 0


if __name__ == "__main__":
    sys.exit(main())
