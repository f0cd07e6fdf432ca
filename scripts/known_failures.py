#!/usr/bin/env python3
"""Verdict of a test suite's log against the blocks' known-failure lists."""

import argparse
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
KNOWN = [os.path.join(ROOT, f"dv/{block}/tests/known_failures.txt") for block in ("cpr", "eq")]
CLOSING = re.compile(r"^[A-Za-z0-9_]+: [0-9]+ passed, [0-9]+ failed")
FAIL_WORD = re.compile(r"\bFAIL\b")
LINE_LIMIT = 160
TAIL_LINES = 15

# A line names a case of its suite's list. The unit suites and the model have
# no case list, so their failures cannot be listed.
CASE_LISTS = {
    "top": "dv/cpr/tests/cases/top_tests.txt",
    "top_wide": "dv/cpr/tests/cases/top_tests_l128.txt",
    "perf": "dv/cpr/tests/cases/perf_tests.txt",
    "eq_top": "dv/eq/tests/cases/top_tests.txt",
    "eq_top_wide": "dv/eq/tests/cases/top_tests_l128.txt",
    "eq_perf": "dv/eq/tests/cases/perf_tests.txt",
}
FORMS = {suite: "FAIL test" if suite == "perf" else "variant test seed FAIL" for suite in CASE_LISTS}

_entries = None


def cases(suite):
    """Tests of a suite's case list, named as test_of() names them."""
    found = set()
    with open(os.path.join(ROOT, CASE_LISTS[suite])) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) < 3 or fields[0].startswith("#"):
                continue
            found.add(fields[1] if suite == "perf" else " ".join(fields[:3]))
    return found


def test_of(suite, text):
    """Test that a line's text names, such as "l16 soak 101" for top, top_wide and
    the eq suites (from l16 soak 101 FAIL) or "ber_16qam" for perf (from FAIL
    ber_16qam)."""
    words = text.split()
    if suite == "perf":
        return words[1] if len(words) >= 2 and words[0] == "FAIL" else None
    return " ".join(words[:3]) if len(words) >= 4 and words[3] == "FAIL" else None


def split_entry(suite, text):
    """A case-list line's test part (its form in FORMS) and the failure text that
    must follow it, such as "FAIL evm_noml_32qam" and "EVM SNR"."""
    words = text.split()
    count = len(FORMS[suite].split())
    return " ".join(words[:count]), " ".join(words[count:])


def pass_line(suite, test):
    """Line of a suite's log that says a test ran and passed."""
    return f"PASS {test}" if suite == "perf" else f"{test} PASS"


def entries():
    """Lines of the list as (suite, text); the list is read on first use."""
    global _entries
    if _entries is None:
        found = []
        for path in KNOWN:
            with open(path) as handle:
                for number, line in enumerate(handle, 1):
                    fields = line.strip().split(None, 1)
                    if not fields or fields[0].startswith("#"):
                        continue

                    # A suite without a text would match every line of its log,
                    # and a typo in a test would hide the failure it stands for
                    suite = fields[0]
                    where = f"{os.path.relpath(path, ROOT)}:{number}"
                    if len(fields) < 2:
                        raise ValueError(f"{where}: suite {suite} names no failure")
                    if suite != "coverage" and suite not in CASE_LISTS:
                        raise ValueError(f"{where}: suite {suite} is none of coverage, "
                                         + ", ".join(sorted(CASE_LISTS)))
                    if suite in CASE_LISTS and test_of(suite, fields[1]) not in cases(suite):
                        raise ValueError(f"{where}: {suite} {fields[1]} names no test of "
                                         f"{CASE_LISTS[suite]} as {FORMS[suite]}")

                    # Without its failure text a line would also take a crash,
                    # a time-out or a mismatch of the same test
                    if suite in CASE_LISTS and not split_entry(suite, fields[1])[1]:
                        raise ValueError(f"{where}: {suite} {fields[1]} gives no failure text "
                                         f"after {FORMS[suite]}")
                    found.append((suite, fields[1]))
        _entries = found
    return _entries


def listed(suite, line):
    """True if a line of the list names the suite and a text the line contains. A
    case-list line must name the line's test and a failure text that follows it."""
    for known_suite, text in entries():
        if known_suite != suite:
            continue
        if suite not in CASE_LISTS:
            if re.search(re.escape(text) + r"(?!\w)", line):
                return True
            continue
        test, failure = split_entry(suite, text)
        if line.startswith(test + " ") and failure in line[len(test):]:
            return True
    return False


