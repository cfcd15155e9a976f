#!/usr/bin/env python3
# =============================================================================
# run_mutant.py : applies one mutant to a copy and runs its test
# =============================================================================
"""Exit 0 when the mutant is killed (its test fails on a check or on the
testbench's cycle watchdog), 1 when it survives or the run times out, 2 when
its line is gone, 3 when the copy does not build and 4 when this script
fails.

Usage: run_mutant.py ID [--build DIR]
"""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mid")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    rows = [r.split("\t") for r in TABLE.read_text().splitlines()[1:]]
    row = next(r for r in rows if r[0] == args.mid)
    mid, unit, file, line, klass, old, new, test = row[:8]

    work = (Path(args.build) / mid).resolve()
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for item in ("rtl", "dv", "sw", "doc", "tools", "Makefile"):
        src = ROOT / item
        if src.is_dir():
            shutil.copytree(src, work / item)
        else:
            shutil.copy(src, work / item)

    target = work / file
    lines = target.read_text().split("\n")
    index = int(line) - 1
    if index >= len(lines) or old not in lines[index]:
        # An edit above the line moves it: follow the text to its nearest
        # occurrence
        hits = [i for i, text in enumerate(lines) if old in text]
        if not hits:
            print("%s: the old text of line %s is gone" % (mid, line))
            return 2
        index = min(hits, key=lambda i: abs(i - (int(line) - 1)))
        print("%s: old text moved from line %s to %d" % (mid, line, index + 1))
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("\n".join(lines))
    print("%s: %s:%s  %s  ->  %s" % (mid, file, line, old, new))

    kind, _, name = test.partition("/")
    if kind == "unit":
        build = ["make", "--no-print-directory", "-C", str(work),
                 "build/unit_%s/Vtb" % name, "BUILD=build"]
        binary = work / "build" / ("unit_" + name) / "Vtb"
        runcmd = [str(binary), "+verilator+rand+reset+2", "+verilator+seed+1", "+seed=1"]
    else:
        build = ["make", "--no-print-directory", "-C", str(work),
                 "build/sys/Vsys", "BUILD=build"]
        binary = work / "build" / "sys" / "Vsys"
        runcmd = [str(binary), "--test", name, "--seed", "1"]

    proc = subprocess.run(build, capture_output=True, text=True)
    if proc.returncode != 0 or not binary.exists():
        print(proc.stdout[-2000:] + proc.stderr[-2000:])
        print("%s: does not build" % mid)
        return 3
    try:
        proc = subprocess.run(runcmd, cwd=work, capture_output=True, text=True,
                              timeout=args.timeout)
    except subprocess.TimeoutExpired:
        print("%s: survived (wall-clock time-out is no kill)" % mid)
        return 1
    print(proc.stdout[-3000:])
    if proc.returncode != 0:
        print("%s: killed by %s" % (mid, test))
        return 0
    print("%s: survived %s" % (mid, test))
    return 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # a crash of this script is no verdict
        print("run_mutant: %s" % error)
        sys.exit(4)
