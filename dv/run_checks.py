#!/usr/bin/env python3
# =============================================================================
# run_checks.py : runs the per-landing checks and counts the results
# =============================================================================
"""Runs lint, unit and system tests, elaboration and mutants as separate
checks, in parallel, and prints one line per check and a closing count.

A check that cannot run (missing tool, build error, time-out) fails. A check
named in dv/known_issues.txt is reported as a known issue and does not count
as a failure, whatever its outcome.
"""

import argparse
import concurrent.futures as futures
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
COMBOS = [(n, f) for n in (1, 4, 8) for f in (4, 5, 6)]
DEFAULT = (4, 5)

# Builds of the system testbench besides the default one, with their tests
SYS_SIDE_BUILDS = {(1, 4): ["lock_cold_m16", "pulses"],
                   (8, 6): ["lock_cold_m16", "pulses"]}
UNIT_SIDE_COMBOS = [(1, 4), (8, 6)]


def known_issues():
    path = ROOT / "dv" / "known_issues.txt"
    names = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                names[name] = reason.strip()
    return names


def sys_line(line):
    """Test name and seeds of one line of the system test list. A line with
    no seed runs seed 1; an empty or comment line gives no seed."""
    words = line.split("#", 1)[0].split()
    if not words:
        return None, []
    seeds = [int(word) for word in words[1:]]
    return words[0], seeds or [1]


def unparsed(line, log):
    log.write_text("line does not parse: %r\n" % line)
    return 2


def run(cmd, log, timeout):
    with open(log, "w") as out:
        try:
            proc = subprocess.run(cmd, cwd=ROOT, stdout=out,
                                  stderr=subprocess.STDOUT, timeout=timeout,
                                  shell=isinstance(cmd, str))
            return proc.returncode
        except subprocess.TimeoutExpired:
            out.write("\ntime-out after %d s\n" % timeout)
            return 124


def make(target, build, extra, log, timeout):
    cmd = ["make", "--no-print-directory", target, "BUILD=" + str(build)]
    return run(cmd + extra, log, timeout)


class Check:
    def __init__(self, name, func, after=None):
        self.name = name
        self.func = func
        self.after = after


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/ci")
    parser.add_argument("--jobs", type=int, default=max(2, os.cpu_count() // 2))
    parser.add_argument("--only", default="")
    parser.add_argument("--list", action="store_true", help="print the check names only")
    args = parser.parse_args()

    build = ROOT / args.build
    logs = build / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    for tool in ("verilator", "slang", "make", "g++"):
        if shutil.which(tool) is None:
            print("FAIL tool-%s (not on PATH)" % tool)
            print("0 passed, 1 failed")
            return 1

    checks = []

    # Lint at every build
    for n, f in COMBOS:
        for kind in ("verilator", "slang"):
            name = "lint-%s-%d-%d" % (kind, n, f)
            checks.append((name, lambda n=n, f=f, kind=kind, name=name:
                           make("lint-" + kind + "-one", build,
                                ["NPH=%d" % n, "FINE_W=%d" % f],
                                logs / (name + ".log"), 300)))

    # Elaboration at every build
    for n, f in COMBOS:
        name = "elab-%d-%d" % (n, f)
        checks.append((name, lambda n=n, f=f, name=name:
                       make("elab-one", build, ["NPH=%d" % n, "FINE_W=%d" % f],
                            logs / (name + ".log"), 600)))

    # Unit testbenches
    units = sorted(p.name for p in (ROOT / "dv" / "unit").iterdir()
                   if (p / "tb.f").exists()) if (ROOT / "dv" / "unit").exists() else []
    for unit in units:
        for n, f in [DEFAULT] + UNIT_SIDE_COMBOS:
            name = "unit-%s-%d-%d" % (unit, n, f)
            checks.append((name, lambda unit=unit, n=n, f=f, name=name:
                           make("unit-one", build / ("b%d%d" % (n, f)),
                                ["U=" + unit, "NPH=%d" % n, "FINE_W=%d" % f],
                                logs / (name + ".log"), 900)))

    # System tests
    sys_list = ROOT / "dv" / "sys" / "tests.txt"
    sys_builds = {}
    if sys_list.exists():
        builds = {DEFAULT: sys_list.read_text().splitlines()}
        builds.update(SYS_SIDE_BUILDS)
        for (n, f), lines in builds.items():
            sub = build / ("s%d%d" % (n, f))
            for line in lines:
                try:
                    test, seeds = sys_line(line)
                except ValueError:
                    checks.append(("sys-list-%d-%d" % (n, f), lambda line=line:
                                   unparsed(line, logs / ("sys-list-%d-%d.log" % (n, f)))))
                    continue
                for index, seed in enumerate(seeds):
                    name = "sys-%s-%d-%d" % (test, n, f)
                    if index:
                        name += "-s%d" % seed
                    sys_builds[name] = (n, f)
                    checks.append((name, lambda sub=sub, n=n, f=f, test=test, seed=seed,
                                   name=name:
                                   make("sys-run", sub, ["SYS_TESTS=" + test, "NPH=%d" % n,
                                                     "FINE_W=%d" % f, "SEED=%d" % seed],
                                        logs / (name + ".log"), 1200)))

    # The servo testbench in the simulator's Verilator-compatible mode
    checks.append(("sim-unit-servo", lambda: make("unit-sim", build / "sim", ["U=servo"],
                                                  logs / "sim-unit-servo.log", 900)))

    # Line and branch coverage of every testbench against the target
    checks.append(("coverage", lambda: make("coverage", build / "cov", ["JOBS=2"],
                                            logs / "coverage.log", 1800)))

    # Mutants of the units whose own tests run in CI
    table = ROOT / "dv" / "mutants" / "mutants.tsv"
    if table.exists():
        for line in table.read_text().splitlines()[1:]:
            cols = line.split("\t")
            if len(cols) < 8 or cols[0].startswith("#"):
                continue
            mid = cols[0]
            name = "mutant-" + mid
            checks.append((name, lambda mid=mid, name=name:
                           run(["python3", "dv/mutants/run_mutant.py", mid,
                                "--build", str(build / "mutants")],
                               logs / (name + ".log"), 1500)))

    if args.only:
        checks = [c for c in checks if args.only in c[0]]
    if args.list:
        for name, _ in checks:
            print(name)
        return 0

    known = known_issues()
    passed = failed = 0
    start = time.time()

    # System builds are shared by their tests, so build them first
    prebuild = []
    for (n, f) in sorted(set(sys_builds[name] for name, _ in checks if name in sys_builds)):
        prebuild.append(((n, f), build / ("s%d%d" % (n, f))))
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pre = {pool.submit(make, str(sub / "sys" / "Vsys"), sub,
                           ["NPH=%d" % n, "FINE_W=%d" % f],
                           logs / ("sysbuild-%d-%d.log" % (n, f)), 1200): (n, f)
               for (n, f), sub in prebuild}
        for fut in futures.as_completed(pre):
            fut.result()
        jobs = {pool.submit(func): name for name, func in checks}
        for fut in futures.as_completed(jobs):
            name = jobs[fut]
            code = fut.result()
            if name in known:
                state = "PASS" if code == 0 else "FAIL"
                print("KNOWN %s %s (known issue: %s)" % (state, name, known[name]))
                passed += code == 0
                continue
            if code == 0:
                passed += 1
                print("PASS %s" % name)
            else:
                failed += 1
                print("FAIL %s (exit %d, log %s)" % (name, code,
                                                    os.path.relpath(logs / (name + ".log"), ROOT)))
            sys.stdout.flush()

    print("checks took %d s" % (time.time() - start))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