def stale(suite, lines):
    """Listed failures of a suite whose test ran and passed in a log's lines. A
    test that did not run in the log is not stale."""
    present = {line.rstrip() for line in lines}
    return [text for known_suite, text in entries()
            if known_suite == suite and suite in CASE_LISTS
            and pass_line(suite, test_of(suite, text)) in present]


def misses(suite="coverage"):
    """Known misses of a suite as name -> reason."""
    found = {}
    for known_suite, text in entries():
        if known_suite == suite:
            name, *reason = text.split(None, 1)
            found[name] = reason[0] if reason else ""
    return found


class Verdict:
    """Counts of one suite and the lines that report it."""

    def __init__(self):
        self.closing = None
        self.passed = 0
        self.failed = 0
        self.problems = []
        self.report = []


def judge(name, text, status, seconds="?"):
    """Judges the log of one suite run, such as top:l16, whose exit status is None
    when the log has none."""
    suite = name.split(":")[0]
    exit_text = "none" if status is None else status
    verdict = Verdict()
    lines = text.split("\n")
    if lines and lines[-1] == "":
        lines.pop()

    closings = [line for line in lines if CLOSING.match(line)]
    if not closings:
        verdict.failed = 1
        verdict.problems.append(f"no closing line (exit {exit_text})")
        verdict.report.append(f"{name}: no closing line (exit {exit_text}); last lines of its log:")
        verdict.report += [f"  {line}" for line in lines[-TAIL_LINES:]]
        report_stale(verdict, suite, lines)
        return verdict
    verdict.closing = closings[-1]
    verdict.report.append(f"{name}: {verdict.closing.split(': ', 1)[1]} ({seconds} s)")
    verdict.passed = int(re.match(r"[^:]*: ([0-9]+) passed", verdict.closing).group(1))
    verdict.failed = int(re.match(r".* ([0-9]+) failed", verdict.closing).group(1))

    # Every failing test must be a listed known failure
    named = sorted({line for line in lines if FAIL_WORD.search(line) and not line[:1].isspace()})
    for line in (line[:LINE_LIMIT] for line in named):
        if listed(suite, line):
            verdict.report.append(f"  known failure: {line}")
        else:
            verdict.problems.append(f"FAILED: {line}")
            verdict.report.append(f"  FAILED: {line}")

    if verdict.failed > len(named):
        verdict.problems.append(f"reports {verdict.failed} failures but names {len(named)}")
        verdict.report.append(f"  {name} reports {verdict.failed} failures but names {len(named)}")
    if status != 0 and verdict.failed == 0:
        exited = "without status" if status is None else status
        verdict.problems.append(f"exited {exited} with no failing test")
        verdict.report.append(f"  {name} exited {exited} with no failing test")
    report_stale(verdict, suite, lines)
    return verdict


def report_stale(verdict, suite, lines):
    """A listed failure whose test passed fails the run until its line is removed."""
    for text in stale(suite, lines):
        verdict.problems.append(f"stale known failure: {suite} {text}")
        verdict.report.append(f"  stale known failure: {suite} {text} (the test passed)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="check the lines of the list alone, before a run")
    parser.add_argument("name", nargs="?", help="suite run, such as top:l16")
    parser.add_argument("log", nargs="?")
    parser.add_argument("status", nargs="?", default="", help="exit status of the run")
    parser.add_argument("seconds", nargs="?", default="?")
    args = parser.parse_args()
    if args.check:
        try:
            count = len(entries())
        except (OSError, ValueError) as error:
            print(f"known_failures: {error}", file=sys.stderr)
            return 2
        print(f"known_failures: {count} lines name known suites and tests "
              "(coverage bins are checked against the coverage data)")
        return 0
    if args.log is None:
        parser.error("needs a suite run and its log")

    # The first line carries passed, failed and unexpected counts for the caller
    try:
        with open(args.log, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
        status = int(args.status) if args.status else None
        verdict = judge(args.name, text, status, args.seconds)
    except (OSError, ValueError) as error:
        print(f"known_failures: {error}", file=sys.stderr)
        return 2
    print(f"{verdict.passed} {verdict.failed} {len(verdict.problems)}")
    for line in verdict.report:
        print(line)
    return 1 if verdict.problems else 0


if __name__ == "__main__":
    sys.exit(main())
