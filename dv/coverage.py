#!/usr/bin/env python3
# ============================================================================
# coverage.py : per-unit table from Verilator coverage data
# ============================================================================
"""Merge Verilator coverage files and print one row per unit.

  coverage.py [--goal PERCENT] [--out DIR] [--expect RUNS] DATA_DIR

A point counts as hit when any run of either build hit it, whichever
hierarchy it was seen in, so unit benches and top-level runs add up.
"""
import argparse
import collections
import glob
import os
import re
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)$")
UNIT_FILE = re.compile(r"^rtl/ut_([a-z0-9]+)[a-z0-9_]*\.v$")
SHARED = {"ram", "fifo", "rst", "crc32", "csum", "top"}
KINDS = ("line", "branch", "toggle")


def fields(key):
    # keys and values alternate, separated by \x01 and \x02
    result = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            result[name] = value
    return result


def unit_of(path):
    match = UNIT_FILE.match(path)
    if not match:
        return None
    return "shared" if match.group(1) in SHARED else match.group(1)


def read(paths):
    points = {}
    bins = {}
    for path in paths:
        with open(path, errors="replace") as handle:
            for text in handle:
                match = RECORD.match(text.rstrip("\n"))
                if not match:
                    continue
                info = fields(match.group(1))
                count = int(match.group(2))
                kind = info.get("t", "")
                if kind == "covergroup":
                    group = info.get("page", "").split("/", 1)[-1]
                    key = (group, info.get("h", ""))
                    bins[key] = bins.get(key, 0) + count
                    continue
                if kind == "user":
                    kind = "cover"
                unit = unit_of(info.get("f", ""))
                if unit is None or kind not in KINDS + ("cover",):
                    continue
                key = (unit, kind, info.get("f"), info.get("l"), info.get("n"), info.get("o"),
                       info.get("S", ""))
                points[key] = points.get(key, 0) + count
    return points, bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--out", default=None)
    parser.add_argument("--expect", type=int, default=0)
    parser.add_argument("data")
    args = parser.parse_args()

    paths = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    print("coverage data: %d runs%s" % (len(paths), " of %d" % args.expect if args.expect else ""))
    if not paths:
        print("FAIL coverage: no coverage data in %s" % args.data)
        return 1
    points, bins = read(paths)

    # per-unit totals
    totals = collections.defaultdict(lambda: [0, 0])
    missed = collections.defaultdict(list)
    for (unit, kind, path, line, column, comment, span), count in sorted(points.items()):
        totals[(unit, kind)][1] += 1
        if count:
            totals[(unit, kind)][0] += 1
        elif kind != "toggle":
            missed[unit].append("%s:%s %s %s" % (path, line, kind, comment))

    units = sorted({unit for unit, _kind in totals})
    print("%-8s %20s %20s %22s  %s" % ("unit", "lines", "branches", "toggles", "goal"))
    short = []
    for unit in units:
        row = []
        for kind in KINDS:
            hit, total = totals[(unit, kind)]
            row.append("%6.1f %% (%d/%d)" % (percent(hit, total), hit, total))
        line_pct = percent(*totals[(unit, "line")])
        branch_pct = percent(*totals[(unit, "branch")])
        met = line_pct >= args.goal and branch_pct >= args.goal
        if not met:
            short.append(unit)
        print("%-8s %20s %20s %22s  %s" % (unit, row[0], row[1], row[2], "met" if met else "missed"))

    # cover groups, bin by bin
    groups = collections.defaultdict(list)
    for (group, bin_name), count in sorted(bins.items()):
        groups[group].append((bin_name, count))
    for group, entries in sorted(groups.items()):
        hit = sum(1 for _name, count in entries if count)
        print("covergroup %-18s %3d of %3d bins" % (group, hit, len(entries)))
        for name, count in entries:
            if not count:
                print("  missed %s" % name)

    # uncovered lines and branches, one file per unit
    if args.out:
        os.makedirs(args.out, exist_ok=True)
        for unit in units:
            with open(os.path.join(args.out, "uncovered_%s.txt" % unit), "w") as handle:
                handle.write("\n".join(missed[unit]) + ("\n" if missed[unit] else ""))

    if args.expect and len(paths) < args.expect:
        print("FAIL coverage: %d of %d runs left no data" % (args.expect - len(paths), args.expect))
        return 1
    if short:
        print("FAIL coverage: %s under %.0f %% of lines or branches" % (", ".join(short), args.goal))
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
