#!/usr/bin/env python3
# =============================================================================
# run_checks.py : runs the per-landing checks and counts the results
# =============================================================================
"""Runs lint, unit and system tests, elaboration, coverage, every formal
proof task, the flop count check and the mutants with their equivalence
proofs as separate checks, in parallel, longest first, and prints one line
per check, the time of each group and a closing count.

A check that cannot run (missing tool, build error, time-out, undecided
proof) fails. A check named in dv/known_issues.txt is reported as a known
issue and does not count as a failure only when it fails by the test's own
verdict and every failure line of its log is one that the list expects. Any
other failure of a listed check counts as usual.
"""

import argparse
import concurrent.futures as futures
import importlib.util
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
COMBOS = [(n, f) for n in (1, 4, 8) for f in (4, 5, 6)]
DEFAULT = (4, 5)

# Builds of the system testbench besides the default one, with their tests
SYS_SIDE_BUILDS = {(1, 4): ["lock_cold_m16", "pulses", "cal_sweep",
                            "range_pulses_100k", "range_pulses_2m", "sawtooth_start",
                            "pnom_shrink_off"],
                   (8, 6): ["lock_cold_m16", "pulses", "enabled_flops", "cal_sweep",
                            "respread_8_3", "respread_3_8", "respread_2_16_15",
                            "respread_period", "cmd_holdover", "range_pulses_100k",
                            "range_pulses_2m", "sawtooth_start", "pnom_shrink_off",
                            "base_write_running", "chain_end 1 2 3 4 5 6 7 8 9 10",
                            "chain_end_late 1 2 3 4"]}
UNIT_SIDE_COMBOS = [(1, 4), (8, 6)]
PROOF_TIMEOUT = 1500

# System tests also run with the formal properties bound into their units
PROPS_TESTS = ["lock_cold_m16", "pulses", "no_overlap", "reset_mid", "los", "chain_2", "catchup_step"]
FORMAL_TIMEOUT = 1500


