#!/usr/bin/env python3
"""Verdict of a test suite's log against dv/tests/known_failures.txt."""

import argparse
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
KNOWN = os.path.join(ROOT, "dv/tests/known_failures.txt")
CLOSING = re.compile(r"^[A-Za-z0-9_]+: [0-9]+ passed, [0-9]+ failed")
FAIL_WORD = re.compile(r"\bFAIL\b")
LINE_LIMIT = 160
TAIL_LINES = 15

_entries = None


def entries():
    """Lines of the list as (suite, text); the list is read on first use."""
    global _entries
    if _entries is None:
        found = []
        with open(KNOWN) as handle:
            for number, line in enumerate(handle, 1):
                fields = line.strip().split(None, 1)
                if not fields or fields[0].startswith("#"):
                    continue

                # A suite without a text would match every line of its log
                if len(fields) < 2:
                    raise ValueError(f"{KNOWN}:{number}: suite {fields[0]} names no failure")
                found.append((fields[0], fields[1]))
        _entries = found
    return _entries


def listed(suite, line):
    """True if a line of the list names the suite and a text the line contains."""
    return any(known_suite == suite and re.search(re.escape(text) + r"(?!\w)", line)
               for known_suite, text in entries())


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
    return verdict


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", help="suite run, such as top:l16")
    parser.add_argument("log")
    parser.add_argument("status", nargs="?", default="", help="exit status of the run")
    parser.add_argument("seconds", nargs="?", default="?")
    args = parser.parse_args()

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
