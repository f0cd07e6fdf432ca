#!/usr/bin/env python3
"""Coverage run of the unit and top-level tests, with its targets."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

import known_failures

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
EXCLUSIONS = os.path.join(ROOT, "dv/cpr/coverage/exclusions.txt")
TOP_CASES = os.path.join(ROOT, "dv/cpr/tests/cases/top_tests.txt")
RTL_LIST = os.path.join(ROOT, "rtl/cpr/lth_cpr.f")
TARGET = 90.0
# The C++ of a coverage build is compiled without optimization, because at
# -O1 its largest files take minutes each and the build outlasts the tests.
FLAGS = f"--coverage-line --coverage-user {ROOT}/dv/cpr/coverage/coverage.vlt -CFLAGS -O0"

# Unit suites with their LANES = 128 sets left out: name, directory, overrides
UNITS = [
    ("regs", "dv/cpr/unit/regs", []),
    ("stage2", "dv/cpr/unit/stage2", []),
    ("slip", "dv/cpr/unit/slip", [
        "VARIANTS=lanes8_cross1 lanes16_cross1 lanes4_cross1 lanes8_cross0",
        "RUNS=lanes8_cross1:1 lanes8_cross1:2 lanes8_cross1:3 lanes16_cross1:1 "
        "lanes16_cross1:2 lanes4_cross1:1 lanes8_cross0:1"]),
    ("tracker", "dv/cpr/unit/tracker", ["CONFIGS=l8 l8_no_tracker"]),
    ("unwrap", "dv/cpr/unit/unwrap", ["LANE_COUNTS=4 8"]),
    ("window_sum", "dv/cpr/unit/window_sum", [
        "SETS=4:18:26:20000 8:18:26:20000 4:21:27:20000 8:21:27:20000"]),
    ("stage1", "dv/cpr/unit/stage1", []),
]

# Top-level variants built for coverage, long poles first
TOP_VARIANTS = ["l16", "l4_noml", "l4_nocross", "l4_notrk"]

COVERGROUPS = [
    "lth_cover_config", "lth_cover_commit_field", "lth_cover_gap", "lth_cover_pilot",
    "lth_cover_slip", "lth_cover_symbol", "lth_cover_wrap", "lth_cover_corner",
    "lth_cover_irq", "lth_cover_apb_error",
]


def log_line(text):
    print(text, flush=True)


# Runs

def run_unit(name, directory, overrides, build, dat_dir, jobs):
    log = os.path.join(build, "logs", f"unit_{name}.log")
    command = ["make", "-C", os.path.join(ROOT, directory), "test",
               f"BUILD_DIR={build}/unit_{name}", f"JOBS={jobs}",
               f"COVERAGE_FLAGS={FLAGS}", f"COVERAGE_DIR={dat_dir}"] + overrides
    start = time.time()
    with open(log, "w") as handle:
        status = subprocess.call(command, stdout=handle, stderr=subprocess.STDOUT)
    with open(log) as handle:
        text = handle.read()
    verdict = known_failures.judge(name, text, status)
    failures = [f"{name}: {problem}" for problem in verdict.problems]
    summary = verdict.closing or f"{name}: no closing line"
    return f"{summary} ({time.time() - start:.0f} s)", failures


def run_top(variant, cases, build, dat_dir, jobs):
    root = os.path.join(build, "tb")
    log = os.path.join(build, "logs", f"top_{variant}.build.log")
    start = time.time()
    with open(log, "w") as handle:
        status = subprocess.call(
            ["make", "-C", os.path.join(ROOT, "dv/cpr/tb"), "build", f"VARIANT={variant}",
             f"BUILD_ROOT={root}", f"JOBS={jobs}", f"COVERAGE_FLAGS={FLAGS}",
             "COPT=-O0"],
            stdout=handle, stderr=subprocess.STDOUT)
    built = time.time() - start
    if status != 0:
        return f"top {variant}: build failed", [f"top {variant}: build failed, see {log}"]
    # The slot's compile jobs run as many simulations once the build is done
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda case: run_case(variant, case, root, build, dat_dir),
                                cases))
    failures = [failure for _, failure in results if failure]
    passed = sum(1 for ok, _ in results if ok)
    summary = (f"top {variant}: {passed} passed, {len(cases) - passed} failed "
               f"(build {built:.0f} s, total {time.time() - start:.0f} s)")
    return summary, failures


def run_case(variant, case, root, build, dat_dir):
    """One top-level test: (passed, failure text or None)."""
    test, seed = case
    run_log = os.path.join(build, "logs", f"top_{variant}.{test}.{seed}.log")
    dat = os.path.join(dat_dir, f"top_{variant}_{test}_{seed}.dat")
    with open(run_log, "w") as handle:
        try:
            status = subprocess.call(
                [os.path.join(root, variant, "Vlth_tb_top"), "+verilator+rand+reset+2",
                 f"+verilator+seed+{seed}", f"+TEST={test}", f"+SEED={seed}",
                 f"+verilator+coverage+file+{dat}"],
                stdout=handle, stderr=subprocess.STDOUT, timeout=900)
        except subprocess.TimeoutExpired:
            status = -1
    with open(run_log) as handle:
        text = handle.read()
    line = f"{variant} {test} {seed}"
    if status == 0 and re.search(rf"^TEST {test} seed {seed}: PASS", text, re.M):
        stale = known_failures.stale("top", [f"{line} PASS"])
        if stale:
            return True, f"stale known failure: top {stale[0]} (the test passed)"
        return True, None
    if known_failures.listed("top", f"{line} FAIL"):
        log_line(f"  known failure: {line} FAIL")
        return False, None
    return False, f"top: {line} FAIL, see {run_log}"


# Data

def parse_dat(path):
    """Points of a coverage data file as (fields, count); any other line fails."""
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise ValueError(f"{path}:{number}: cannot parse: {line[:120]}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            if "t" not in fields or "f" not in fields:
                raise ValueError(f"{path}:{number}: point without type or file")
            points.append((fields, int(match.group(2))))
    return points


def source_lines(spec, first):
    """Lines named by a point's S field, such as 105,107-110."""
    if not spec:
        return {first}
    lines = set()
    for part in spec.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions():
    """file -> list of (low, high, reason, text); a line without a reason fails."""
    exclusions = {}
    errors = []
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?\s+(.+)", line)
            if not match:
                errors.append(f"exclusions line {number}: needs file:line[-line] and a reason")
                continue
            low = int(match.group(2))
            high = int(match.group(3) or low)
            exclusions.setdefault(match.group(1), []).append([low, high, match.group(4), 0])
    return exclusions, errors


