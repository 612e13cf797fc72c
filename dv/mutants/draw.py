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

# Units, their files and the test that is run against a mutant of them
UNITS = {
    "registers": (["rtl/mrm_axil_slave.sv", "rtl/mrm_regfile.sv", "rtl/mrm_timebase.sv"], "top_regs"),
    "hints": (["rtl/mrm_hint_sched.sv", "rtl/mrm_hint_queue.sv"], "hint_sched"),
    "sense": (["rtl/mrm_sense_imon.sv", "rtl/mrm_sense_volt.sv"], "sense_imon"),
    "compensator": (["rtl/mrm_comp.sv", "rtl/mrm_comp_coef.sv", "rtl/mrm_comp_fast.sv"], "comp"),
    "divider": (["rtl/mrm_div_srt4.sv", "rtl/mrm_div_arb.sv"], "div_srt4"),
    "phase": (["rtl/mrm_phase_mgr.sv", "rtl/mrm_phase_ctrl.sv", "rtl/mrm_phase_est.sv",
               "rtl/mrm_phase_balance.sv"], "phase_ctrl"),
    "dpwm": (["rtl/mrm_dpwm.sv", "rtl/mrm_dpwm_chan.sv"], "dpwm"),
    "protection": (["rtl/mrm_protect.sv"], "protect"),
}

# Fixed operator list: (name, pattern, replacement), first match wins
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("ge-to-gt", r">=", ">"),
    ("le-to-lt", r"(?<![<])<=(?=\s*[^;]*[?)&|])", "<"),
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

CONTROL = re.compile(r"\b(if|case|else)\b|==|!=|&&|\|\||state|_q\b|valid|ready|done|busy|en\b")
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


def fault(text):
    code, _, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            new = re.sub(pattern, replacement, code, count=1)
            if new != code:
                return name, new + (("//" + comment) if comment else "")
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
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--per-unit", type=int, required=True)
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
    for unit in args.units:
        files, test = UNITS[unit]
        candidates = {"control": [], "data": []}
        for path in files:
            if not os.path.exists(path):
                continue
            for number, text in logic_lines(path):
                if (path, str(number)) in taken or fault(text) is None:
                    continue
                kind = "control" if CONTROL.search(text) and not DATA.search(text.split("<=")[-1]) else "data"
                candidates[kind].append(f"{path}:{number}")
        want_control = (args.per_unit + 1) // 2
        picks = []
        for kind, count in (("control", want_control), ("data", args.per_unit - want_control)):
            drawn = shuf(candidates[kind], args.seed)[:count]
            picks += [(kind, item) for item in drawn]
        for kind, item in picks:
            path, number = item.rsplit(":", 1)
            with open(path) as handle:
                text = handle.read().split("\n")[int(number) - 1]
            name, new = fault(text)
            new_rows.append("\t".join([f"M{next_id:02d}", unit, path, number, kind, name,
                                       text.strip(), new.strip(), test]))
            next_id += 1

    with open(args.table, "w") as handle:
        handle.write("id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n")
        for row in rows + new_rows:
            handle.write(row + "\n")
    print(f"{len(new_rows)} rows added, {len(rows) + len(new_rows)} in the table")


if __name__ == "__main__":
    sys.exit(main())
