#!/usr/bin/env python3
# =============================================================================
# prove.py : equivalence proof of one surviving mutant
# =============================================================================
"""Exit 0 only when the mutant is proved equivalent to the original unit at
every build asked for. Exit 1 when a proof fails, is not closed or runs out
of time, 2 when the mutant's line is gone and 4 when this script fails.

A failed sequential proof prints its trace as a stimulus at the unit's
ports. --task picks another task. For M09, context proves the two equal
under the rule that the miter states, cover shows that the rule leaves the
recovery path open, and stimulus runs the directed testbench on both sides
in Verilator and exits 0 when their outputs differ. --control CID runs the
proof of ID on a mutant of the same unit that its test kills, and exits 0
only when the proof finds the difference.

Usage: prove.py ID [--nph N] [--fine-w F] [--task NAME] [--control CID]
                   [--build DIR] [--jobs J] [--timeout S]
"""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

BUILDS = [(nph, fine_w) for nph in (1, 4, 8) for fine_w in (4, 5, 6)]

# Proof of each mutant: the tool, its configuration, its default task and
# the files it reads
PLANNER = ["vp_eq_clock.sv", "vp_eq_planner_miter.sv"]
PROOFS = {
    "M08": ("sby", "m08.sby", None, PLANNER),
    "M09": ("sby", "m09.sby", "trace", PLANNER),
    "M13": ("eqy", "m13.eqy", None, []),
    "M15": ("eqy", "m15.eqy", None, []),
}

# Directed stimulus of a mutant that is not equivalent: testbench and file list
STIMULI = {
    "M09": ("vp_eq_m09_tb.sv", "vp_planner.f"),
}


# =============================================================================
# Sources
# =============================================================================

def apply_mutant(mid, rtl):
    """Apply one row of the table to the copy in rtl, as run_mutant.py does."""
    rows = [r.split("\t") for r in TABLE.read_text().splitlines()[1:]]
    row = next(r for r in rows if r[0] == mid)
    file, line, old, new = row[2], row[3], row[5], row[6]

    target = rtl.parent / file
    lines = target.read_text().split("\n")
    index = int(line) - 1
    if index >= len(lines) or old not in lines[index]:
        hits = [i for i, text in enumerate(lines) if old in text]
        if not hits:
            print("%s: the old text of line %s is gone" % (mid, line))
            return False
        index = min(hits, key=lambda i: abs(i - (int(line) - 1)))
        print("%s: old text moved from line %s to %d" % (mid, line, index + 1))
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("\n".join(lines))
    print("%s: %s:%d  %s  ->  %s" % (mid, file, index + 1, old.strip(), new.strip()))
    return True


def set_up(mid, work, nph, fine_w, extra):
    """Snapshot rtl/ as gold, mutate a second snapshot as gate."""
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "gold" / "rtl")
    shutil.copytree(ROOT / "rtl", work / "gate" / "rtl")
    if not apply_mutant(mid, work / "gate" / "rtl"):
        return False
    (work / "defines.f").write_text("-DVP_NPH=%d -DVP_FINE_W=%d\n" % (nph, fine_w))
    (work / "defines_verilator.f").write_text(
        "+define+VP_NPH=%d +define+VP_FINE_W=%d\n" % (nph, fine_w))
    for name in extra:
        shutil.copy(HERE / name, work / name)
    return True


# =============================================================================
# Runs
# =============================================================================

def run(cmd, cwd, timeout, log):
    """Run cmd in its own process group, which a time-out ends as a whole."""
    # ABC can hang when TMPDIR is long, so point it at /tmp
    env = dict(os.environ, TMPDIR="/tmp")
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=cwd, env=env, stdout=out,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGTERM)
            proc.wait()
            return None


def run_eqy(config, work, jobs, timeout):
    log = work / "eqy.log"
    code = run(["eqy", "-f", "-j", str(jobs), "-d", "eqy", str(HERE / config)],
               work, timeout, log)
    text = log.read_text()
    if code is None:
        return "not closed (time-out)"
    if code == 0 and "DONE (PASS, rc=0)" in text:
        return "proved"
    if "DONE (FAIL" in text:
        failed = re.findall(r"Failed to prove equivalence of partition (\S+)", text)
        return "not equivalent (partitions %s)" % ", ".join(sorted(set(failed)))
    return "not closed (see %s)" % log


def run_sby(config, task, work, timeout):
    shutil.copy(HERE / config, work / config)
    log = work / "sby.log"
    code = run(["sby", "-f", config] + ([task] if task else []), work, timeout, log)
    text = log.read_text()
    if code is None:
        return "not closed (time-out)", None
    if code == 0 and re.search(r"DONE \(PASS, rc=0\)", text):
        if task == "cover":
            match = re.search(r"cover trace: (\S+\.vcd)", text)
            return "covered", work / match.group(1) if match else None
        if task == "trace":
            return "no difference within the bound, which is no proof", None
        return "proved", None
    match = re.search(r"counterexample trace: (\S+\.vcd)", text)
    if "DONE (FAIL" in text and match:
        return "not equivalent", work / match.group(1)
    return "not closed (see %s)" % log, None


