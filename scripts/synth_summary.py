#!/usr/bin/env python3
"""Table of the equalizer's synthesis jobs: cells and worst slack of each job
and of each unit below its top, from the per-module tables of scripts/synth.sh."""

import os
import sys

jobs_file, folder = sys.argv[1:3]
ran = sys.argv[3:]

described = {}
with open(jobs_file) as handle:
    for line in handle:
        if line.strip() and not line.startswith("#"):
            fields = line.rstrip("\n").split("\t")
            described[fields[0]] = fields

row = "{:<20} {:<34} {:>5} {:>10} {:>9}  {}"
print(row.format("job", "unit", "count", "cells", "slack_ps", "what"))
failed = False
for job in ran:
    _, top, _, what = described[job]
    work = os.path.join(folder, job)
    modules = {}
    timed = {}
    try:
        with open(os.path.join(work, "modules.tsv")) as handle:
            for line in handle:
                name, instances, children, path, _, _ = line.rstrip("\n").split("\t")
                kids = {}
                if children != "-":
                    for entry in children.split(","):
                        child, count = entry.rsplit(":", 1)
                        kids[child] = int(count)
                modules[name] = (kids, path)
        with open(os.path.join(work, "summary.txt")) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) >= 7 and fields[0] in modules:
                    timed[fields[0]] = (fields[2], fields[4])
    except (OSError, ValueError):
        print(row.format(job, top, 1, "FAILED", "-", what))
        failed = True
        continue

    def subtree(name):
        """Cells of one instance with everything below it, and its worst slack"""
        own, slack = timed.get(name, ("FAILED", "-"))
        if not own.isdigit():
            return None, None
        cells = int(own)
        worst = float(slack)
        for child, count in modules[name][0].items():
            child_cells, child_slack = subtree(child)
            if child_cells is None:
                return None, None
            cells += count * child_cells
            worst = min(worst, child_slack)
        return cells, worst

    top_name = next(name for name, (_, path) in modules.items() if path == top)
    cells, worst = subtree(top_name)
    if cells is None:
        print(row.format(job, top, 1, "FAILED", "-", what))
        failed = True
        continue
    print(row.format(job, top, 1, cells, f"{worst:.1f}", what))
    failed = failed or worst < 0
    for child, count in sorted(modules[top_name][0].items(), key=lambda item: modules[item[0]][1]):
        child_cells, child_slack = subtree(child)
        unit = modules[child][1].split(".", 1)[1]
        print(row.format("", unit, count, child_cells, f"{child_slack:.1f}", ""))

    # Named paths, in the module that holds their flops
    for name in modules:
        try:
            with open(os.path.join(work, "modules", name, "sta.log")) as handle:
                for line in handle:
                    if line.startswith("named path "):
                        fields = line.split()
                        print(row.format("", f"{modules[name][1]}", "", "path", fields[3],
                                         f"worst path into {fields[2]}, {' '.join(fields[4:])}"))
        except OSError:
            pass

sys.exit(1 if failed else 0)
