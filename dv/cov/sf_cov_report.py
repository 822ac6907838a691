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


def cover_label(fields):
    """Name of a cover point, with the index of its generate block if any.
    Cover points of the bound checkers keep their instance path."""
    hier = fields.get("h", "")
    name = fields.get("o", "")
    if hier.endswith("." + name):
        hier = hier[:-len(name) - 1]
    if ".u_cov_points" not in hier:
        return re.sub(r"^tb_top\.", "", hier) + "." + name
    indices = re.findall(r"\[(\d+)\]", hier.split(".u_cov_points", 1)[1])
    return name + "".join(f"[{index}]" for index in indices)


def expand_lines(text, line):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {line}


def merge(inputs, output):
    listing = output[:-len(".dat")] + ".inputs"
    with open(listing, "w", encoding="utf-8") as handle:
        handle.write("\n".join(inputs) + "\n")
    result = subprocess.run(["verilator_coverage", "--write", output] + inputs,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            check=False)
    if result.returncode != 0 or not os.path.isfile(output):
        print(result.stdout[-2000:])
        print(f"coverage: FAIL verilator_coverage could not merge into {output}")
        return False
    return True


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    """location kind ["text"] reason. The location is file:line, file:first-last
    or file:function=name, the kind line, branch or all. A quoted text must
    appear on every line named, so that an exclusion left behind by an edit
    of the RTL fails instead of hiding another point."""
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            match = re.match(r'^(\S+?):(?:(\d+)(?:-(\d+))?|function=(\w+))\s+(line|branch|all)'
                             r'(?:\s+"([^"]+)")?\s+(\S.*)$', text)
            if not match:
                raise ValueError(f"{where}: not 'location kind [\"text\"] reason'")
            source = match.group(1)
            if match.group(4):
                low, high = function_lines(source, match.group(4), where)
            else:
                low = int(match.group(2))
                high = int(match.group(3) or low)
            if match.group(6):
                check_text(source, low, high, match.group(6), where)
            rules.append({"file": source, "low": low, "high": high,
                          "kind": match.group(5), "reason": match.group(7),
                          "where": where, "used": 0})
    return rules


def source_lines(source, where):
    if not os.path.isfile(source):
        raise ValueError(f"{where}: no file {source}")
    with open(source, encoding="utf-8", errors="replace") as handle:
        return handle.read().split("\n")


def function_lines(source, name, where):
    lines = source_lines(source, where)
    for index, text in enumerate(lines):
        if re.match(rf"^\s*function\b.*\b{name}\s*\(", text):
            for end in range(index, len(lines)):
                if re.match(r"^\s*endfunction\b", lines[end]):
                    return index + 1, end + 1
            break
    raise ValueError(f"{where}: no function {name} in {source}")


def check_text(source, low, high, text, where):
    lines = source_lines(source, where)
    for line in range(low, high + 1):
        if line > len(lines) or text not in lines[line - 1]:
            raise ValueError(f"{where}: {source}:{line} does not hold \"{text}\"")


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


def shown(hit, total):
    return f"{percent(hit, total):.1f}" if total else "-"


