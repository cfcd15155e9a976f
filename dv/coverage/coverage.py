#!/usr/bin/env python3
# =============================================================================
# coverage.py : line and branch coverage of the unit and system testbenches
# =============================================================================
"""Builds every unit testbench and the system testbench with line and user
coverage, runs them on the CI seed, merges the data and prints the line and
branch figures of each RTL file against the target. Exclusions are read from
exclusions.txt next to this script. The run fails when the figures fall short
of the target, when a cover point is neither hit nor excluded, and when a
testbench does not build or a run writes no coverage data.
"""

import argparse
import concurrent.futures as futures
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent

VFLAGS = ["--cc", "--exe", "--build", "--assert", "--x-assign", "unique",
          "--x-initial", "unique", "-Irtl", "-O2", "-CFLAGS", "-O1", "--Wno-fatal",
          "--coverage-line", "--coverage-user"]
UNIT_TIMEOUT = 2400
SYS_TIMEOUT = 3600


# =============================================================================
# Builds and runs
# =============================================================================

def run(cmd, cwd, log, timeout):
    with open(log, "w") as out:
        try:
            return subprocess.run(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write("\ntime-out after %d s\n" % timeout)
            return 124


def top_module(flist):
    text = flist.read_text()
    found = re.search(r"--top-module\s+(\S+)", text)
    return found.group(1) if found else None


def build(name, flist, top, hook, extra, out, args):
    """Verilates one testbench with the coverage hook bound into its top."""
    out.mkdir(parents=True, exist_ok=True)
    bind = out / "coverage_bind.sv"
    if hook == "vp_cov_snapshot":
        bind.write_text("bind %s vp_cov_snapshot u_coverage (.clk_i(clk_i));\n" % top)
    else:
        bind.write_text("bind %s vp_cov_final u_coverage ();\n" % top)
    cmd = (["verilator"] + VFLAGS + ["-j", str(args.jobs),
                                     "+define+VP_NPH=%d" % args.nph,
                                     "+define+VP_FINE_W=%d" % args.fine_w]
           + extra + ["-Mdir", str(out / "obj"), "-o", name, "-F", str(flist),
                      str(bind), str(HERE / (hook + ".sv")), str(HERE / "vp_coverage.cpp")])
    code = run(cmd, ROOT, out / "build.log", 1800)
    return code == 0 and (out / "obj" / name).exists()


def run_test(binary, argv, folder, timeout):
    folder.mkdir(parents=True, exist_ok=True)
    data = folder / "coverage.dat"
    if data.exists():
        data.unlink()
    code = run([str(binary)] + argv, folder, folder / "run.log", timeout)
    return code, data if data.exists() else None


# =============================================================================
# Coverage data
# =============================================================================

def rtl_name(path):
    """Repository name of an RTL file, or None for testbench sources."""
    norm = os.path.normpath(path).replace(os.sep, "/")
    found = re.search(r"(?:^|/)(rtl/[^/]+\.sv)$", norm)
    return found.group(1) if found else None


def spans(text, line):
    lines = set()
    for part in (text or str(line)).split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path):
    """Coverage points of one data file, summed over instances."""
    points = defaultdict(int)
    with open(path, encoding="latin-1") as data:
        for row in data:
            if not row.startswith("C '"):
                continue
            key, _, count = row.rstrip("\n").rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key[3:].split("\x01") if "\x02" in item)
            name = rtl_name(fields.get("f", ""))
            if name is None:
                continue
            ident = (name, fields.get("t", ""), int(fields.get("l", "0")), fields.get("n", ""),
                     fields.get("o", ""), fields.get("S", ""))
            points[ident] += int(count)
    return points


def normalize(src, dst):
    """Rewrites RTL paths as repository paths, so both testbench trees merge."""
    with open(src, encoding="latin-1") as data, open(dst, "w", encoding="latin-1") as out:
        for row in data:
            out.write(re.sub(r"\x01f\x02([^\x01']*)",
                             lambda m: "\x01f\x02" + (rtl_name(m.group(1)) or m.group(1)), row))


# =============================================================================
# Exclusions
# =============================================================================

def read_exclusions():
    rules = []
    for number, row in enumerate((HERE / "exclusions.txt").read_text().splitlines(), 1):
        row = row.split("#", 1)[0].strip()
        if not row:
            continue
        parts = row.split(None, 2)
        if len(parts) < 3:
            sys.exit("exclusions.txt:%d: every exclusion needs a file, a scope and a reason"
                     % number)
        rules.append(tuple(parts))
    return rules


