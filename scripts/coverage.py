#!/usr/bin/env python3
"""Line, branch and cover-bin coverage of each block's tests, with its targets."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

import known_failures

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
TARGET = 90.0
BLOCKS = ("cpr", "eq")


def log_line(text):
    print(text, flush=True)


def read_suites(path):
    """The block's file: one setting a line, units and top-level suites."""
    setup = {"unit": [], "top": [], "suites": [], "flags": [], "top_suite": ["top"]}
    with open(path) as handle:
        for line in handle:
            fields = shlex.split(line, comments=True)
            if not fields:
                continue
            if fields[0] in ("unit", "top"):
                setup[fields[0]].append(fields[1:])
                setup["suites"].append((fields[0], fields[1:]))
            else:
                setup[fields[0]] = fields[1:]
    return setup


# Runs

def run_suite(name, command, build):
    """One make run of a suite, judged against the known-failure list."""
    log = os.path.join(build, "logs", name.replace(":", "_") + ".log")
    start = time.time()
    with open(log, "w") as handle:
        status = subprocess.call(command, stdout=handle, stderr=subprocess.STDOUT)
    with open(log) as handle:
        verdict = known_failures.judge(name, handle.read(), status, f"{time.time() - start:.0f}")
    return verdict.report, [f"{name}: {problem}" for problem in verdict.problems]


def top_variants(words):
    """Variants of a top line, and the make settings (NAME=value) among them."""
    return ([word for word in words if "=" not in word],
            [word for word in words if "=" in word])


def suite_commands(setup, build, dat_dir):
    # The C++ of a coverage build is compiled without optimization, because at
    # -O1 its largest files take minutes each and the build outlasts the tests.
    flags = " ".join([f"--coverage-line --coverage-user {ROOT}/{setup['config'][0]} -CFLAGS -O0"]
                     + setup["flags"])
    common = ["JOBS=1", f"COVERAGE_FLAGS={flags}", f"COVERAGE_DIR={dat_dir}"]
    suite = setup["top_suite"][0]
    # Suites start in the order of the file, so that it can put the long poles first
    commands = []
    for kind, fields in setup["suites"]:
        if kind == "top":
            directory, cases, *words = fields
            variants, overrides = top_variants(words)
            for variant in variants:
                commands.append((f"{suite}:{variant}", [
                    "make", "-C", os.path.join(ROOT, directory), "test", f"VARIANTS={variant}",
                    f"CASES={os.path.join(ROOT, cases)}", f"BUILD_ROOT={build}/tb",
                    f"LOG_DIR={build}/logs/{suite}_{variant}", "COPT=-O0", "RUN_TIMEOUT=900"]
                    + common + overrides))
        else:
            name, directory, *overrides = fields
            commands.append((name, ["make", "-C", os.path.join(ROOT, directory), "test",
                                    f"BUILD_DIR={build}/unit_{name}"] + common + overrides))
    return commands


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
            fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01")[1:])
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


def read_exclusions(path):
    """file -> list of [low, high, reason, uses]; a line without a reason fails.

    A quoted text after the range must occur in the source lines of the range,
    so that an exclusion cannot drift onto other code when lines move."""
    exclusions = {}
    errors = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r'(\S+):(\d+)(?:-(\d+))?(?:\s+"([^"]+)")?\s+(.+)', line)
            if not match:
                errors.append(f"exclusions line {number}: needs file:line[-line] and a reason")
                continue
            low = int(match.group(2))
            high = int(match.group(3) or low)
            anchor = match.group(4)
            if anchor is not None:
                try:
                    with open(os.path.join(ROOT, match.group(1))) as source:
                        text = source.read().splitlines()[low - 1:high]
                except OSError as error:
                    errors.append(f"exclusions line {number}: {error}")
                    continue
                if not any(anchor in source_line for source_line in text):
                    errors.append(f"exclusions line {number}: {anchor!r} is not in "
                                  f"{match.group(1)}:{low}-{high}")
            exclusions.setdefault(match.group(1), []).append([low, high, match.group(5), 0])
    return exclusions, errors


def relative(path):
    if not os.path.isabs(path):
        path = os.path.join(ROOT, path)
    return os.path.relpath(os.path.realpath(path), ROOT)


def percent(hit, total):
    if total == 0:
        return "-"
    return f"{hit}/{total} {100.0 * hit / total:5.1f}%"


