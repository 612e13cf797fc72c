#!/usr/bin/env python3
# =============================================================================
# report.py : line, branch and cover-point figures from merged data
# =============================================================================
"""Usage: report.py MERGED.dat EXCLUSIONS TEST_PLAN RTL_DIR [BLOCK]

Prints one table row per RTL file of BLOCK (regulator, the default, or dpc),
the exclusions with their counts and one verdict line per check (PASS or
FAIL, then the check name). Both blocks are held to 90% of lines and
branches and to every cover point of their test plan.
"""

import os
import re
import sys

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
TARGET = 90.0

# Cover points of these testbench folders must all be in the block's test
# plan, and only these count for it, because the two benches share some
# names. The formal benches carry cover statements of their own.
OWNED_DIRS = {"regulator": ("dv/tb/", "dv/unit/"), "dpc": ("dv/dpc/",)}

# Generic wrappers that both blocks use
SHARED_FILES = {"mrm_axil_pkg.sv", "mrm_axil_slave.sv", "mrm_sync.sv", "mrm_rst_sync.sv"}


def in_block(name, block):
    if block == "dpc":
        return name.startswith("mrm_dpc_") or name in SHARED_FILES
    return not name.startswith("mrm_dpc_")


# -----------------------------------------------------------------------------
# Merged data
# -----------------------------------------------------------------------------
def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)\s*$")
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            found = pattern.match(text)
            if not found:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in found.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(found.group(2))
            points.append(fields)
    return points


def span_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# -----------------------------------------------------------------------------
# Exclusions: file | lines A-B "TEXT", at "TEXT" +N, match REGEX or region
# START .. END | reason
# -----------------------------------------------------------------------------
def read_exclusions(path, rtl_files):
    entries = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            columns = [column.strip() for column in re.split(r"\s+\|\s+", text.strip())]
            if len(columns) != 3 or not all(columns):
                raise ValueError(f"{path}:{number}: expected FILE | WHERE | REASON")
            name, where, reason = columns
            kind, _, argument = where.partition(" ")
            names = sorted(rtl_files) if name == "*" else [name]
            lines = {}
            for file_name in names:
                if file_name not in rtl_files:
                    raise ValueError(f"{path}:{number}: no RTL file {file_name}")
                source = rtl_files[file_name]
                lines[file_name] = select_lines(source, kind, argument.strip(), path, number)
            if not any(lines.values()):
                raise ValueError(f"{path}:{number}: matches no line")
            entries.append({"number": number, "name": name, "where": where,
                            "reason": reason, "lines": lines})
    return entries


def select_lines(source, kind, argument, path, number):
    selected = set()
    if kind == "lines":
        # The quoted text must still stand on the first line of the range
        found = re.fullmatch(r'(\d+)-(\d+) "(.+)"', argument)
        if not found or int(found.group(2)) > len(source):
            raise ValueError(f"{path}:{number}: bad line range {argument}")
        first, last, text = int(found.group(1)), int(found.group(2)), found.group(3)
        if text not in source[first - 1]:
            raise ValueError(f"{path}:{number}: line {first} no longer holds {text}")
        selected = set(range(first, last + 1))
    elif kind == "at":
        # The quoted text must stand on exactly one line, which may move
        found = re.fullmatch(r'"(.+)" \+(\d+)', argument)
        if not found:
            raise ValueError(f"{path}:{number}: bad argument {argument}")
        text, after = found.group(1), int(found.group(2))
        hits = [k + 1 for k, line in enumerate(source) if text in line]
        if len(hits) != 1:
            raise ValueError(f"{path}:{number}: {text} stands on {len(hits)} lines, not one")
        selected = set(range(hits[0], min(hits[0] + after, len(source)) + 1))
    elif kind == "match":
        regex = re.compile(argument)
        selected = {k + 1 for k, text in enumerate(source) if regex.search(text)}
    elif kind == "region":
        start, sep, end = argument.partition(" .. ")
        if not sep:
            raise ValueError(f"{path}:{number}: region needs START .. END")
        inside = False
        for k, text in enumerate(source):
            stripped = text.strip()
            if not inside and stripped.startswith(start):
                inside = True
            if inside:
                selected.add(k + 1)
                if stripped.startswith(end) and not stripped.startswith(start):
                    inside = False
        if inside:
            raise ValueError(f"{path}:{number}: region {start} not closed")
    else:
        raise ValueError(f"{path}:{number}: unknown kind {kind}")
    return selected


