#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines with shuf and pick each fault
# =============================================================================
"""Append drawn mutants to the mutant table.

Lines are drawn once with shuf from the logic of each unit, half from control
logic and half from datapath logic, and each drawn line gets the first fault
of a fixed operator list that applies to it.
"""

import argparse
import os
import re
import subprocess
import sys

# Units, their files and the test that is run against a mutant of each file
UNITS = {
    "registers": [("rtl/mrm_axil_slave.sv", "top_regs_1"), ("rtl/mrm_regfile.sv", "top_regs_1"),
                  ("rtl/mrm_regfile_cfg.sv", "top_regs_1"), ("rtl/mrm_timebase.sv", "top_regs_1")],
    "hints": [("rtl/mrm_hint_sched.sv", "hint_sched"), ("rtl/mrm_hint_queue.sv", "hint_sched")],
    "sense": [("rtl/mrm_sense_imon.sv", "sense_imon"), ("rtl/mrm_sense_volt.sv", "sense_volt")],
    "compensator": [("rtl/mrm_comp.sv", "comp"), ("rtl/mrm_comp_coef.sv", "comp"),
                    ("rtl/mrm_comp_fast.sv", "comp"), ("rtl/mrm_comp_law.sv", "comp"),
                    ("rtl/mrm_comp_start.sv", "comp")],
    "divider": [("rtl/mrm_div_srt4.sv", "div_srt4"), ("rtl/mrm_div_arb.sv", "div_arb")],
    "phase": [("rtl/mrm_phase_mgr.sv", "phase_ctrl"), ("rtl/mrm_phase_ctrl.sv", "phase_ctrl"),
              ("rtl/mrm_phase_est.sv", "phase_est"), ("rtl/mrm_phase_balance.sv", "phase_balance")],
    "dpwm": [("rtl/mrm_dpwm.sv", "dpwm"), ("rtl/mrm_dpwm_chan.sv", "dpwm")],
    "protection": [("rtl/mrm_protect.sv", "protect")],
    "dpc_registers": [("rtl/mrm_dpc_regfile.sv", "dpc_unit_regfile")],
    "dpc_droop": [("rtl/mrm_dpc_droop.sv", "dpc_random_1")],
    "dpc_cap": [("rtl/mrm_dpc_tlm.sv", "dpc_tlm_hold"), ("rtl/mrm_dpc_cap.sv", "dpc_unit_cap"),
                ("rtl/mrm_dpc_mult.sv", "dpc_unit_cap")],
    "dpc_throttle": [("rtl/mrm_dpc_throttle.sv", "dpc_unit_throttle"),
                     ("rtl/mrm_dpc_pattern.sv", "dpc_unit_throttle")],
}

# Fixed operator list: (name, pattern, replacement), first match wins
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("ge-to-gt", r">=", ">"),
    ("le-to-lt", r"(?<![<])<=", "<"),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("gt-to-ge", r"(?<![->])>(?![>=])", ">="),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("add-to-sub", r"(?<![+])\+(?![+:])", "-"),
    ("sub-to-add", r"(?<![-])-(?![-:>])", "+"),
    ("ashr-to-shr", r">>>", ">>"),
    ("shr-to-shl", r"(?<![>])>>(?![>])", "<<"),
    ("not-dropped", r"!(?!=)", ""),
    ("inv-dropped", r"~", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
]

# A line is datapath logic when its expression computes with arithmetic or shifts
DATA = re.compile(r"[+\-*]|>>>|<<|>>")


def logic_lines(path):
    """Numbered lines of logic, before the assertion section."""
    out = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if re.match(r"\s*`ifndef SYNTHESIS", text):
                break
            body = text.split("//")[0].strip()
            if not body or re.match(r"(logic|input|output|localparam|parameter|import|module|typedef|end|begin|assign\s+\w+\s*=\s*'0;)", body):
                continue
            if ("<=" in body or "=" in body or body.startswith(("if", "else if", "case"))) and ";" in body or body.startswith(("if", "else if")):
                out.append((number, text.rstrip("\n")))
    return out


def expression(text):
    """The part of a line right of its assignment, or the whole condition."""
    code = text.split("//")[0]
    match = re.match(r"^\s*(?:assign\s+)?[\w.\[\]:+\-' ]+?\s*(?:<=|=)(?!=)(.*)$", code)
    if match and not re.match(r"\s*(if|else|case)\b", code):
        code = match.group(1)
    return re.sub(r"\[[^\[\]]*\]", "", code)


def fault(text):
    """First operator that applies to the expression part of a line.

    The target of an assignment and the contents of index brackets are left
    alone, so that a fault changes a value and not the shape of the code.
    """
    code, _, comment = text.partition("//")
    match = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]:+\-' ]+?\s*(?:<=|=)(?!=))(.*)$", code)
    if match and not re.match(r"\s*(if|else|case)\b", code):
        head, body = match.group(1), match.group(2)
    else:
        head, body = "", code
    masked = []

    def mask(found):
        masked.append(found.group(0))
        return f"\x00{len(masked) - 1}\x00"

    hidden = re.sub(r"\[[^\[\]]*\]", mask, body)
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, hidden):
            changed = re.sub(pattern, replacement, hidden, count=1)
            if changed != hidden:
                restored = re.sub(r"\x00(\d+)\x00", lambda m: masked[int(m.group(1))], changed)
                return name, head + restored + (("//" + comment) if comment else "")
    return None


def shuf(items, seed):
    source = f"/tmp/mrm_shuf_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items),
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--draw", nargs="+", required=True,
                        help="UNIT:COUNT:CONTROL, the lines to draw and how many of them are control")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rows = []
    taken = set()
    if os.path.exists(args.table):
        with open(args.table) as handle:
            for line in handle:
                if line.startswith("id\t") or not line.strip():
                    continue
                rows.append(line.rstrip("\n"))
                fields = line.split("\t")
                taken.add((fields[2], fields[3]))
    next_id = len(rows) + 1

    new_rows = []
    for item in args.draw:
        unit, count, want_control = item.split(":")
        count, want_control = int(count), int(want_control)
        files = dict(UNITS[unit])
        candidates = {"control": [], "data": []}
        for path in files:
            if not os.path.exists(path):
                continue
            for number, text in logic_lines(path):
                if (path, str(number)) in taken or fault(text) is None:
                    continue
                kind = "data" if DATA.search(expression(text)) else "control"
                candidates[kind].append(f"{path}:{number}")
        picks = []
        for kind, wanted in (("control", want_control), ("data", count - want_control)):
            drawn = shuf(candidates[kind], args.seed)[:wanted]
            picks += [(kind, line) for line in drawn]
        for kind, line in picks:
            path, number = line.rsplit(":", 1)
            with open(path) as handle:
                text = handle.read().split("\n")[int(number) - 1]
            name, new = fault(text)
            new_rows.append("\t".join([f"M{next_id:02d}", unit, path, number, kind, name,
                                       text.strip(), new.strip(), files[path]]))
            next_id += 1

    with open(args.table, "w") as handle:
        handle.write("id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n")
        for row in rows + new_rows:
            handle.write(row + "\n")
    print(f"{len(new_rows)} rows added, {len(rows) + len(new_rows)} in the table")


if __name__ == "__main__":
    sys.exit(main())