def run_stimulus(mid, work, timeout):
    """Run the directed stimulus on both sides and compare what it prints."""
    bench, files = STIMULI[mid]
    shutil.copy(HERE / bench, work / bench)
    printed = {}
    for side in ("gold", "gate"):
        rtl = "%s/rtl" % side
        log = work / ("%s_stimulus.log" % side)
        build = ["verilator", "--binary", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                 "-f", "defines_verilator.f", "-I" + rtl, "-F", "%s/%s" % (rtl, files), bench,
                 "--top-module", Path(bench).stem, "-Mdir", "obj_" + side, "-o", "sim"]
        if run(build, work, timeout, log) != 0:
            return "not run (see %s)" % log
        if run(["./obj_%s/sim" % side], work, timeout, log) != 0:
            return "not run (see %s)" % log
        printed[side] = [l for l in log.read_text().splitlines() if l and not l.startswith("-")]
        print("%s:" % side)
        for line in printed[side]:
            print("  " + line)
    return "outputs differ" if printed["gold"] != printed["gate"] else "outputs match"


# =============================================================================
# Distinguishing trace
# =============================================================================

def read_vcd(path):
    """Top-scope values of the miter at every clock-high step."""
    names, scope, values, rows, high = {}, [], {}, [], None
    for line in path.read_text().splitlines():
        if line.startswith("$scope"):
            scope.append(line.split()[2])
        elif line.startswith("$upscope"):
            scope.pop()
        elif line.startswith("$var") and len(scope) == 1:
            parts = line.split()
            names.setdefault(parts[3], []).append(parts[4])
        elif line.startswith("#"):
            # One row per clock-high phase, taken at its last step
            if values.get("clk") == "1":
                high = dict(values)
            elif high is not None:
                rows.append(high)
                high = None
        elif line[:1] == "b":
            bits, key = line[1:].split()
            for name in names.get(key, []):
                values[name] = bits
        elif line[:1] in "01xz":
            for name in names.get(line[1:], []):
                values[name] = line[0]
    if values.get("clk") == "1":
        rows.append(dict(values))
    elif high is not None:
        rows.append(high)
    return rows


def print_planner_trace(vcd):
    """Planner inputs of each cycle and the outputs that differ."""
    states = ["OFF", "ACQUIRE", "TRACK", "HOLDOVER", "LOS"]
    print("cycle  state     lk bnd seq  | rpt acq jmp win  n   cmd    | "
          "n gold/gate  events gold/gate")
    for cycle, row in enumerate(read_vcd(vcd)):
        if row.get("rst_n") != "1":
            continue
        state = int(row["state_q"], 2)
        rpt = row["rpt_q"].zfill(32)
        line = "%5d  %-9s %s  %s   %02x   | " % (
            cycle, states[state] if state < len(states) else str(state),
            row["locked_q"], row["boundary_q"], int(row["seq_q"], 2))
        if row["rpt_valid_q"] == "1":
            line += "1   %s   %s   %02x   %-2d  %04x   | " % (
                rpt[0], rpt[1], int(rpt[2:10], 2), int(rpt[10:16], 2), int(rpt[16:], 2))
        else:
            line += "0                           | "
        line += "%2d/%-2d        %05x/%05x" % (
            int(row["gold_n"], 2), int(row["gate_n"], 2),
            int(row["gold_events"], 2), int(row["gate_events"], 2))
        print(line)


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mid")
    parser.add_argument("--nph", type=int)
    parser.add_argument("--fine-w", type=int)
    parser.add_argument("--task")
    parser.add_argument("--control")
    parser.add_argument("--build", default=str(ROOT / "build" / "h_equiv"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    if args.mid not in PROOFS:
        print("%s: no proof set up for this mutant" % args.mid)
        return 1
    if args.task == "stimulus" and args.mid not in STIMULI:
        print("%s: no stimulus set up for this mutant" % args.mid)
        return 1
    tool, config, task, extra = PROOFS[args.mid]
    task = args.task or task
    applied = args.control or args.mid

    builds = [b for b in BUILDS if (args.nph in (None, b[0])) and (args.fine_w in (None, b[1]))]
    if not builds:
        print("no build matches NPH=%s FINE_W=%s" % (args.nph, args.fine_w))
        return 4

    verdicts = []
    for nph, fine_w in builds:
        name = "%s_nph%d_fine%d" % (task or "proof", nph, fine_w)
        work = Path(args.build).resolve() / applied / name
        if not set_up(applied, work, nph, fine_w, extra):
            return 2
        if task == "stimulus":
            verdict, trace = run_stimulus(args.mid, work, args.timeout), None
        elif tool == "eqy":
            verdict, trace = run_eqy(config, work, args.jobs, args.timeout), None
        else:
            verdict, trace = run_sby(config, task, work, args.timeout)
        label = args.mid + (" " + task if task else "")
        if args.control:
            label += " on " + args.control
        print("%s NPH=%d FINE_W=%d: %s" % (label, nph, fine_w, verdict))
        if trace is not None:
            print("trace: %s" % trace)
            print_planner_trace(trace)
        verdicts.append(verdict)
        if args.control:
            continue
        if verdict not in ("proved", "covered", "outputs differ"):
            break

    if args.control:
        caught = all(v.startswith("not equivalent") for v in verdicts)
        print("%s under the proof of %s: %s" % (args.control, args.mid,
                                               "difference found" if caught else "missed"))
        return 0 if caught else 1

    passed = len(verdicts) == len(builds) and all(
        v in ("proved", "covered", "outputs differ") for v in verdicts)
    what = "proved equivalent" if task is None else "%s task passed" % task
    print("%s: %s at %d build(s)" % (args.mid, what if passed else "not proved", len(verdicts)))
    return 0 if passed else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # a crash of this script is no verdict
        print("prove: %s" % error)
        sys.exit(4)