# -----------------------------------------------------------------------------
# Cover points named in the test plan
# -----------------------------------------------------------------------------
def plan_cover_names(path):
    names = []
    with open(path) as handle:
        for name in re.findall(r"``((?:c|cg)_[a-z0-9_]+(?:\.[a-z0-9_]+)?)``", handle.read()):
            if name not in names:
                names.append(name)
    return names


def cover_results(points, names, owned_dirs):
    results = []
    user = {}
    groups = {}
    owned = set()
    for point in points:
        if not point.get("f", "").startswith(owned_dirs):
            continue
        if point.get("t") == "user":
            owned.add(point["o"])
            user[point["o"]] = user.get(point["o"], 0) + point["count"]
        elif point.get("t") == "covergroup":
            parts = point["h"].split(".")
            key = f"{parts[0]}.{parts[1]}"
            owned.add(key)
            bins = groups.setdefault(key, {})
            bins[parts[2]] = bins.get(parts[2], 0) + point["count"]
    for name in names:
        if "." in name:
            bins = groups.get(name)
            if bins is None:
                results.append((False, name, "not in the data"))
            else:
                missed = sorted(key for key, count in bins.items() if count == 0)
                text = f"{len(bins) - len(missed)}/{len(bins)} bins"
                if missed:
                    text += ", missed " + " ".join(missed)
                results.append((not missed, name, text))
        elif name in user:
            results.append((user[name] > 0, name, f"{user[name]} hits"))
        else:
            results.append((False, name, "not in the data"))
    for name in sorted(owned - set(names)):
        results.append((False, name, "cover point missing from the test plan"))
    return results


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def share(hit, total):
    return f"{percent(hit, total):6.1f}" if total else "     -"