def analyse(setup, merged):
    errors = []
    points = parse_dat(merged)
    exclusions, bad = read_exclusions(os.path.join(ROOT, setup["exclusions"][0]))
    errors += bad
    rtl_list = setup["rtl"][0]
    with open(os.path.join(ROOT, rtl_list)) as handle:
        files = [line.strip() for line in handle if line.strip() and not line.startswith("#")]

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
        key = (path, kind, int(fields["l"]), fields.get("n"), fields.get("o"), fields.get("S"))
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
            errors.append(f"{path}: has coverage points but is not in {rtl_list}")
            continue
        figures = per_file[path]
        if kind == "branch":
            if not excluded(path, line):
                figures["branches"][1] += 1
                figures["branches"][0] += count > 0
            continue
        for number in source_lines(spec, line):
            if not excluded(path, number):
                # A line shared by several blocks counts only when all of them ran
                figures["lines"][number] = figures["lines"].get(number, True) and count > 0

    for path, entries in exclusions.items():
        for low, high, _reason, used in entries:
            if used == 0:
                errors.append(f"exclusion {path}:{low}-{high} matches no coverage point")

    # Per-file and overall figures
    log_line("")
    log_line(f"{'file':32} {'lines':>16} {'branches':>16}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for path in files:
        figures = per_file[path]
        hit_lines, all_lines = sum(figures["lines"].values()), len(figures["lines"])
        hit_branches, all_branches = figures["branches"]
        total_lines = [total_lines[0] + hit_lines, total_lines[1] + all_lines]
        total_branches = [total_branches[0] + hit_branches, total_branches[1] + all_branches]
        if all_lines == 0 and all_branches == 0:
            log_line(f"{path:32} {'no coverage points':>33}")
            continue
        log_line(f"{path:32} {percent(hit_lines, all_lines):>16} {percent(hit_branches, all_branches):>16}")
    log_line(f"{'overall':32} {percent(*total_lines):>16} {percent(*total_branches):>16}")
    if total_lines[1] == 0 or total_branches[1] == 0:
        errors.append("no line or branch points of rtl/ in the merged data")
    else:
        if 100.0 * total_lines[0] / total_lines[1] < TARGET:
            errors.append(f"line coverage below {TARGET:.0f}%")
        if 100.0 * total_branches[0] / total_branches[1] < TARGET:
            errors.append(f"branch coverage below {TARGET:.0f}%")

    # Cover points, with the known misses of this block's groups
    log_line("")
    groups = setup["covergroups"]
    known = {name: reason for name, reason in known_failures.misses("coverage").items()
             if any(name.startswith(group + ".") for group in groups)}
    for group in groups:
        if not any(name.startswith(group + ".") for name in bins):
            errors.append(f"cover group {group} missing from the data")
    log_line(f"cover points: {sum(1 for count in bins.values() if count > 0)} of {len(bins)} bins hit")
    for group in groups:
        names = [name for name in bins if name.startswith(group + ".")]
        log_line(f"  {group:36} {sum(1 for name in names if bins[name] > 0):3} of {len(names):3}")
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


def run_block(block, setup, build, jobs, report_only):
    """Runs one block's suites and checks its merged data; returns its failures."""
    dat_dir = os.path.join(build, "dat")
    merged = os.path.join(build, "coverage.dat")
    failures = []
    if not report_only:
        shutil.rmtree(dat_dir, ignore_errors=True)
        os.makedirs(dat_dir)
        os.makedirs(os.path.join(build, "logs"), exist_ok=True)
        # A case list may be split over several top lines
        built = {}
        for directory, cases, *words in setup["top"]:
            built.setdefault(cases, set()).update(top_variants(words)[0])
        for cases, variants in built.items():
            with open(os.path.join(ROOT, cases)) as handle:
                listed = {line.split()[0] for line in handle
                          if line.split() and not line.split()[0].startswith("#")}
            for variant in sorted(listed - variants):
                failures.append(f"top variant {variant} of the case list has no coverage build")

        # Each suite compiles with one job and most of its time is simulation,
        # which is single-threaded, so every job runs a suite of its own
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
            tasks = [pool.submit(run_suite, name, command, build)
                     for name, command in suite_commands(setup, build, dat_dir)]
            for task in tasks:
                report, task_failures = task.result()
                for line in report:
                    log_line(line)
                failures += task_failures

    data = sorted(os.path.join(dat_dir, name) for name in os.listdir(dat_dir)
                  if name.endswith(".dat")) if os.path.isdir(dat_dir) else []
    if not data:
        failures.append("no coverage data written")
    else:
        subprocess.check_call(["verilator_coverage", "--write", merged] + data, stdout=subprocess.DEVNULL)
        annotated = os.path.join(build, "annotated")
        shutil.rmtree(annotated, ignore_errors=True)
        subprocess.check_call(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged],
                              stdout=subprocess.DEVNULL)
        try:
            failures += analyse(setup, merged)
        except (ValueError, OSError, KeyError) as error:
            failures.append(f"{type(error).__name__}: {error}")
    return [f"{block}: {failure}" for failure in failures]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", nargs="?", default="build/coverage")
    parser.add_argument("jobs", nargs="?", type=int, default=2)
    parser.add_argument("--block", choices=BLOCKS, action="append",
                        help="block whose dv/BLOCK/coverage/suites.txt is run (every block if none)")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and check the data of an earlier run")
    args = parser.parse_args()
    blocks = args.block or list(BLOCKS)
    start = time.time()
    failures = []

    # A misspelt line of the known-failure list would hide a failure, and so
    # would a known miss that names no cover group of any block
    try:
        setups = {block: read_suites(os.path.join(ROOT, "dv", block, "coverage", "suites.txt"))
                  for block in BLOCKS}
        known_failures.entries()
    except (OSError, ValueError) as error:
        log_line(f"FAIL: {error}")
        log_line("coverage: FAIL before any run")
        return 1
    groups = [group for setup in setups.values() for group in setup["covergroups"]]
    for name in known_failures.misses("coverage"):
        if not any(name.startswith(group + ".") for group in groups):
            failures.append(f"known miss {name} names no cover group of any block")

    # The blocks run one after the other, each with every job
    for block in blocks:
        block_start = time.time()
        log_line(f"coverage {block}:")
        block_failures = run_block(block, setups[block], os.path.abspath(os.path.join(args.build, block)),
                                   args.jobs, args.report_only)
        failures += block_failures
        log_line(f"coverage {block}: {'FAIL' if block_failures else 'PASS'} "
                 f"after {time.time() - block_start:.0f} s")
        log_line("")

    for failure in failures:
        log_line(f"FAIL: {failure}")
    log_line(f"coverage: {'FAIL' if failures else 'PASS'} after {time.time() - start:.0f} s")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
