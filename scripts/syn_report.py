#!/usr/bin/env python3
# =============================================================================
# syn_report.py : summary of a bottom-up engine synthesis run
# =============================================================================

import argparse
import os
import re
import sys
import time

GROUPS = ["reg-to-reg", "in-to-reg", "reg-to-out", "in-to-out"]
SLACK = r"(-?[0-9.]+ ps|none|unconstrained)"


class ReportError(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise ReportError(f"no file {path}")
    with open(path) as handle:
        return handle.read()


def field(text, key, pattern, path):
    match = re.search(rf"^{re.escape(key)}\s+{pattern}", text, re.M)
    if not match:
        raise ReportError(f"no parsable '{key}' line in {path}")
    return match.group(1)


def slack_text(value):
    if value.endswith(" ps"):
        return f"{float(value[:-3]):,.1f}"
    return value


def timing(directory):
    path = os.path.join(directory, "report.txt")
    text = read_text(path)
    figures = {
        "cells": int(field(text, "cells", r"([0-9]+)", path)),
        "flops": int(field(text, "flops", r"([0-9]+)", path)),
        "worst": field(text, "worst setup slack", SLACK, path),
        "synthesis": int(field(text, "synthesis time", r"([0-9]+) s", path)),
        "timing": int(field(text, "timing time", r"([0-9]+) s", path)),
    }
    for group in GROUPS:
        figures[group] = field(text, f"setup {group}", SLACK, path)
    return text, path, figures


def status(directory):
    path = os.path.join(directory, "status")
    if not os.path.isdir(directory):
        return "not run"
    if not os.path.isfile(path):
        return "started, no result"
    with open(path) as handle:
        return handle.read().strip() or "not run"


def seconds(directory):
    path = os.path.join(directory, "synth_seconds")
    if not os.path.isfile(path):
        return None
    with open(path) as handle:
        return int(handle.read().strip())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--parts", required=True)
    parser.add_argument("--chain", default="")
    args = parser.parse_args()

    parts = args.parts.split()
    lines = [f"build                    {args.build}"]
    problems = []

    # Parts
    header = (f"{'part':<16} {'status':<34} {'cells':>9} {'flops':>7} "
              + " ".join(f"{group:>11}" for group in GROUPS)
              + f" {'synthesis':>10} {'timing':>7}")
    rows = [header]
    finished = []
    for part in parts:
        directory = os.path.join(args.dir, part)
        state = status(directory)
        spent = seconds(directory)
        spent_text = f"{spent} s" if spent is not None else "-"
        if state != "finished":
            problems.append(f"part {part}: {state}")
            rows.append(f"{part:<16} {state:<34} {'-':>9} {'-':>7} "
                        + " ".join(f"{'-':>11}" for _ in GROUPS)
                        + f" {spent_text:>10} {'-':>7}")
            continue
        finished.append(part)
        if part == "top":
            rows.append(f"{part:<16} {state:<34} {'engine':>9} {'engine':>7} "
                        + " ".join(f"{'-':>11}" for _ in GROUPS)
                        + f" {spent_text:>10} {'-':>7}")
            continue
        try:
            _, _, figures = timing(directory)
        except ReportError as error:
            problems.append(str(error))
            continue
        rows.append(f"{part:<16} {state:<34} {figures['cells']:>9,} {figures['flops']:>7,} "
                    + " ".join(f"{slack_text(figures[group]):>11}" for group in GROUPS)
                    + f" {figures['synthesis']:>8} s {figures['timing']:>5} s")
    lines.append(f"parts finished           {len(finished)} of {len(parts)}: "
                 + (" ".join(finished) if finished else "none"))
    lines.extend(rows)

    # Whole engine
    engine = os.path.join(args.dir, "engine")
    engine_state = status(engine)
    label = "engine"
    if engine_state.startswith("partial"):
        problems.append(f"engine: {engine_state}")
        lines.append(f"engine                   {engine_state}, not a figure of the engine")
        label = "partial"
    if engine_state not in ("finished",) and not engine_state.startswith("partial"):
        problems.append("engine: not timed")
        lines.append("engine                   not timed")
    else:
        try:
            text, path, figures = timing(engine)
            chain = None
            if args.chain:
                if re.search(rf"^{re.escape(args.chain)} path\s", text, re.M) or label == "engine":
                    chain = field(text, f"{args.chain} path", SLACK, path)
                else:
                    lines.append(f"{args.chain + ' path':<24} not timed, a unit of it is missing")
            unit_cells = sum(int(count) for count in
                             re.findall(r"^cells in u_\S+\s+([0-9]+)", text, re.M))
            lines.append(f"{label + ' cells':<24} {figures['cells']:,}")
            lines.append(f"{label + ' flops':<24} {figures['flops']:,}")
            lines.append(f"{'top-level cells':<24} {figures['cells'] - unit_cells:,}")
            lines.append(f"{label + ' worst setup':<24} {slack_text(figures['worst'])}")
            for group in GROUPS:
                lines.append(f"{label + ' ' + group:<24} {slack_text(figures[group])}")
            if chain is not None:
                lines.append(f"{args.chain + ' path':<24} {slack_text(chain)}")
            for match in re.finditer(r"^(leaving u_\S+)\s+(\S+ ps|none|unconstrained)", text, re.M):
                lines.append(f"{match.group(1):<24} {slack_text(match.group(2))}")
            lines.append(f"{label + ' timing time':<24} {figures['timing']} s")

            # Pass rule: timed paths, and no negative setup slack in any path group
            if not figures["worst"].endswith(" ps"):
                problems.append(f"{label} worst setup slack is {figures['worst']}")
            for group in ["worst"] + GROUPS:
                value = figures[group]
                if value.endswith(" ps") and float(value[:-3]) < 0:
                    name = "worst setup" if group == "worst" else group
                    problems.append(f"{label} {name} slack {slack_text(value)} ps misses the clock")
            if chain is not None and chain.endswith(" ps") and float(chain[:-3]) < 0:
                problems.append(f"{args.chain} path slack {slack_text(chain)} ps misses the clock")
        except ReportError as error:
            problems.append(str(error))

    start_path = os.path.join(args.dir, "start_seconds")
    if os.path.isfile(start_path):
        with open(start_path) as handle:
            start = int(handle.read().strip())
        lines.append(f"wall-clock time          {int(time.time()) - start} s")
    else:
        problems.append(f"no start time in {start_path}")

    text = "\n".join(lines) + "\n"
    with open(os.path.join(args.dir, "report.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    for problem in problems:
        print(f"synth: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