def main():
    if len(sys.argv) not in (5, 6):
        print(__doc__)
        return 2
    data_path, exclusion_path, plan_path, rtl_dir = sys.argv[1:5]
    block = sys.argv[5] if len(sys.argv) == 6 else "regulator"
    if block not in OWNED_DIRS:
        print(__doc__)
        return 2
    verdicts = []

    rtl_files = {}
    for name in sorted(os.listdir(rtl_dir)):
        if name.endswith(".sv") and in_block(name, block):
            with open(os.path.join(rtl_dir, name)) as handle:
                rtl_files[name] = handle.read().split("\n")

    try:
        points = read_points(data_path)
        entries = read_exclusions(exclusion_path, rtl_files)
        names = plan_cover_names(plan_path)
    except (OSError, ValueError) as error:
        print(f"error: {error}")
        print("FAIL line total (no figure)")
        print("FAIL branch total (no figure)")
        print("FAIL cover points (no figure)")
        return 1

    excluded = {name: set() for name in rtl_files}
    for entry in entries:
        for name, lines in entry["lines"].items():
            excluded[name] |= lines

    # Verilator's own points on the RTL, before exclusions, as a cross-check
    raw = {}
    for point in points:
        if point.get("t") in ("line", "branch") and point.get("f", "").startswith("rtl/"):
            key = (point["f"], point.get("l"), point.get("n"), point["t"], point.get("o"))
            raw[key] = raw.get(key, 0) + point["count"]
    raw_hit = sum(1 for count in raw.values() if count)

    # Merge over instances, parameter sets and runs by source position
    line_count = {name: {} for name in rtl_files}
    branch_count = {name: {} for name in rtl_files}
    excluded_hits = {entry["number"]: 0 for entry in entries}
    for point in points:
        if point.get("t") not in ("line", "branch"):
            continue
        name = os.path.basename(point.get("f", ""))
        if os.path.basename(os.path.dirname(point.get("f", ""))) != "rtl" or name not in rtl_files:
            continue
        start = int(point["l"])
        count = point["count"]
        for line in span_lines(point.get("S", "")):
            if line in excluded[name]:
                continue
            line_count[name][line] = max(line_count[name].get(line, 0), count)
        kind = point.get("o", "")
        if point["t"] == "branch" or kind in BRANCH_KINDS:
            if start in excluded[name]:
                for entry in entries:
                    if start in entry["lines"].get(name, ()) and count:
                        excluded_hits[entry["number"]] += 1
                continue
            key = (start, point.get("n", ""), kind)
            branch_count[name][key] = branch_count[name].get(key, 0) + count

    print(f"{'file':26s} {'lines':>15s} {'%':>6s} {'branches':>15s} {'%':>6s}")
    totals = [0, 0, 0, 0]
    missed = []
    for name in rtl_files:
        lines = line_count[name]
        branches = branch_count[name]
        if not lines and not branches:
            # Packages hold only types and constants, every module must be seen
            has_module = any(re.match(r"\s*module\s", text) for text in rtl_files[name])
            if has_module:
                verdicts.append((False, f"data of {name}: no line or branch point"))
            continue
        row = [sum(1 for c in lines.values() if c), len(lines),
               sum(1 for c in branches.values() if c), len(branches)]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{name:26s} {row[0]:7d}/{row[1]:<7d} {share(row[0], row[1])} "
              f"{row[2]:7d}/{row[3]:<7d} {share(row[2], row[3])}")
        for line in sorted(k for k, c in lines.items() if not c):
            missed.append(f"{name}:{line}: line  {rtl_files[name][line - 1].strip()}")
        for start, column, kind in sorted(k for k, c in branches.items() if not c):
            missed.append(f"{name}:{start}: {kind:5s} {rtl_files[name][start - 1].strip()}")
    print(f"{'total':26s} {totals[0]:7d}/{totals[1]:<7d} {share(totals[0], totals[1])} "
          f"{totals[2]:7d}/{totals[3]:<7d} {share(totals[2], totals[3])}")

    print("\nexclusions (entry, lines, branch points hit inside)")
    for entry in entries:
        size = sum(len(lines) for lines in entry["lines"].values())
        print(f"  {entry['name']:22s} {entry['where']:40s} {size:5d} {excluded_hits[entry['number']]:5d}"
              f"  {entry['reason']}")

    if missed:
        print("\nmissed")
        for text in missed:
            print(f"  {text}")

    print("\ncover points")
    results = cover_results(points, names, OWNED_DIRS[block])
    if not names:
        results.append((False, "test plan", "names no cover point"))
    for ok, name, text in results:
        print(f"  {'hit ' if ok else 'MISS'} {name:40s} {text}")

    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    cover_hit = sum(1 for ok, _, _ in results if ok)
    cover_pct = percent(cover_hit, len(results))
    print("\nfigures")
    print(f"  lines         {totals[0]:6d} of {totals[1]:<6d} {line_pct:6.1f}%")
    print(f"  branches      {totals[2]:6d} of {totals[3]:<6d} {branch_pct:6.1f}%")
    print(f"  cover points  {cover_hit:6d} of {len(results):<6d} {cover_pct:6.1f}%")
    print(f"  Verilator points on the RTL before exclusions {raw_hit} of {len(raw)}, "
          f"{percent(raw_hit, len(raw)):.1f}%")
    targets = [(totals[1] > 0 and line_pct >= TARGET,
                f"line total {totals[0]} of {totals[1]}, {line_pct:.1f}%"),
               (totals[3] > 0 and branch_pct >= TARGET,
                f"branch total {totals[2]} of {totals[3]}, {branch_pct:.1f}%"),
               (bool(results) and cover_hit == len(results),
                f"cover points {cover_hit} of {len(results)} hit")]
    targets += [(ok, f"cover {name} ({text})") for ok, name, text in results]
    print()
    verdicts += targets
    for ok, text in verdicts:
        print(f"{'PASS' if ok else 'FAIL'} {text}")
    return 0 if all(ok for ok, _ in verdicts) else 1


if __name__ == "__main__":
    sys.exit(main())
