#!/usr/bin/env python3
# =============================================================================
# check_layout.py : sign-off figures of the routed block
# =============================================================================
"""Read the layout reports, print the figures and fail on any fault.

usage: syn/check_layout.py REPORTS_DIR

The flow writes its reports to reports/PLATFORM/DESIGN/VARIANT, so the block
is named by the folder above REPORTS_DIR.
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

FIGURE_KEYS = {
    "timing": [f"{check}_slack_{corner}" for corner in CORNERS for check in ("setup", "hold")],
    "area": [
        "logic_cells",
        "physical_cells",
        "hold_buffers",
        "cell_area_um2",
        "core_area_um2",
        "die_area_um2",
        "utilization_percent",
    ],
    "wiring": ["signal_nets", "unrouted_nets"],
}

# Sections of the final timing report and the one line each must hold
FINISH_SECTIONS = {
    "report_tns": r"tns max (\S+)",
    "report_worst_slack": r"worst slack max (\S+)",
    "setup_violation_count": r"setup violation count (\d+)",
    "hold_violation_count": r"hold violation count (\d+)",
    "max_slew_violation_count": r"max slew violation count (\d+)",
    "max_cap_violation_count": r"max cap violation count (\d+)",
    "max_fanout_violation_count": r"max fanout violation count (\d+)",
}

NUMBER = re.compile(r"^-?\d+(\.\d+)?$")
RULE = "=" * 74
DASHES = "-" * 74


class ReportError(Exception):
    pass


def read_report(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


# ---------------------------------------------------------------------------
# Figures written by the final hook
# ---------------------------------------------------------------------------
def parse_figures(path):
    figures = {}
    section = None
    for number, line in enumerate(read_report(path), 1):
        if not line.strip():
            continue
        if line.startswith("== "):
            section = line[3:].strip()
            if section not in FIGURE_KEYS:
                raise ReportError(f"{path}:{number}: unknown section '{section}'")
            figures[section] = {}
            continue
        words = line.split()
        if section is None or len(words) != 2 or not NUMBER.match(words[1]):
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        if words[0] not in FIGURE_KEYS[section]:
            raise ReportError(f"{path}:{number}: unknown figure '{words[0]}'")
        figures[section][words[0]] = float(words[1])
    for section, keys in FIGURE_KEYS.items():
        if section not in figures:
            raise ReportError(f"{path}: no section '{section}'")
        for key in keys:
            if key not in figures[section]:
                raise ReportError(f"{path}: no figure '{key}' in section '{section}'")
    return figures


# ---------------------------------------------------------------------------
# Router DRC report: records of a type line and indented detail lines
# ---------------------------------------------------------------------------
def count_drc(path):
    violations = 0
    detail = re.compile(r"^\s+(srcs:|congestion information:|bbox = )")
    for number, line in enumerate(read_report(path), 1):
        if not line.strip():
            continue
        if line.startswith("violation type:"):
            violations += 1
        elif not (violations and detail.match(line)):
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
    return violations


# ---------------------------------------------------------------------------
# Final timing report: the sections above, each in full
# ---------------------------------------------------------------------------
def parse_finish(path):
    lines = read_report(path)
    sections = {}
    index = 0
    while index < len(lines):
        if lines[index] == RULE and index + 2 < len(lines) and lines[index + 2] == DASHES:
            title = lines[index + 1].split(" ", 1)[1] if " " in lines[index + 1] else ""
            body = []
            index += 3
            while index < len(lines) and lines[index] != RULE:
                body.append(lines[index])
                index += 1
            sections[title] = body
        else:
            index += 1
    values = {}
    for title, pattern in FINISH_SECTIONS.items():
        if title not in sections:
            raise ReportError(f"{path}: no section '{title}'")
        body = [line for line in sections[title] if line.strip()]
        if len(body) != 1:
            raise ReportError(f"{path}: section '{title}' holds {len(body)} lines, not 1")
        match = re.fullmatch(pattern, body[0].strip())
        if not match:
            raise ReportError(f"{path}: unparsed line '{body[0]}' in section '{title}'")
        values[title] = float(match.group(1))
    return values


def main():
    if len(sys.argv) != 2:
        print(next(line for line in __doc__.splitlines() if line.startswith("usage:")))
        return 2
    reports = Path(sys.argv[1])
    design = reports.resolve().parent.name
    try:
        figures = parse_figures(reports / "6_figures.rpt")
        drc = count_drc(reports / "5_route_drc.rpt")
        finish = parse_finish(reports / "6_finish.rpt")
    except ReportError as error:
        print(f"FAIL {error}")
        return 1

    timing = figures["timing"]
    area = figures["area"]
    wiring = figures["wiring"]
    print(f"Layout of {design}")
    print(f"  cells                  {area['logic_cells']:.0f} logic, "
          f"{area['physical_cells']:.0f} tap and fill")
    print(f"  hold buffers           {area['hold_buffers']:.0f}")
    print(f"  cell area              {area['cell_area_um2']:.1f} um2")
    print(f"  core area              {area['core_area_um2']:.1f} um2 "
          f"(die {area['die_area_um2']:.1f} um2)")
    print(f"  utilization            {area['utilization_percent']:.1f} %")
    print("  corner   setup slack   hold slack")
    for corner in CORNERS:
        print(f"  {corner:<6} {timing['setup_slack_' + corner]:>10.1f} ps "
              f"{timing['hold_slack_' + corner]:>9.1f} ps")
    print(f"  signal nets            {wiring['signal_nets']:.0f}, "
          f"{wiring['unrouted_nets']:.0f} unrouted")
    print(f"  router DRC             {drc} violations")
    print(f"  slew, cap, fanout      {finish['max_slew_violation_count']:.0f}, "
          f"{finish['max_cap_violation_count']:.0f}, "
          f"{finish['max_fanout_violation_count']:.0f} violations")

    faults = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = timing[f"{check}_slack_{corner}"]
            if slack < 0:
                faults.append(f"{check} slack {slack:.1f} ps at {corner}")
    if wiring["unrouted_nets"] > 0:
        faults.append(f"{wiring['unrouted_nets']:.0f} unrouted nets")
    if wiring["signal_nets"] == 0:
        faults.append("no signal net found")
    if drc > 0:
        faults.append(f"{drc} router DRC violations")
    if finish["report_worst_slack"] < 0 or finish["report_tns"] < 0:
        faults.append("negative slack in the final timing report")
    for title in ("setup_violation_count", "hold_violation_count", "max_slew_violation_count",
                  "max_cap_violation_count", "max_fanout_violation_count"):
        if finish[title] > 0:
            faults.append(f"{title.replace('_', ' ')} {finish[title]:.0f}")
    for fault in faults:
        print(f"FAIL {fault}")
    if faults:
        return 1
    print("PASS layout")
    return 0


if __name__ == "__main__":
    sys.exit(main())
