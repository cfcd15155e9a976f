#!/usr/bin/env python3
# =============================================================================
# flop_check.py : synthesized flop counts against the gate parameters
# =============================================================================
"""Synthesizes vp_top at one build, counts the flops that synthesis keeps
behind each clock gate and free-running, and compares them with the FLOPS
parameter of every gate (read from the system testbench through VPI) and
with the row of dv/sys/flop_table.h that the power test uses. Exit 0 only
when every count agrees.

--write rewrites the build's row of flop_table.h from synthesis instead.

Usage: flop_check.py --nph N --fine-w F --build DIR [--vsys PATH] [--write]
"""

import argparse
import re
import subprocess
import sys
from collections import Counter
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "sys" / "flop_table.h"

# Flops left out of the count (Violet-PWM Interface Specification, section 1.3):
# the carrier counters and the link samplers
EXCLUDED = [
    (r"u_timebase\.coarse_q\[", "coarse counter"),
    (r"u_carrier\.commit_cycle_q\[", "carrier commit counter"),
    (r"u_carrier\.shadow_cycle_q\[", "carrier shadow counter"),
    (r"u_(up|dn)_rx\.u_line_sync\.", "link sampler"),
]

ROW = re.compile(r"\{(\d+),\s*(\d+),\s*(\d+),\s*(\d+),\s*(\d+)\}")


# =============================================================================
# Counts
# =============================================================================

def read_list(path):
    """Flops per gate, free-running flops counted and excluded, by kind."""
    gates = Counter()
    free = 0
    excluded = Counter()
    gated_excluded = []
    rows = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        parts = line.split("\t")
        if len(parts) != 2:
            raise ValueError("%s:%d does not parse: %r" % (path, number, line))
        source, gate = parts
        rows += 1
        kind = next((label for pattern, label in EXCLUDED if re.match(pattern, source)), None)
        if kind:
            excluded[kind] += 1
            if gate != "-":
                gated_excluded.append(source)
        elif gate == "-":
            free += 1
        else:
            gates[gate_name(gate)] += 1
    if not rows:
        raise ValueError("%s lists no flop" % path)
    return gates, free, excluded, gated_excluded


def gate_name(instance):
    """Scope of the gate wrapper from the instance of its cell."""
    name = instance
    if name.endswith(".u_icg"):
        name = name[:-len(".u_icg")]
    return name


def read_gates(vsys):
    """FLOPS parameter of every gate and the table row, from the testbench."""
    proc = subprocess.run([str(vsys), "--test", "gate_flops"], cwd=ROOT, capture_output=True,
                          text=True, timeout=300)
    gates = {}
    table = None
    for line in proc.stdout.splitlines():
        words = line.split()
        if words[:1] == ["GATE"] and len(words) == 3:
            scope = words[1]
            if scope.startswith("vp_top."):
                scope = scope[len("vp_top."):]
            gates[scope] = int(words[2])
        elif words[:1] == ["TABLE"] and len(words) == 7:
            table = (int(words[2]), int(words[4]), int(words[6]))
    if proc.returncode != 0 or not gates:
        raise ValueError("the gate list of the testbench did not run:\n" + proc.stdout[-2000:])
    return gates, table


# =============================================================================
# Table of the power test
# =============================================================================

def write_row(nph, fine_w, free, excluded, total):
    rows = {}
    if TABLE.exists():
        for match in ROW.finditer(TABLE.read_text()):
            values = tuple(int(v) for v in match.groups())
            rows[values[:2]] = values
    rows[(nph, fine_w)] = (nph, fine_w, free, excluded, total)
    lines = ["// " + "=" * 77,
             "// flop_table.h : synthesized flop counts for the power test",
             "// " + "=" * 77,
             "// Written by dv/power/flop_check.py --write, one row per build.",
             "#pragma once",
             "",
             "namespace vp {",
             "",
             "struct FlopCount {",
             "  unsigned nph, fine_w;",
             "  unsigned free_counted;  // free-running, in the count",
             "  unsigned excluded;      // carrier counters and link samplers",
             "  unsigned total;         // every flop kept by synthesis",
             "};",
             "",
             "// NPH, FINE_W, free counted, excluded, total",
             "constexpr FlopCount kFlopTable[] = {"]
    for key in sorted(rows):
        lines.append("    {%d, %d, %d, %d, %d}," % rows[key])
    lines += ["};", "", "}  // namespace vp", ""]
    TABLE.write_text("\n".join(lines))


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--nph", type=int, required=True)
    parser.add_argument("--fine-w", type=int, required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--vsys")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--write", action="store_true")
    args = parser.parse_args()

    build = Path(args.build)
    flops = build / "flops" / "flops.tsv"
    if flops.exists():
        flops.unlink()
    code = subprocess.run(["make", "--no-print-directory", "flop-list", "BUILD=" + str(build),
                           "NPH=%d" % args.nph, "FINE_W=%d" % args.fine_w,
                           "SYNTH_THREADS=%d" % args.threads], cwd=ROOT).returncode
    if code != 0 or not flops.exists():
        print("FAIL synthesis gave no flop list")
        return 1
    gates, free, excluded, gated_excluded = read_list(flops)
    gated = sum(gates.values())
    total = gated + free + sum(excluded.values())

    print("Flops kept by synthesis at NPH=%d FINE_W=%d: %d" % (args.nph, args.fine_w, total))
    print("  behind %d clock gates   %6d" % (len(gates), gated))
    print("  free-running, counted   %6d" % free)
    for kind in sorted(excluded):
        print("  excluded, %-18s %3d" % (kind, excluded[kind]))

    if args.write:
        write_row(args.nph, args.fine_w, free, sum(excluded.values()), total)
        print("wrote the row of %s" % TABLE.relative_to(ROOT))
        return 0

    errors = []
    for source in gated_excluded:
        errors.append("excluded flop %s sits behind a clock gate" % source)
    for pattern, kind in EXCLUDED:
        if not excluded[kind]:
            errors.append("no flop matches the exclusion %s (%s)" % (pattern, kind))

    params, table = read_gates(Path(args.vsys or build / "sys" / "Vsys"))
    print("%-52s %9s %9s" % ("Clock gate", "FLOPS", "synthesis"))
    for scope in sorted(set(params) | set(gates)):
        mark = "" if params.get(scope) == gates.get(scope) else "  mismatch"
        print("%-52s %9s %9s%s" % (scope, params.get(scope, "-"), gates.get(scope, "-"), mark))
        if mark:
            errors.append("gate %s: FLOPS %s, synthesis %s" % (scope, params.get(scope, "none"),
                                                              gates.get(scope, "none")))
    print("%-52s %9d %9d" % ("Sum", sum(params.values()), gated))
    if table is None:
        errors.append("flop_table.h has no row for this build")
    elif table != (free, sum(excluded.values()), total):
        errors.append("flop_table.h gives free %d, excluded %d, total %d; synthesis gives %d, %d, %d"
                      % (table + (free, sum(excluded.values()), total)))

    for error in errors:
        print("FAIL " + error)
    print("flop counts %s" % ("agree" if not errors else "disagree"))
    return 1 if errors else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # a crash of this script is no verdict
        print("flop_check: %s" % error)
        sys.exit(4)
