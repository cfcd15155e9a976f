#!/usr/bin/env python3
# =============================================================================
# draw.py : draws one-line RTL faults for the mutant table
# =============================================================================
"""Draws NUMBER lines of a unit's RTL with shuf, half of them from control
logic, and picks each line's fault from a fixed list of operators. New rows
are appended to mutants.tsv; rows already there are never redrawn.

Usage: draw.py UNIT NUMBER TEST [--seed S]
"""

import argparse
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest"

# Fixed operator list: (class, pattern, replacement)
OPERATORS = [
    ("control", r"==", "!="),
    ("control", r"!=", "=="),
    ("control", r"&&", "||"),
    ("control", r"\|\|", "&&"),
    ("control", r"(?<![<>=!])<(?![<=])", "<="),
    ("control", r"(?<![<>=!-])>(?![>=])", ">="),
    ("control", r"<=(?= *[^ ;]*\)|.*\?)", "<"),
    ("control", r"if \(", "if (!"),
    ("control", r"1'b1", "1'b0"),
    ("control", r"1'b0", "1'b1"),
    ("data", r"(?<![+])\+(?![+:=])", "-"),
    ("data", r"(?<![-])-(?![-:>=])", "+"),
    ("data", r"(?<![<])<<(?![<=])", ">>"),
    ("data", r"(?<![>])>>>?(?![>=])", "<<"),
    ("data", r"(?<![&])&(?![&])", "|"),
    ("data", r"(?<![|])\|(?![|])", "&"),
    ("data", r"\^", "&"),
    ("data", r"~", ""),
]

CONTROL_HINT = re.compile(r"\bif\b|\bcase\b|==|!=|&&|\|\||state|_d = |_q <= |\?|1'b[01]")


def body_lines(path):
    lines = path.read_text().splitlines()
    start = next((i for i, l in enumerate(lines) if re.match(r"\s*\);\s*$", l)), 0)
    out = []
    for number, text in enumerate(lines, 1):
        code = text.split("//", 1)[0]
        if number <= start + 1 or not code.strip():
            continue
        if re.search(r"`VP_|assert|cover|\$error|\$display|localparam|parameter|FLOPS|"
                     r"\|->|\|=>|\$past|\$stable|\$rose|\$fell|##|"
                     r"typedef|import|include|^\s*(logic|input|output|wire)\b", code):
            continue
        out.append((number, text))
    return out


def mask_selects(code):
    # Bit selects stay untouched: blank their contents for the search
    out, depth = [], 0
    for char in code:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        out.append(" " if depth > 0 and char not in "[]" else char)
    return "".join(out)


def applicable(text):
    code = text.split("//", 1)[0]
    masked = mask_selects(code)
    # A nonblocking assignment is no comparison
    masked = re.sub(r"^(\s*[\w.\[\] ]+?)<=", lambda m: m.group(1) + "  ", masked)
    found = []
    for klass, pattern, repl in OPERATORS:
        match = re.search(pattern, masked)
        if match:
            new = code[:match.start()] + repl + code[match.end():]
            found.append((klass, code, new))
    return found


def shuf(items, count):
    proc = subprocess.run(["shuf", "-n", str(count)], input="\n".join(items) + "\n",
                          capture_output=True, text=True, check=True)
    return [line for line in proc.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("number", type=int)
    parser.add_argument("test")
    args = parser.parse_args()

    path = ROOT / "rtl" / (args.unit + ".sv")
    rows = TABLE.read_text().splitlines() if TABLE.exists() else [HEADER]
    used = {(r.split("\t")[2], r.split("\t")[3]) for r in rows[1:]}
    next_id = max([int(r.split("\t")[0][1:]) for r in rows[1:]] + [0]) + 1

    control, data = [], []
    for number, text in body_lines(path):
        if ("rtl/" + path.name, str(number)) in used:
            continue
        faults = applicable(text)
        if not faults:
            continue
        # The line's class is where it sits: a decision or state update is
        # control logic, anything else the datapath
        klass = "control" if CONTROL_HINT.search(text.split("//", 1)[0]) else "data"
        pick = [(klass, old, new) for _, old, new in faults]
        (control if klass == "control" else data).append((number, pick))

    half = args.number // 2
    chosen = []
    for pool, count in ((control, args.number - half), (data, half)):
        keys = shuf([str(n) for n, _ in pool], count)
        index = dict(pool)
        for key in keys:
            faults = index[int(key)]
            pick = shuf([str(i) for i in range(len(faults))], 1)[0]
            klass, old, new = faults[int(pick)]
            chosen.append((int(key), klass, old.strip(), new.strip()))

    with open(TABLE, "w") as out:
        out.write("\n".join(rows) + "\n")
        for number, klass, old, new in sorted(chosen):
            out.write("M%02d\t%s\trtl/%s\t%d\t%s\t%s\t%s\t%s\n" % (
                next_id, args.unit, path.name, number, klass, old, new, args.test))
            next_id += 1


if __name__ == "__main__":
    main()
