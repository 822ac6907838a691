#!/usr/bin/env python3
# =============================================================================
# pnr_check.py : layout figures and pass rule of one flow run
# =============================================================================

import argparse
import os
import re
import sys

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?(?:e[-+]?[0-9]+)?)"


class CheckError(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise CheckError(f"no file {path}")
    with open(path, errors="replace") as handle:
        return handle.read()


def last_match(pattern, text, what, path):
    matches = re.findall(pattern, text, re.M)
    if not matches:
        raise CheckError(f"no {what} in {path}")
    return matches[-1]


def last_stage(logs, results):
    if not os.path.isdir(logs):
        return "no stage log"
    stages = sorted(name[:-len(".log")] for name in os.listdir(logs)
                    if name.endswith(".log") and not name.endswith(".tmp.log"))
    running = sorted(name[:-len(".tmp.log")] for name in os.listdir(logs) if name.endswith(".tmp.log"))
    if running:
        return f"stopped in stage {running[-1]}"
    if not stages:
        return "no stage log"

    # A stage that failed leaves its log but no result
    last = stages[-1]
    done = any(os.path.isfile(os.path.join(results, last + suffix)) for suffix in (".odb", ".v"))
    return f"last finished stage {last}" if done else f"stopped in stage {last}"


def corner_slacks(path, corners):
    text = read_text(path)
    slacks = {}
    for corner in corners:
        section = re.search(rf"^corner {corner}\n(.*?)(?=^corner |^signal nets |\Z)", text, re.M | re.S)
        if not section:
            raise CheckError(f"no section for corner {corner} in {path}")
        body = section.group(1)
        setup = re.search(rf"^worst setup slack {NUMBER}", body, re.M)
        hold = re.search(rf"^worst hold slack {NUMBER}", body, re.M)
        if not setup or not hold:
            raise CheckError(f"no setup or hold slack for corner {corner} in {path}")
        slacks[corner] = (float(setup.group(1)), float(hold.group(1)))
    nets = last_match(r"^signal nets ([0-9]+)", text, "signal net count", path)
    unrouted = last_match(r"^unrouted nets ([0-9]+)", text, "unrouted net count", path)
    return slacks, int(nets), int(unrouted)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--corners", default="WC BC")
    args = parser.parse_args()

    corners = args.corners.split()
    logs = os.path.join(args.work, "logs", "asap7", args.unit, "base")
    reports = os.path.join(args.work, "reports", "asap7", args.unit, "base")
    results = os.path.join(args.work, "results", "asap7", args.unit, "base")
    figures = []
    failures = []

    try:
        # Size
        final_log = os.path.join(logs, "6_report.log")
        if not os.path.isfile(final_log):
            raise CheckError(f"no file {final_log}, {last_stage(logs, results)}")
        text = read_text(final_log)
        area, utilization = last_match(
            rf"^Design area {NUMBER} um\^2 {NUMBER}% utilization", text,
            "design area", final_log)
        usage = text[text.rfind("Cell type report"):] if "Cell type report" in text else ""
        # Cells placed by the design, without fill and tap cells
        total = re.search(rf"^\s*Total\s+([0-9]+)\s+{NUMBER}", usage, re.M)
        if not total:
            raise CheckError(f"no cell type report total in {final_log}")
        physical = sum(int(count) for count in
                       re.findall(rf"^\s*(?:Fill|Tap) cell\s+([0-9]+)\s+[0-9.]+$", usage, re.M))
        figures.append(("cells", str(int(total.group(1)) - physical)))
        figures.append(("area", f"{float(area):.1f} um^2"))
        figures.append(("utilization", f"{float(utilization):.0f}%"))

        # Timing at each corner
        slacks, nets, unrouted = corner_slacks(os.path.join(reports, "6_corners.rpt"), corners)
        for corner in corners:
            setup, hold = slacks[corner]
            figures.append((f"setup slack {corner}", f"{setup:.1f} ps"))
            figures.append((f"hold slack {corner}", f"{hold:.1f} ps"))
            if setup < 0:
                failures.append(f"negative setup slack at {corner}")
            if hold < 0:
                failures.append(f"negative hold slack at {corner}")

        # Routing
        route_log = os.path.join(logs, "5_2_route.log")
        violations = int(last_match(r"Number of violations = ([0-9]+)", read_text(route_log),
                                    "router violation count", route_log))
        figures.append(("signal nets", str(nets)))
        figures.append(("unrouted nets", str(unrouted)))
        figures.append(("router DRC violations", str(violations)))
        if unrouted:
            failures.append(f"{unrouted} unrouted nets")
        if violations:
            failures.append(f"{violations} router DRC violations")

        # Run time and memory
        flow_log = os.path.join(args.work, "flow.log")
        peaks = [int(kb) for kb in re.findall(r"Peak memory: ([0-9]+)KB", read_text(flow_log))]
        if not peaks:
            raise CheckError(f"no peak memory in {flow_log}")
        seconds = read_text(os.path.join(args.work, "pnr_seconds")).strip()
        if not seconds.isdigit():
            raise CheckError(f"no run time in {os.path.join(args.work, 'pnr_seconds')}")
        figures.append(("run time", f"{seconds} s"))
        figures.append(("peak memory", f"{max(peaks) / 1048576:.2f} GB"))
    except CheckError as error:
        print(f"pnr-check: {error}", file=sys.stderr)
        return 1

    lines = [f"{'unit':<24} {args.unit}", f"{'top':<24} {args.top}"]
    lines += [f"{name:<24} {value}" for name, value in figures]
    lines.append(f"{'result':<24} {'fail: ' + ', '.join(failures) if failures else 'pass'}")
    text = "\n".join(lines) + "\n"
    with open(os.path.join(args.work, "report.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
