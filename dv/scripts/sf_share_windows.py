#!/usr/bin/env python3
# =============================================================================
# sf_share_windows.py : share windows of a logged no-change run
# =============================================================================
# Reads the SHARE_LOG lines of a share test run with +share_log=N and gives,
# for each window length, the lowest and highest share of single threads and
# the lowest share of the threads summed, at the run's own requests and at
# every 64th cycle from three windows into the run.

import bisect
import re
import sys

BEFORE_MIN = 64


def read_log(path):
    cycles, counts, usable, requests = [], [], [], []
    with open(path) as log:
        for line in log:
            sample = re.match(r"SHARE_LOG cycle (\d+) (.*)", line)
            if sample:
                words = sample.group(2).split()
                cycles.append(int(sample.group(1)))
                counts.append([int(word.rstrip("x")) for word in words])
                usable.append([not word.endswith("x") for word in words])
                continue
            request = re.match(r"SHARE_LOG request (\d+) ", line)
            if request:
                requests.append(int(request.group(1)))
    if len(cycles) < 2:
        sys.exit(f"sf_share_windows: no SHARE_LOG samples in {path}")
    return cycles, counts, usable, requests


def sample_at(cycles, cycle):
    index = bisect.bisect_right(cycles, cycle) - 1
    return index if index >= 0 and cycles[index] == cycle else None


# Shares of one window pair, requests rounded down to the log step
def shares(log, start, window, step):
    cycles, counts, usable, _ = log
    start -= start % step
    first = sample_at(cycles, start - window)
    middle = sample_at(cycles, start)
    last = sample_at(cycles, start + window)
    if first is None or middle is None or last is None:
        return None

    single, before_sum, during_sum = [], 0, 0
    for thread in range(len(counts[0])):
        if not all(usable[i][thread] for i in range(first, last + 1)):
            continue
        before = counts[middle][thread] - counts[first][thread]
        during = counts[last][thread] - counts[middle][thread]
        if before < BEFORE_MIN:
            continue
        single.append(100.0 * during / before)
        before_sum += before
        during_sum += during
    if not single:
        return None
    return min(single), max(single), 100.0 * during_sum / before_sum


def summary(results):
    if not results:
        return "no window"
    return "%3d windows, thread %5.1f to %5.1f, summed lowest %5.1f" % (
        len(results), min(r[0] for r in results), max(r[1] for r in results),
        min(r[2] for r in results))


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: sf_share_windows.py log window[,window...]")
    log = read_log(sys.argv[1])
    cycles, _, _, requests = log
    step = cycles[1] - cycles[0]
    for window in (int(w) for w in sys.argv[2].split(",")):
        at_requests = [r for r in (shares(log, s, window, step) for s in requests) if r]
        sliding = [r for r in (shares(log, s, window, step)
                               for s in range(3 * window, cycles[-1], 64)) if r]
        print("%-28s %5d  requests: %s  every 64: %s" % (
            sys.argv[1].split("/")[-1], window, summary(at_requests), summary(sliding)))


if __name__ == "__main__":
    main()
