#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout figures of every unit of one build
# =============================================================================

import argparse
import os
import re
import sys
import time

from pnr_check import last_stage

COLUMNS = ["cells", "utilization", "setup slack WC", "hold slack WC", "setup slack BC",
           "hold slack BC", "unrouted nets", "router DRC violations", "run time", "peak memory"]


def read_report(path):
    figures = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"^(.*?)\s{2,}(\S.*)$", line.rstrip("\n"))
            if match:
                figures[match.group(1).strip()] = match.group(2).strip()
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--units", required=True)
    args = parser.parse_args()

    units = args.units.split()
    widths = [14, 7, 5] + [10] * 4 + [9, 6, 8, 8]
    header = ["unit", "cells", "util"] + ["setup WC", "hold WC", "setup BC", "hold BC"] \
        + ["unrouted", "DRC", "time", "memory"]
    lines = [f"build                    {args.build}",
             " ".join(f"{text:>{width}}" if index else f"{text:<{width}}"
                      for index, (text, width) in enumerate(zip(header, widths))) + "  result"]
    problems = []
    for unit in units:
        work = os.path.join(args.dir, unit)
        report = os.path.join(work, "report.txt")
        if not os.path.isfile(report):
            logs = os.path.join(work, "logs", "asap7", unit, "base")
            results = os.path.join(work, "results", "asap7", unit, "base")
            state = "not run" if not os.path.isdir(work) else last_stage(logs, results)
            problems.append(f"{unit}: no layout figures, {state}")
            lines.append(f"{unit:<14} no figures, {state}")
            continue
        figures = read_report(report)
        missing = [column for column in COLUMNS + ["result"] if column not in figures]
        if missing:
            problems.append(f"{unit}: no {', '.join(missing)} in {report}")
            lines.append(f"{unit:<14} incomplete report")
            continue
        values = [figures[column].replace(" ps", "").replace(" GB", "G") for column in COLUMNS]
        lines.append(" ".join(f"{text:>{width}}" if index else f"{text:<{width}}"
                              for index, (text, width) in enumerate(zip([unit] + values, widths)))
                     + f"  {figures['result']}")
        if figures["result"] != "pass":
            problems.append(f"{unit}: {figures['result']}")

    start_path = os.path.join(args.dir, "start_seconds")
    if os.path.isfile(start_path):
        with open(start_path) as handle:
            lines.append(f"wall-clock time          {int(time.time()) - int(handle.read().strip())} s")
    lines.append(f"result                   {'fail' if problems else 'pass'}")

    text = "\n".join(lines) + "\n"
    os.makedirs(args.dir, exist_ok=True)
    with open(os.path.join(args.dir, "report.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    for problem in problems:
        print(f"pnr: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
