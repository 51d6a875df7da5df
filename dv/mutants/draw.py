#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines with shuf and pick their faults
# =============================================================================
"""Draws RTL lines for one-line faults and appends them to mutants.tsv.

Candidate lines are code lines of the eleven units that one of the fixed
operators applies to.  A line is control logic when it decides a branch, a
handshake or a state; the rest is data path.  shuf draws from each class with
a fixed random source, so a draw is repeatable.  Rows already in the table are
kept; a later draw only adds rows on lines not yet taken.
"""

import argparse
import pathlib
import random
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = pathlib.Path(__file__).resolve().parent / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne",   r"==",               "!="),
    ("ne-to-eq",   r"!=",               "=="),
    ("and-to-or",  r"&&",               "||"),
    ("or-to-and",  r"\|\|",             "&&"),
    ("not-drop",   r"!(?=[\w(])",       ""),
    ("inv-drop",   r"~(?=[\w(])",       ""),
    ("one-to-0",   r"1'b1",             "1'b0"),
    ("zero-to-1",  r"1'b0",             "1'b1"),
    ("plus-minus", r"\+ 1'b1",          "- 1'b1"),
    ("minus-plus", r"- 1'b1",           "+ 1'b1"),
    ("lt-to-le",   r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
    ("gt-to-ge",   r"(?<=[\w)\]]) > (?=[\w(])", " >= "),
    ("band-bor",   r"(?<=[\w)\]]) & (?=[\w(!~])", " | "),
    ("bor-band",   r"(?<=[\w)\]]) \| (?=[\w(!~])", " & "),
]

# Unit by file prefix, and the test that each unit's rows run
UNITS = {
    "rtl/core/bft_core_port":    ("core_port",    "core_port_random"),
    "rtl/l1/bft_l1_pipe":        ("l1_pipe",      "l1_pipe_random_tx"),
    "rtl/l1/bft_l1_":            ("l1_pipe",      "l1_pipe_random_tx"),
    "rtl/l1/bft_store_buffer":   ("store_buffer", "sb_random"),
    "rtl/l1/bft_l1_mshr":        ("l1_mshr",      "l1m_random"),
    "rtl/l2/bft_l2_mshr":        ("l2_mshr",      "l2m_mixed"),
    "rtl/l2/bft_snoop":          ("l2",           "l2_random_tx"),
    "rtl/l2/bft_l2_":            ("l2",           "l2_random_tx"),
    "rtl/tx/bft_cru":            ("cru",          "cru_rules_seed1"),
    "rtl/tx/bft_abort_commit":   ("abort_commit", "abort_commit_seed1"),
    "rtl/tx/bft_backoff":        ("backoff",      "backoff_bounds_counters"),
    "rtl/regs/bft_apb_regs":     ("apb_regs",     "apb_regs_seed1"),
}

CONTROL_WORDS = re.compile(r"\bif\b|\bcase\b|valid|ready|state|_en\b|enable|\bstall|\bgrant|\bkill|\?")


def unit_of(path):
    for prefix in sorted(UNITS, key=len, reverse=True):
        if path.startswith(prefix):
            return UNITS[prefix]
    return None


def candidates():
    lines = []
    for path in sorted(ROOT.glob("rtl/**/*.sv")):
        relative = path.relative_to(ROOT).as_posix()
        if relative.endswith("_chk.sv") or "/macros/" in relative or unit_of(relative) is None:
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            stripped = code.strip()
            if not stripped or stripped.startswith(("localparam", "parameter", "typedef", "import",
                                                     "input", "output", "logic", "module", "`",
                                                     "for ", "for(")):
                continue
            # Reset branches and loop bounds make no useful fault
            if re.search(r"!\s*rst_ni|genvar", code):
                continue
            if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                lines.append((relative, number, kind, text))
    return lines


def shuf(items, seed):
    # shuf reads its randomness from a file: a fixed stream makes the draw repeatable
    with tempfile.NamedTemporaryFile() as source:
        source.write((f"{seed}\n" * 65536).encode())
        source.flush()
        text = "".join(f"{index}\n" for index in range(len(items)))
        order = subprocess.run(["shuf", f"--random-source={source.name}"], input=text.encode(),
                               capture_output=True, check=True).stdout.decode().split()
    return [items[int(index)] for index in order]


def read_table():
    if not TABLE.is_file():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip() or line.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=2026)
    args = parser.parse_args()

    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [item for item in candidates() if (item[0], item[3].strip()) not in taken]
    picker = random.Random(args.seed)
    new_rows = []
    for kind, share in (("control", args.count - args.count // 2), ("data", args.count // 2)):
        for relative, number, _, text in shuf([item for item in pool if item[2] == kind], args.seed)[:share]:
            choices = [operator for operator in OPERATORS if re.search(operator[1], text.split("//", 1)[0])]
            name, pattern, replacement = picker.choice(choices)
            code, _, comment = text.partition("//")
            spans = list(re.finditer(pattern, code))
            span = picker.choice(spans)
            mutated = code[:span.start()] + replacement + code[span.end():] + ("//" + comment if comment else "")
            unit, test = unit_of(relative)
            new_rows.append({"id": f"M{len(rows) + len(new_rows) + 1:02d}", "unit": unit, "file": relative,
                             "line": str(number), "class": kind, "operator": name, "old": text.strip(),
                             "new": mutated.strip(), "test": test})

    with TABLE.open("w") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the design\n")
        handle.write("# and run against its test by run.py. Drawn by draw.py; rows are only ever added.\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows + new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"{len(new_rows)} rows added, {len(rows) + len(new_rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