def known_issues():
    """Listed checks, each with its expected failure lines and its reason,
    and the lines that do not parse."""
    path = ROOT / "dv" / "known_issues.txt"
    names, bad = {}, []
    if path.exists():
        for number, line in enumerate(path.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            name, _, rest = line.partition(" ")
            expect = re.findall(r'"([^"]*)"', rest)
            reason = rest[rest.rfind('"') + 1:].strip()
            if not expect or not reason:
                bad.append("dv/known_issues.txt line %d" % number)
                continue
            names[name] = ([expectation(text) for text in expect], reason)
    return names, bad


def expectation(text):
    """Pattern of one expected failure line. The text is literal except for
    {any}, any text, and {max X}, a number not above X."""
    parts, limits = [], []
    for piece in re.split(r"(\{any\}|\{max [0-9.]+\})", text):
        if piece == "{any}":
            parts.append(".*?")
        elif piece.startswith("{max "):
            parts.append(r"(-?[0-9][0-9,]*(?:\.[0-9]+)?)")
            limits.append(float(piece[5:-1]))
        else:
            parts.append(re.escape(piece))
    return re.compile("".join(parts) + "$"), limits


def expected_line(line, patterns):
    for pattern, limits in patterns:
        match = pattern.match(line)
        if match and all(float(value.replace(",", "")) <= limit
                         for value, limit in zip(match.groups(), limits)):
            return True
    return False


def unexpected_failure(log, patterns):
    """Why a failed run of a listed check is not the listed failure, or None
    when the test ended by its own verdict and every failure line of its log
    is expected."""
    text = log.read_text(errors="replace") if log.exists() else ""
    lines = text.splitlines()
    verdict = [i for i, line in enumerate(lines)
               if re.match(r"FAIL \S+: [0-9]+ errors$", line)]
    if len(verdict) != 1:
        return "no verdict of the test (crash, time-out or build error)"
    if not re.search(r"\] Error 1$", text, re.M):
        return "exit code other than that of a failed test"
    errors = int(lines[verdict[0]].split()[-2])
    failures = [line[5:] for i, line in enumerate(lines)
                if line.startswith("FAIL ") and i != verdict[0]]
    if len(failures) != errors:
        return "%d errors counted, %d shown" % (errors, len(failures))
    for line in failures:
        if not expected_line(line, patterns):
            return "unexpected failure: " + line
    return None


def waived_mutants():
    """Surviving mutants waived with a reason, at most two."""
    path = ROOT / "dv" / "mutants" / "waived.tsv"
    waived = {}
    if path.exists():
        for line in path.read_text().splitlines():
            mid, _, reason = line.split("#", 1)[0].partition("\t")
            if mid.strip():
                waived[mid.strip()] = reason.strip()
    return waived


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


# Expected seconds of a check by the start of its name, longest first, for
# checks without a time recorded in the build folder
EXPECTED = [("coverage", 900), ("formal-gate_out-prove_nph4", 600),
            ("formal-respread-prove_target", 300), ("formal-link-prove", 330),
            ("formal-planner-bmc_nph4", 320), ("sys-chain", 300), ("props-chain", 300),
            ("formal-respread-prove_slew", 240), ("sys-long", 240), ("proof-", 200),
            ("formal-gate_out-prove", 200), ("mutant-", 150), ("formal-planner", 120),
            ("flops-", 120), ("sys-", 90), ("props-", 90), ("unit-", 90), ("formal-", 60),
            ("elab-", 30), ("lint-", 20)]


def expected_time(name, recorded):
    if name in recorded:
        return recorded[name]
    return next((sec for start, sec in EXPECTED if name.startswith(start)), 60)


def group_of(name):
    return name.split("-", 1)[0]


def sby_tasks(path):
    """Task names of the [tasks] section of a proof file."""
    tasks, inside = [], False
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line.startswith("["):
            inside = line == "[tasks]"
        elif inside and line:
            tasks.append(line.split()[0])
    return tasks


def equivalence_proofs():
    """Mutants whose proof script proves equivalence by default."""
    path = ROOT / "dv" / "mutants" / "equiv" / "prove.py"
    if not path.exists():
        return set()
    spec = importlib.util.spec_from_file_location("prove", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return {mid for mid, proof in module.PROOFS.items() if proof[2] is None}


def prove(mid, n, f, build, log, append=False):
    return run(["python3", "dv/mutants/equiv/prove.py", mid, "--nph", str(n),
                "--fine-w", str(f), "--jobs", "1", "--timeout", str(PROOF_TIMEOUT),
                "--build", str(build / "equiv" / ("b%d%d" % (n, f)))],
               log, PROOF_TIMEOUT + 120, append)


def mutant(mid, has_proof, build, log):
    """Exit 0 when the mutant is killed or proved equivalent at the shipped
    build. A proof that is not closed fails; a proof that finds a difference
    leaves the verdict to the mutant's test."""
    if has_proof:
        code = prove(mid, DEFAULT[0], DEFAULT[1], build, log)
        text = log.read_text()
        if code == 0:
            return 0
        if "not equivalent" not in text:
            return code or 1
    return run(["python3", "dv/mutants/run_mutant.py", mid, "--build",
                str(build / "mutants")], log, 1500, append=has_proof)


def run(cmd, log, timeout, append=False):
    """Run cmd in its own process group, which a time-out ends as a whole, so
    no solver or simulator outlives its check."""
    with open(log, "a" if append else "w") as out:
        out.flush()
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                shell=isinstance(cmd, str), start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGTERM)
            try:
                proc.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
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
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", default="")
    parser.add_argument("--list", action="store_true", help="print the check names only")
    args = parser.parse_args()

    build = ROOT / args.build

    # Builds inside the checks share the cores with the checks themselves
    os.environ.setdefault("JOBS", "2")
    logs = build / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    for tool in ("verilator", "verilator_coverage", "slang", "make", "g++", "sby", "yosys",
                 "yosys-smtbmc", "bitwuzla", "yices-smt2", "eqy"):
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

    # System tests on a build with the formal properties bound into their
    # units, which changes the power-up values of the flops that are not reset
    for test in PROPS_TESTS:
        n, f = DEFAULT
        name = "props-%s-%d-%d" % (test, n, f)
        sub = build / ("p%d%d" % (n, f))
        sys_builds[name] = (n, f, "props")
        checks.append((name, lambda sub=sub, n=n, f=f, test=test, name=name:
                       make("sys-run", sub, ["SYS_TESTS=" + test, "NPH=%d" % n,
                                         "FINE_W=%d" % f, "SEED=1"],
                            logs / (name + ".log"), 1200)))

    # Flops kept by synthesis against the clock gates' FLOPS parameters and
    # the power test's table, at each system build
    for n, f in [DEFAULT] + list(SYS_SIDE_BUILDS):
        name = "flops-%d-%d" % (n, f)
        sub = build / ("s%d%d" % (n, f))
        sys_builds[name] = (n, f)
        checks.append((name, lambda n=n, f=f, sub=sub, name=name:
                       run(["python3", "dv/power/flop_check.py", "--nph", str(n),
                            "--fine-w", str(f), "--build", str(sub)],
                           logs / (name + ".log"), 900)))

    # The servo testbench in the simulator's Verilator-compatible mode
    checks.append(("sim-unit-servo", lambda: make("unit-sim", build / "sim", ["U=servo"],
                                                  logs / "sim-unit-servo.log", 900)))

    # Line and branch coverage of every testbench against the target
    # Coverage is the longest check, about 28 minutes on the CI machine, so its
    # limit leaves room above that
    checks.append(("coverage", lambda: make("coverage", build / "cov", ["JOBS=4"],
                                            logs / "coverage.log", 2700)))

    # Formal proofs, every task of every file a check of its own
    checks.append(("formal-lint", lambda: make("formal-lint", build, [],
                                               logs / "formal-lint.log", 300)))
    checks.append(("formal-link-sim", lambda: make("formal-link-sim", build, [],
                                                   logs / "formal-link-sim.log", 900)))
    for sby in sorted((ROOT / "formal").glob("*.sby")):
        tasks = sby_tasks(sby)
        if not tasks:
            checks.append(("formal-" + sby.stem, lambda sby=sby:
                           unparsed("no [tasks] section in %s" % sby.name,
                                    logs / ("formal-%s.log" % sby.stem))))
        for task in tasks:
            name = "formal-%s-%s" % (sby.stem, task)
            checks.append((name, lambda sby=sby, task=task, name=name:
                           make("formal-task", build, ["SBY=" + sby.stem, "TASK=" + task],
                                logs / (name + ".log"), FORMAL_TIMEOUT)))

    # Mutants of the units whose own tests run in CI. A mutant with an
    # equivalence proof passes when it is proved equivalent at the shipped
    # build, and the builds of the unit tests' side runs are proved as checks
    # of their own.
    table = ROOT / "dv" / "mutants" / "mutants.tsv"
    proved = equivalence_proofs()
    if table.exists():
        for line in table.read_text().splitlines()[1:]:
            cols = line.split("\t")
            if not line.strip() or cols[0].startswith("#"):
                continue
            if len(cols) < 8:
                checks.append(("mutant-table", lambda line=line:
                               unparsed(line, logs / "mutant-table.log")))
                continue
            mid = cols[0]
            name = "mutant-" + mid
            checks.append((name, lambda mid=mid, name=name:
                           mutant(mid, mid in proved, build, logs / (name + ".log"))))
            if mid not in proved:
                continue
            for n, f in UNIT_SIDE_COMBOS:
                proof = "proof-%s-%d-%d" % (mid, n, f)
                checks.append((proof, lambda mid=mid, n=n, f=f, proof=proof:
                               prove(mid, n, f, build, logs / (proof + ".log"))))

    # A line of the known issues that does not parse fails a check of its own
    known, bad_known = known_issues()
    for line in bad_known:
        checks.append(("known-issues", lambda line=line:
                       unparsed(line, logs / "known-issues.log")))

    if args.only:
        checks = [c for c in checks if args.only in c[0]]

    # Longest checks first, so the wall time is bounded by the longest one
    times_file = build / "check_times.tsv"
    recorded = {}
    if times_file.exists():
        for row in times_file.read_text().splitlines():
            parts = row.split("\t")
            if len(parts) == 2:
                recorded[parts[0]] = float(parts[1])
    checks.sort(key=lambda check: -expected_time(check[0], recorded))
    if args.list:
        for name, _ in checks:
            print("%6.0f s  %s" % (expected_time(name, recorded), name))
        return 0

    waived = waived_mutants()
    passed = failed = 0
    start = time.time()
    took = {}

    def timed(func, name):
        begin = time.time()
        try:
            return func()
        finally:
            took[name] = (begin - start, time.time() - start)

    # System builds are shared by their tests, so they start first and each
    # test waits for its own
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pre = {}
        for key in sorted(set(sys_builds[name] for name, _ in checks if name in sys_builds)):
            n, f = key[:2]
            props = len(key) > 2
            sub = build / (("p%d%d" if props else "s%d%d") % (n, f))
            extra = ["SYS_EXTRA=-F formal/sim_bind.f"] if props else []
            pre[key] = pool.submit(make, str(sub / "sys" / "Vsys"), sub,
                                   ["NPH=%d" % n, "FINE_W=%d" % f] + extra,
                                   logs / ("sysbuild-%s-%d-%d.log"
                                           % ("props" if props else "sys", n, f)), 1200)

        def after_build(func, name):
            if name in sys_builds:
                pre[sys_builds[name]].result()
            return timed(func, name)

        jobs = {pool.submit(after_build, func, name): name for name, func in checks}
        for fut in futures.as_completed(jobs):
            name = jobs[fut]
            code = fut.result()
            if name in known:
                patterns, reason = known[name]
                if code == 0:
                    passed += 1
                    print("KNOWN PASS %s (known issue: %s)" % (name, reason))
                    continue
                why = unexpected_failure(logs / (name + ".log"), patterns)
                if why is None:
                    print("KNOWN FAIL %s (known issue: %s)" % (name, reason))
                    continue
                failed += 1
                print("FAIL %s (listed, but %s; log %s)"
                      % (name, why, os.path.relpath(logs / (name + ".log"), ROOT)))
                sys.stdout.flush()
                continue
            # A waived mutant must still build and run its test to the end
            mid = name[len("mutant-"):] if name.startswith("mutant-") else None
            if code != 0 and waived.get(mid) and len(waived) <= 2 and re.search(
                    r"^%s: survived \S+$" % re.escape(mid),
                    (logs / (name + ".log")).read_text(errors="replace"), re.M):
                print("WAIVED %s (survives its test: %s)" % (name, waived[mid]))
                sys.stdout.flush()
                continue
            if code == 0:
                passed += 1
                print("PASS %s" % name)
            else:
                failed += 1
                print("FAIL %s (exit %d, log %s)" % (name, code,
                                                    os.path.relpath(logs / (name + ".log"), ROOT)))
            sys.stdout.flush()

    # Time of each group: the sum over its checks and the span from the first
    # start to the last end
    groups = {}
    for name, (begin, end) in took.items():
        entry = groups.setdefault(group_of(name), [0, 0.0, begin, end])
        entry[0] += 1
        entry[1] += end - begin
        entry[2] = min(entry[2], begin)
        entry[3] = max(entry[3], end)
    for group in sorted(groups):
        count, total, begin, end = groups[group]
        print("group %-10s %3d checks, %6d s summed, %6d s from first start to last end"
              % (group, count, total, end - begin))
    recorded.update({name: end - begin for name, (begin, end) in took.items()})
    times_file.write_text("".join("%s\t%.0f\n" % item for item in sorted(recorded.items())))
    print("checks took %d s" % (time.time() - start))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