def rtl_files():
    with open(RTL_LIST) as handle:
        return [line.strip() for line in handle if line.strip() and not line.startswith("#")]


def relative(path):
    if not os.path.isabs(path):
        path = os.path.join(ROOT, path)
    return os.path.relpath(os.path.realpath(path), ROOT)


def analyse(merged):
    errors = []
    points = parse_dat(merged)
    exclusions, bad = read_exclusions()
    errors += bad
    files = rtl_files()

    # Points of one source construct are summed over instances and builds
    code = {}
    bins = {}
    for fields, count in points:
        kind = fields["t"]
        if kind == "covergroup":
            name = fields.get("h", "")
            bins[name] = bins.get(name, 0) + count
            continue
        path = relative(fields["f"])
        if not path.startswith("rtl/") or "/checkers/" in path:
            continue
        if kind not in ("line", "branch"):
            errors.append(f"{path}: point of unknown type {kind}")
            continue
        line = int(fields["l"])
        key = (path, kind, line, fields.get("n"), fields.get("o"), fields.get("S"))
        code[key] = code.get(key, 0) + count

    def excluded(path, line):
        for entry in exclusions.get(path, []):
            if entry[0] <= line <= entry[1]:
                entry[3] += 1
                return True
        return False

    per_file = {path: {"lines": {}, "branches": [0, 0]} for path in files}
    for (path, kind, line, _column, _comment, spec), count in code.items():
        if path not in per_file:
            errors.append(f"{path}: has coverage points but is not in rtl/cpr/lth_cpr.f")
            continue
        figures = per_file[path]
        if kind == "branch":
            if excluded(path, line):
                continue
            figures["branches"][1] += 1
            figures["branches"][0] += count > 0
        else:
            for number in source_lines(spec, line):
                if excluded(path, number):
                    continue
                # A line shared by several blocks counts only when all of them ran
                figures["lines"][number] = figures["lines"].get(number, True) and count > 0

    for path, entries in exclusions.items():
        for low, high, _reason, used in entries:
            if used == 0:
                errors.append(f"exclusion {path}:{low}-{high} matches no coverage point")

    log_line("")
    log_line(f"{'file':32} {'lines':>16} {'branches':>16}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for path in files:
        figures = per_file[path]
        hit_lines = sum(figures["lines"].values())
        all_lines = len(figures["lines"])
        hit_branches, all_branches = figures["branches"]
        total_lines[0] += hit_lines
        total_lines[1] += all_lines
        total_branches[0] += hit_branches
        total_branches[1] += all_branches
        if all_lines == 0 and all_branches == 0:
            log_line(f"{path:32} {'no coverage points':>33}")
            continue
        log_line(f"{path:32} {percent(hit_lines, all_lines):>16} "
                 f"{percent(hit_branches, all_branches):>16}")
    log_line(f"{'overall':32} {percent(*total_lines):>16} {percent(*total_branches):>16}")
    if total_lines[1] == 0 or total_branches[1] == 0:
        errors.append("no line or branch points of rtl/ in the merged data")
    else:
        if 100.0 * total_lines[0] / total_lines[1] < TARGET:
            errors.append(f"line coverage below {TARGET:.0f}%")
        if 100.0 * total_branches[0] / total_branches[1] < TARGET:
            errors.append(f"branch coverage below {TARGET:.0f}%")

    # Cover points
    log_line("")
    known = known_failures.misses("coverage")
    for group in COVERGROUPS:
        if not any(name.startswith(group + ".") for name in bins):
            errors.append(f"cover group {group} missing from the data")
    hit = sum(1 for count in bins.values() if count > 0)
    log_line(f"cover points: {hit} of {len(bins)} bins hit")
    for name in sorted(bins):
        if bins[name] > 0:
            if name in known:
                errors.append(f"stale known failure: coverage {name} (the bin was hit)")
        elif name in known:
            log_line(f"  known miss: {name} ({known[name]})")
        else:
            log_line(f"  MISSED: {name}")
            errors.append(f"cover point {name} never hit")
    for name in known:
        if name not in bins:
            errors.append(f"known miss {name} is not a cover point in the data")
    return errors


def percent(hit, total):
    if total == 0:
        return "-"
    return f"{hit}/{total} {100.0 * hit / total:5.1f}%"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", nargs="?", default="build/coverage")
    parser.add_argument("jobs", nargs="?", type=int, default=2)
    parser.add_argument("--report-only", action="store_true",
                        help="merge and check the data of an earlier run")
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    dat_dir = os.path.join(build, "dat")
    merged = os.path.join(build, "coverage.dat")
    start = time.time()
    failures = []

    # A misspelt line of the known-failure list would hide a failure
    try:
        known_failures.entries()
    except (OSError, ValueError) as error:
        log_line(f"FAIL: {error}")
        log_line("coverage: FAIL before any run")
        return 1

    if not args.report_only:
        shutil.rmtree(dat_dir, ignore_errors=True)
        os.makedirs(dat_dir)
        os.makedirs(os.path.join(build, "logs"), exist_ok=True)
        cases = {}
        with open(TOP_CASES) as handle:
            for line in handle:
                fields = line.split()
                if fields and not fields[0].startswith("#"):
                    cases.setdefault(fields[0], []).append((fields[1], fields[2]))
        for variant in cases:
            if variant not in TOP_VARIANTS:
                failures.append(f"top variant {variant} of the case list has no coverage build")

        # Each task compiles with two jobs
        slots = max(1, args.jobs // 2)
        with concurrent.futures.ThreadPoolExecutor(max_workers=slots) as pool:
            tasks = [pool.submit(run_top, variant, cases.get(variant, []), build, dat_dir, 2)
                     for variant in TOP_VARIANTS]
            tasks += [pool.submit(run_unit, name, directory, overrides, build, dat_dir, 2)
                      for name, directory, overrides in UNITS]
            for task in tasks:
                summary, task_failures = task.result()
                log_line(summary)
                failures += task_failures

    data = sorted(os.path.join(dat_dir, name) for name in os.listdir(dat_dir)
                  if name.endswith(".dat")) if os.path.isdir(dat_dir) else []
    if not data:
        failures.append("no coverage data written")
    else:
        subprocess.check_call(["verilator_coverage", "--write", merged] + data,
                              stdout=subprocess.DEVNULL)
        annotated = os.path.join(build, "annotated")
        shutil.rmtree(annotated, ignore_errors=True)
        subprocess.check_call(["verilator_coverage", "--annotate", annotated,
                               "--annotate-min", "1", merged], stdout=subprocess.DEVNULL)
        try:
            failures += analyse(merged)
        except (ValueError, OSError) as error:
            failures.append(str(error))

    log_line("")
    for failure in failures:
        log_line(f"FAIL: {failure}")
    log_line(f"coverage: {'FAIL' if failures else 'PASS'} after {time.time() - start:.0f} s")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