def sva_lines(path):
    """Lines between `ifndef VP_NO_SVA and its `endif."""
    lines = set()
    depth = 0
    inside = 0
    for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
        word = text.strip()
        if word.startswith("`ifdef") or word.startswith("`ifndef"):
            depth += 1
            if word.startswith("`ifndef VP_NO_SVA") and not inside:
                inside = depth
        if inside:
            lines.add(number)
        if word.startswith("`endif"):
            if inside == depth:
                inside = 0
            depth -= 1
    return lines


def excluded_lines(name, rules):
    lines = set()
    whole = False
    for pattern, scope, _ in rules:
        if not fnmatch.fnmatch(name, pattern):
            continue
        if scope == "all":
            whole = True
        elif scope == "sva":
            lines |= sva_lines(name)
        elif not scope.startswith("cover:"):
            lines |= spans(scope, 0)
    return whole, lines


# =============================================================================
# Report
# =============================================================================

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def compiled_sources(out):
    """RTL files that went into any of the builds, from the dependency lists."""
    names = set()
    for deps in out.glob("*/obj/*__ver.d"):
        for word in deps.read_text().split():
            name = rtl_name(word)
            if name:
                names.add(name)
    return names


def excluded_cover(name, label, rules):
    """Reason of the exclusion of one cover point, or None."""
    for pattern, scope, reason in rules:
        if fnmatch.fnmatch(name, pattern) and scope == "cover:" + label:
            return reason
    return None


