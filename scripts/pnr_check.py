#!/usr/bin/env python3
"""Sign-off check of the unit layouts written by make pnr."""

import json
import math
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")


class CheckError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise CheckError(f"missing {path.name}")
    return path.read_text(errors="replace")


def read_signoff(path):
    text = read_text(path)
    slack = {}
    counts = {}
    for line in text.splitlines():
        if not line.strip():
            continue
        corner = re.fullmatch(
            r"corner (\w+) setup_ws_ps (\S+) hold_ws_ps (\S+)", line.strip()
        )
        count = re.fullmatch(r"(signal_nets|unrouted_nets) (\d+)", line.strip())
        if corner:
            try:
                slack[corner.group(1)] = (
                    float(corner.group(2)),
                    float(corner.group(3)),
                )
            except ValueError:
                raise CheckError(f"{path.name}: unreadable slack in '{line}'")
            # OpenSTA reports a huge slack when a corner has no timed path
            for value in slack[corner.group(1)]:
                if not math.isfinite(value) or abs(value) > 1e6:
                    raise CheckError(f"{path.name}: no timed path in '{line}'")
        elif count:
            counts[count.group(1)] = int(count.group(2))
        else:
            raise CheckError(f"{path.name}: unparsed line '{line}'")
    for corner in CORNERS:
        if corner not in slack:
            raise CheckError(f"{path.name}: no timing for corner {corner}")
    for key in ("signal_nets", "unrouted_nets"):
        if key not in counts:
            raise CheckError(f"{path.name}: no {key}")
    return slack, counts


def read_route_violations(path):
    text = read_text(path)
    found = re.findall(r"Number of violations = (\d+)", text)
    if not found:
        raise CheckError(f"{path.name}: no violation count")
    return int(found[-1])


def read_metric(metrics, key, path):
    if key not in metrics:
        raise CheckError(f"{path.name}: no metric {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise CheckError(f"{path.name}: metric {key} is '{value}'")
    return value


def read_run_time(log_dir):
    total = 0.0
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise CheckError("no stage logs")
    for log in logs:
        found = re.findall(r"Elapsed time: (\S+)\[h:\]min:sec", log.read_text(errors="replace"))
        for elapsed in found:
            seconds = 0.0
            for part in elapsed.split(":"):
                seconds = seconds * 60 + float(part)
            total += seconds
    return total


def check_layout(work, design):
    reports = work / "reports" / PLATFORM / design / VARIANT
    logs = work / "logs" / PLATFORM / design / VARIANT
    slack, counts = read_signoff(reports / "6_pnr_signoff.rpt")
    violations = read_route_violations(logs / "5_2_route.log")

    metrics_path = logs / "6_report.json"
    try:
        metrics = json.loads(read_text(metrics_path))
    except json.JSONDecodeError:
        raise CheckError(f"{metrics_path.name}: not JSON")
    cells = read_metric(metrics, "finish__design__instance__count__stdcell", metrics_path)
    area = read_metric(metrics, "finish__design__instance__area__stdcell", metrics_path)

    misses = []
    for corner in CORNERS:
        setup, hold = slack[corner]
        if setup < 0:
            misses.append(f"setup {setup:.1f} ps at {corner}")
        if hold < 0:
            misses.append(f"hold {hold:.1f} ps at {corner}")
    if violations:
        misses.append(f"{violations} router DRC violations")
    if counts["unrouted_nets"]:
        misses.append(f"{counts['unrouted_nets']} unrouted nets")
    if counts["signal_nets"] == 0:
        misses.append("no signal nets")

    figures = {
        "cells": int(cells),
        "area_um2": area,
        "slack": slack,
        "drc": violations,
        "unrouted": counts["unrouted_nets"],
        "run_time_min": read_run_time(logs) / 60,
    }
    return figures, misses


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_check.py WORK_HOME DESIGN...", file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    failed = False

    header = (
        f"{'layout':<14}{'cells':>8}{'area um2':>11}"
        f"{'WC setup':>10}{'WC hold':>9}{'BC setup':>10}{'BC hold':>9}"
        f"{'DRC':>5}{'unrouted':>9}{'minutes':>9}  result"
    )
    print(header)
    for design in sys.argv[2:]:
        try:
            figures, misses = check_layout(work, design)
        except CheckError as error:
            print(f"{design:<14}FAIL: {error}")
            failed = True
            continue
        wc_setup, wc_hold = figures["slack"]["WC"]
        bc_setup, bc_hold = figures["slack"]["BC"]
        result = "pass" if not misses else "FAIL: " + ", ".join(misses)
        failed |= bool(misses)
        print(
            f"{design:<14}{figures['cells']:>8}{figures['area_um2']:>11.1f}"
            f"{wc_setup:>10.1f}{wc_hold:>9.1f}{bc_setup:>10.1f}{bc_hold:>9.1f}"
            f"{figures['drc']:>5}{figures['unrouted']:>9}"
            f"{figures['run_time_min']:>9.1f}  {result}"
        )
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
