#!/usr/bin/env python3
# =============================================================================
# sf_cov_report.py : coverage figures per unit against the targets
# =============================================================================

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

SCOPE = ("rtl/units/", "rtl/top/", "rtl/pkg/")

UNITS = ("sf_thread_sel", "sf_dispatch", "sf_freelist", "sf_replay", "sf_engine",
         "sf_busy", "sf_ckpt", "sf_rat", "sf_rob", "sf_cfg", "sf_iq")

# Files named after no unit, with the unit that instantiates them
UNIT_OF_FILE = {"sf_partition.sv": "sf_dispatch"}


# -----------------------------------------------------------------------------
# Database
# -----------------------------------------------------------------------------
def read_points(path):
    """Yields the fields and count of every point of a coverage file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)\s*$", text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            yield fields, int(match.group(2))


def source_path(name):
    for prefix in SCOPE:
        at = name.find(prefix)
        if at >= 0:
            return name[at:]
    return None


def unit_of(path):
    base = os.path.basename(path)
    if path.startswith("rtl/pkg/"):
        return "packages"
    if base in UNIT_OF_FILE:
        return UNIT_OF_FILE[base]
    for unit in UNITS:
        if base == unit + ".sv" or base.startswith(unit + "_"):
            return unit
    return None


def expand_lines(text, line):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {line}


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    """file:line kind reason, kind being line, branch or all."""
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(line|branch|all)\s+(\S.*)$", text)
            if not match:
                raise ValueError(f"{path}:{number}: not 'file:line kind reason'")
            rules.append({"file": match.group(1), "low": int(match.group(2)),
                          "high": int(match.group(3) or match.group(2)),
                          "kind": match.group(4), "reason": match.group(5),
                          "where": f"{path}:{number}", "used": 0})
    return rules


def excluded(rules, path, line, kind):
    for rule in rules:
        if rule["file"] == path and rule["low"] <= line <= rule["high"] and \
           rule["kind"] in (kind, "all"):
            rule["used"] += 1
            return True
    return False


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--runs", nargs="+", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    failures = []

    # Every suite must have left its data
    files = []
    for run in args.runs:
        found = sorted(glob.glob(os.path.join(args.data, run, "*.dat")))
        if not found:
            failures.append(f"no coverage data from {run}")
        files += found
    if not files:
        print("coverage: FAIL no coverage data at all")
        return 1

    # Merge with the Verilator tool, then fold instances and builds together
    merged = os.path.join(args.out, "merged.dat")
    listing = os.path.join(args.out, "inputs.txt")
    with open(listing, "w", encoding="utf-8") as handle:
        handle.write("\n".join(files) + "\n")
    result = subprocess.run(["verilator_coverage", "--write", merged] + files,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            check=False)
    if result.returncode != 0 or not os.path.isfile(merged):
        print(result.stdout[-2000:])
        print("coverage: FAIL verilator_coverage could not merge the data")
        return 1

    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    cover_hits = collections.defaultdict(int)
    for fields, count in read_points(merged):
        page = fields.get("page", "")
        if page.startswith("v_user/"):
            cover_hits[(fields.get("h", ""), fields.get("o", ""))] += count
            continue
        path = source_path(fields.get("f", ""))
        if path is None:
            continue
        line = int(fields.get("l", "0"))
        if page.startswith("v_line/"):
            for each in expand_lines(fields.get("S", ""), line):
                line_hits[(path, each)] += count
        elif page.startswith("v_branch/"):
            key = (path, line, fields.get("n", ""), fields.get("o", ""))
            branch_hits[key] += count

    rules = read_exclusions(args.exclusions)

    # Figures per unit
    totals = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    missed = []
    for (path, line), count in sorted(line_hits.items()):
        unit = unit_of(path) or "other"
        if excluded(rules, path, line, "line"):
            totals[unit][4] += 1
            continue
        totals[unit][1] += 1
        if count:
            totals[unit][0] += 1
        else:
            missed.append(f"{path}:{line} line")
    for (path, line, column, comment), count in sorted(branch_hits.items()):
        unit = unit_of(path) or "other"
        if excluded(rules, path, line, "branch"):
            totals[unit][5] += 1
            continue
        totals[unit][3] += 1
        if count:
            totals[unit][2] += 1
        else:
            missed.append(f"{path}:{line} branch {comment} (column {column})")

    overall = [sum(figures[i] for figures in totals.values()) for i in range(6)]
    rows = [("Unit", "Lines", "Line %", "Branches", "Branch %", "Excluded")]
    for unit in sorted(totals):
        figures = totals[unit]
        rows.append((unit, f"{figures[0]}/{figures[1]}", f"{percent(figures[0], figures[1]):.1f}",
                     f"{figures[2]}/{figures[3]}", f"{percent(figures[2], figures[3]):.1f}",
                     f"{figures[4]}+{figures[5]}"))
    rows.append(("overall", f"{overall[0]}/{overall[1]}", f"{percent(overall[0], overall[1]):.1f}",
                 f"{overall[2]}/{overall[3]}", f"{percent(overall[2], overall[3]):.1f}",
                 f"{overall[4]}+{overall[5]}"))
    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]))]
    report = [f"coverage data: {len(files)} files from {len(args.runs)} suites"]
    for row in rows:
        report.append("  ".join(cell.ljust(widths[i]) if i == 0 else cell.rjust(widths[i])
                                for i, cell in enumerate(row)))

    for unit in sorted(totals):
        figures = totals[unit]
        if percent(figures[0], figures[1]) < args.target:
            failures.append(f"{unit}: lines {percent(figures[0], figures[1]):.1f}% "
                            f"below {args.target:.0f}%")
        if figures[3] and percent(figures[2], figures[3]) < args.target:
            failures.append(f"{unit}: branches {percent(figures[2], figures[3]):.1f}% "
                            f"below {args.target:.0f}%")
    if not overall[1] or percent(overall[0], overall[1]) < args.target:
        failures.append(f"overall: lines {percent(overall[0], overall[1]):.1f}% "
                        f"below {args.target:.0f}%")
    if not overall[3] or percent(overall[2], overall[3]) < args.target:
        failures.append(f"overall: branches {percent(overall[2], overall[3]):.1f}% "
                        f"below {args.target:.0f}%")
    for rule in rules:
        if not rule["used"]:
            failures.append(f"exclusion {rule['where']} matches no point")

    # Cover points by name, instances folded
    named = collections.defaultdict(int)
    for (hier, name), count in cover_hits.items():
        scope = hier.split(".u_cov_points", 1)[-1].lstrip(".")
        scope = re.sub(r"^g_[a-z]+\.|\.g_[a-z]+\.", ".", scope).strip(".")
        label = f"{scope}.{name}" if scope and not scope.endswith(name) else name
        named[label] += count
    report.append("")
    report.append(f"cover points: {sum(1 for c in named.values() if c)} of {len(named)} hit")
    for label in sorted(named):
        report.append(f"  {named[label]:>10}  {label}")
        if not named[label]:
            failures.append(f"cover point {label} not hit")
    if not named:
        failures.append("no cover point in the data")

    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(missed) + "\n")
    report.append("")
    report.append(f"uncovered points: {len(missed)}, listed in "
                  f"{os.path.join(args.out, 'uncovered.txt')}")
    for failure in failures:
        report.append(f"FAIL {failure}")
    report.append("coverage: " + ("FAIL" if failures else "PASS"))

    text = "\n".join(report) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