def report(points, rules, target, out, problems):
    files = defaultdict(lambda: {"lines": defaultdict(int), "branches": {}, "users": {}})
    for (name, kind, line, column, comment, span), count in points.items():
        entry = files[name]
        if kind == "line":
            for number in spans(span, line):
                entry["lines"][number] = max(entry["lines"][number], count)
        elif kind == "branch":
            entry["branches"][(line, column, comment)] = count
        elif kind == "user":
            entry["users"][(line, comment)] = count

    rows = []
    total = [0, 0, 0, 0]
    skipped = []
    for name in sorted(files):
        whole, drop = excluded_lines(name, rules)
        if whole:
            skipped.append(name)
            continue
        entry = files[name]
        lines = {n: c for n, c in entry["lines"].items() if n not in drop}
        branches = {k: c for k, c in entry["branches"].items() if k[0] not in drop}
        line_hit = sum(1 for c in lines.values() if c)
        branch_hit = sum(1 for c in branches.values() if c)
        rows.append((name, line_hit, len(lines), branch_hit, len(branches)))
        total[0] += line_hit
        total[1] += len(lines)
        total[2] += branch_hit
        total[3] += len(branches)

    print("%-28s %13s %7s %13s %7s" % ("File", "Lines", "Line %", "Branches", "Br. %"))
    for name, line_hit, lines, branch_hit, branches in rows:
        short = percent(line_hit, lines) < target or percent(branch_hit, branches) < target
        print("%-28s %6d/%-6d %7.1f %6d/%-6d %7.1f%s" % (
            name, line_hit, lines, percent(line_hit, lines), branch_hit, branches,
            percent(branch_hit, branches), "  below target" if short else ""))
    print("%-28s %6d/%-6d %7.1f %6d/%-6d %7.1f" % (
        "Total", total[0], total[1], percent(total[0], total[1]), total[2], total[3],
        percent(total[2], total[3])))
    print("Target %.0f %% for lines and branches" % target)
    if skipped:
        print("Excluded files: %s" % ", ".join(skipped))

    built = compiled_sources(out)
    present = [str(p.relative_to(ROOT)) for p in sorted((ROOT / "rtl").glob("*.sv"))]
    quiet = [name for name in present if name in built and name not in files]
    missing = [name for name in present if name not in built]
    if quiet:
        print("Built, without line or branch points: %s" % ", ".join(quiet))
    if missing:
        print("In no testbench: %s" % ", ".join(missing))

    unhit = [(name, line, comment) for name in sorted(files)
             for (line, comment), count in files[name]["users"].items() if not count]
    users = sum(len(files[name]["users"]) for name in files)
    print("Cover points hit: %d of %d" % (users - len(unhit), users))
    for name, line, comment in unhit:
        reason = excluded_cover(name, comment, rules)
        if reason:
            print("Cover point excluded: %s:%d %s (%s)" % (name, line, comment, reason))
        else:
            print("Cover point not hit: %s:%d %s" % (name, line, comment))
            problems.append("cover point %s in %s is not hit" % (comment, name))
    with open(out / "report.txt", "w") as text:
        for name, line, comment in unhit:
            text.write("cover point not hit: %s:%d %s\n" % (name, line, comment))
        for name, line_hit, lines, branch_hit, branches in rows:
            text.write("%s lines %d/%d branches %d/%d\n" % (name, line_hit, lines, branch_hit,
                                                            branches))
    return (percent(total[0], total[1]) >= target and percent(total[2], total[3]) >= target)


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--nph", type=int, default=4)
    parser.add_argument("--fine-w", type=int, default=5)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--no-sys", action="store_true")
    args = parser.parse_args()

    start = time.time()
    out = (ROOT / args.build).resolve()
    out.mkdir(parents=True, exist_ok=True)
    rules = read_exclusions()
    problems = []
    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            sys.exit("%s is not on PATH" % tool)

    # Builds, one after the other, each on every core
    runs = []
    for flist in sorted((ROOT / "dv" / "unit").glob("*/tb.f")):
        unit = flist.parent.name
        top = top_module(flist)
        folder = out / ("unit_" + unit)
        if top and build("Vtb", flist, top, "vp_cov_final", [], folder, args):
            argv = ["+verilator+rand+reset+2", "+verilator+seed+%d" % args.seed,
                    "+seed=%d" % args.seed]
            runs.append(("unit " + unit, folder / "obj" / "Vtb", argv, folder / "run",
                         UNIT_TIMEOUT))
        else:
            print("BUILD FAIL unit %s (log %s)" % (unit, folder / "build.log"))
            problems.append("unit %s does not build" % unit)

    sys_list = ROOT / "dv" / "sys" / "tests.txt"
    if not args.no_sys and (ROOT / "dv" / "sys" / "sys.f").exists() and sys_list.exists():
        folder = out / "sys"
        if build("Vsys", ROOT / "dv" / "sys" / "sys.f", "vp_top", "vp_cov_snapshot", ["--vpi"],
                 folder, args):
            # Each test at its first listed seed, or the CI seed. The self
            # tests check the testbench's own models and build no RTL.
            for line in sys_list.read_text().splitlines():
                words = line.split("#", 1)[0].split()
                if words and not words[0].startswith("selftest_"):
                    test = words[0]
                    seed = words[1] if len(words) > 1 else str(args.seed)
                    runs.append(("sys " + test, folder / "obj" / "Vsys",
                                 ["--test", test, "--seed", seed],
                                 folder / ("run_" + test), SYS_TIMEOUT))
        else:
            print("BUILD FAIL system testbench (log %s)" % (folder / "build.log"))
            problems.append("the system testbench does not build")

    # Runs in parallel
    data = []
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {pool.submit(run_test, binary, argv, folder, timeout): (name, folder)
                for name, binary, argv, folder, timeout in runs}
        for job in futures.as_completed(jobs):
            name, folder = jobs[job]
            code, found = job.result()
            state = "PASS" if code == 0 else "FAIL (exit %d)" % code
            print("%s %s%s" % (state, name, "" if found else " (wrote no coverage data)"))
            if not found:
                problems.append("%s wrote no coverage data" % name)
            if found:
                fixed = folder / "coverage_repo.dat"
                normalize(found, fixed)
                data.append(fixed)
    sys.stdout.flush()
    if not data:
        sys.exit("no coverage data was written")

    # Merge and annotate
    merged = out / "merged.dat"
    code = run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in data], ROOT,
               out / "merge.log", 600)
    if code != 0:
        sys.exit("merge failed (log %s)" % (out / "merge.log"))
    run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
         str(merged)], ROOT, out / "annotate.log", 600)

    print()
    print("Coverage at NPH=%d FINE_W=%d, seed %d, %d runs" % (args.nph, args.fine_w, args.seed,
                                                             len(data)))
    if not report(read_points(merged), rules, args.target, out, problems):
        print("coverage below target")
        problems.append("line or branch coverage below target")
    for problem in problems:
        print("FAIL " + problem)
    if problems:
        return 1
    print("Annotated sources in %s, took %d s" % (os.path.relpath(out / "annotated", ROOT),
                                                    time.time() - start))
    return 0


if __name__ == "__main__":
    sys.exit(main())