# -----------------------------------------------------------------------------
# Listed shortfalls
# -----------------------------------------------------------------------------
def read_known(path):
    """Maps each listed shortfall key to its reason.

    A key is "cover <point>" or "<unit> lines" or "<unit> branches". A listed
    shortfall is reported as KNOWN and does not fail the report, as a listed
    test does in the top-level runner."""
    known = {}
    if not path:
        return known
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3:
                raise ValueError(f"{path}:{number}: needs a kind, a name and a reason")
            kind, name, reason = parts
            if kind == "cover":
                key = f"cover {name}"
            elif kind in ("lines", "branches"):
                key = f"{name} {kind}"
            else:
                raise ValueError(f"{path}:{number}: unknown kind {kind}")
            known[key] = reason
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--runs", nargs="+", required=True)
    parser.add_argument("--logs", nargs="*", help="suite=folder of top-level test verdicts")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--out", required=True)
    parser.add_argument("--known", help="listed shortfalls that do not fail the report")
    args = parser.parse_args()

    failures = []
    shortfalls = []
    known = read_known(args.known)

    # Every suite must have left its data
    suites = {}
    skipped = []
    for run in args.runs:
        found = sorted(glob.glob(os.path.join(args.data, run, "*.dat")))
        if not found:
            failures.append(f"no coverage data from {run}")
        else:
            suites[run] = found
    # Only passing top-level tests count, and each of them must have left a
    # file. A failing test stops at $fatal, which writes no coverage.
    for pair in args.logs or []:
        run, _, logs = pair.partition("=")
        verdicts = {}
        for path in glob.glob(os.path.join(logs, "*.verdict")):
            with open(path, encoding="utf-8", errors="replace") as handle:
                verdicts[os.path.basename(path)[:-len(".verdict")]] = handle.read().strip()
        if not verdicts:
            failures.append(f"no test verdict in {logs}")
        kept = []
        for path in suites.get(run, []):
            name = os.path.basename(path).split(".")[1]
            if verdicts.get(name) == "pass":
                kept.append(path)
        for name in sorted(verdicts):
            if verdicts[name] != "pass":
                skipped.append(f"{run} {name}")
            elif not any(os.path.basename(path).split(".")[1] == name for path in kept):
                failures.append(f"no coverage data from {run} test {name}")
        if run in suites:
            suites[run] = kept
            if not kept:
                failures.append(f"no coverage data from a passing test of {run}")
                del suites[run]
    if not suites:
        print("coverage: FAIL no coverage data at all")
        return 1

    # Merge with the Verilator tool, each suite and then all of them
    merged_suites = {}
    for run, found in suites.items():
        merged_suites[run] = os.path.join(args.out, f"{run}.dat")
        if not merge(found, merged_suites[run]):
            return 1
    merged = os.path.join(args.out, "merged.dat")
    if not merge(list(merged_suites.values()), merged):
        return 1
    files = [path for found in suites.values() for path in found]

    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    for fields, count in read_points(merged):
        page = fields.get("page", "")
        if page.startswith("v_user/"):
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
        rows.append((unit, f"{figures[0]}/{figures[1]}", shown(figures[0], figures[1]),
                     f"{figures[2]}/{figures[3]}", shown(figures[2], figures[3]),
                     f"{figures[4]}+{figures[5]}"))
    rows.append(("overall", f"{overall[0]}/{overall[1]}", f"{percent(overall[0], overall[1]):.1f}",
                 f"{overall[2]}/{overall[3]}", f"{percent(overall[2], overall[3]):.1f}",
                 f"{overall[4]}+{overall[5]}"))
    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]))]
    report = [f"coverage data: {len(files)} files from {len(args.runs)} suites"]
    if skipped:
        report.append(f"left out, test not passing: {', '.join(skipped)}")
    for row in rows:
        report.append("  ".join(cell.ljust(widths[i]) if i == 0 else cell.rjust(widths[i])
                                for i, cell in enumerate(row)))

    for unit in sorted(totals):
        figures = totals[unit]
        if figures[1] and percent(figures[0], figures[1]) < args.target:
            shortfalls.append((f"{unit} lines", f"{unit}: lines "
                               f"{percent(figures[0], figures[1]):.1f}% below {args.target:.0f}%"))
        if figures[3] and percent(figures[2], figures[3]) < args.target:
            shortfalls.append((f"{unit} branches", f"{unit}: branches "
                               f"{percent(figures[2], figures[3]):.1f}% below {args.target:.0f}%"))
    if not overall[1] or percent(overall[0], overall[1]) < args.target:
        failures.append(f"overall: lines {percent(overall[0], overall[1]):.1f}% "
                        f"below {args.target:.0f}%")
    if not overall[3] or percent(overall[2], overall[3]) < args.target:
        failures.append(f"overall: branches {percent(overall[2], overall[3]):.1f}% "
                        f"below {args.target:.0f}%")
    for rule in rules:
        if not rule["used"]:
            failures.append(f"exclusion {rule['where']} matches no point")

    # Cover points by name, instances folded, with the count of each suite
    named = collections.defaultdict(lambda: collections.defaultdict(int))
    top_runs = [run for run in merged_suites if run.startswith("test-top-")]
    for run in top_runs:
        for fields, count in read_points(merged_suites[run]):
            if fields.get("page", "").startswith("v_user/"):
                named[cover_label(fields)][run] += count
    report.append("")
    hit = sum(1 for counts in named.values() if sum(counts.values()))
    report.append(f"cover points: {hit} of {len(named)} hit")
    report.append("  " + "".join(f"{run[len('test-top-'):]:>10}" for run in top_runs) + "  point")
    for label in sorted(named):
        counts = named[label]
        report.append("  " + "".join(f"{counts.get(run, 0):>10}" for run in top_runs) +
                      f"  {label}")
        if not sum(counts.values()):
            shortfalls.append((f"cover {label}", f"cover point {label} not hit"))
    if not named:
        failures.append("no cover point in the data")

    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(missed) + "\n")
    report.append("")
    report.append(f"uncovered points: {len(missed)}, listed in "
                  f"{os.path.join(args.out, 'uncovered.txt')}")
    # A listed shortfall is KNOWN, a met one FIXED, an unlisted one fails
    short_keys = set()
    for key, text in shortfalls:
        short_keys.add(key)
        if key in known:
            report.append(f"KNOWN {text}: {known[key]}")
        else:
            failures.append(text)
    names = set(named) | set(totals)
    for key in sorted(known):
        if key in short_keys:
            continue
        name = key.split(" ", 1)[1] if key.startswith("cover ") else key.split(" ", 1)[0]
        if name not in names:
            failures.append(f"listed shortfall {key} names no cover point or unit")
        else:
            report.append(f"FIXED {key} is met and can leave the list")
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
