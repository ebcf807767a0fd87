#!/usr/bin/env python3
# ============================================================================
# coverage.py : per-unit table from Verilator coverage data
# ============================================================================
"""Merge Verilator coverage files and print one table per build.

  coverage.py [--goal PERCENT] [--out DIR] [--expect RUNS] [--build NAME] [--units-only] DATA_DIR

Within a build a point counts as hit when any of its runs hit it, whichever
hierarchy it was seen in, so unit benches and top-level runs add up. Each
build must meet the goal for every unit on its own, and every cover group bin
must be hit in every build measured unless it is waived below. Each bin is
also counted over the top-level runs alone, and the bins that only a unit
bench reached are listed without failing the check. With --units-only the data holds the unit benches alone, so the bins are printed
but not checked, and an exclusion of a module that no bench elaborates is
printed as such.
"""
import argparse
import collections
import glob
import os
import re
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)$")
UNIT_FILE = re.compile(r"^rtl/ut_([a-z0-9]+)[a-z0-9_]*\.v$")
SHARED = {"ram", "fifo", "rst", "crc32", "csum", "rr", "top"}
KINDS = ("line", "branch", "toggle")
UNITS = ("arb", "book", "dec", "host", "parse", "risk", "rxmac", "sched", "shared", "time", "trg", "txb")
BUILDS = ("quote", "spread")
DATA_FILE = re.compile(r"^(?:unit_|cov-)(quote|spread)_")
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SOURCES = {}

# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
# Lines and branches that no run of one build can reach, or that only a
# behaviour the specification leaves open can reach. Each entry holds the
# build, the RTL file, a text that names the line, the point's kind as
# Verilator names it (if, else, cond_then, case and so on), and the reason. A
# text of the form "function NAME" names every point of that function's body,
# whatever its kind. An optional sixth element allows hits and says what
# makes them, so that they are reported rather than failed.
EXCLUDE = [
    ("quote", "rtl/ut_risk_gate.v", "if (RJ_LANES > 1) begin", "if",
     "the early reject lane exists only with two feeds, and the quote build has one"),
    ("quote", "rtl/ut_top.v", "wire leg_stale = (F > 1) ? arb_stale[OTHER] : 1'b0;", "cond_then",
     "the quote build has no other feed for a leg"),
    ("quote", "rtl/ut_trg_way.v", "if (opd_leg(trg_opd[j]) && trg_leg_ok) begin", "if",
     "leg operands are false in the quote build"),
    ("quote", "rtl/ut_trg_sel.v",
     "if (ev_ord_i[way*ORD_W+ORD_LEG_DEP] && !ev_ord_i[way*ORD_W+ORD_LEG_KNOWN]) begin", "if",
     "no order of the quote build depends on a leg"),
    ("quote", "rtl/ut_arb_feed.v", "end else if (ht_count_q != 32'hFFFF_FFFF) begin", "else",
     "the hole timer saturates after 2^32 cycles (13 s), beyond any run"),
    ("spread", "rtl/ut_arb_feed.v", "end else if (ht_count_q != 32'hFFFF_FFFF) begin", "else",
     "the hole timer saturates after 2^32 cycles (13 s), beyond any run"),
    ("spread", "rtl/ut_risk.v", "assign rel_ready_o = ({1'b0, rk_sched_strat} >= STRAT_LIMIT)",
     "cond_then", "every strategy number of the release record is a strategy of the spread build"),
    ("spread", "rtl/ut_risk_gate.v", "if (RJ_LANES > 1) begin", "else",
     "the spread build has two feeds, so the early reject lane always exists"),
    ("quote", "rtl/ut_host_cnt.v", "function most_per_cycle", None,
     "the function sizes the pending counts and runs only at elaboration"),
    ("spread", "rtl/ut_host_cnt.v", "function most_per_cycle", None,
     "the function sizes the pending counts and runs only at elaboration"),
    ("quote", "rtl/ut_host_evt_stage.v", "default:  feed_kind = 2'd3;", "case",
     "the arbiter sends only gap, stale and dead records on the feed event path",
     "a top-level run hits it three times or not at all, whatever its feed events, "
     "so the hits come from the random initial state"),
    ("spread", "rtl/ut_host_evt_stage.v", "default:  feed_kind = 2'd3;", "case",
     "the arbiter sends only gap, stale and dead records on the feed event path",
     "a top-level run hits it three times or not at all, whatever its feed events, "
     "so the hits come from the random initial state"),
]

# ----------------------------------------------------------------------------
# Cover group bins that one build cannot hit
# ----------------------------------------------------------------------------
# Each entry holds the build, the cover group, the bin and the reason.
BIN_WAIVERS = [
]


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


def build_of(path):
    match = DATA_FILE.match(os.path.basename(path))
    return match.group(1) if match else None


def excluded(build, path, line, comment):
    if path not in SOURCES:
        try:
            with open(os.path.join(ROOT, path)) as handle:
                SOURCES[path] = handle.read().split("\n")
        except OSError:
            SOURCES[path] = []
    lines = SOURCES[path]
    number = int(line) if line and line.isdigit() else 0
    text = lines[number - 1] if 0 < number <= len(lines) else ""
    for entry in EXCLUDE:
        if entry[0] != build or entry[1] != path:
            continue
        if entry[2].startswith("function "):
            if in_function(lines, entry[2].split()[1], number):
                return entry
        elif entry[2] in text and entry[3] == comment:
            return entry
    return None


def in_function(lines, name, number):
    # from the function's own line to its endfunction
    header = re.compile(r"^\s*function\b.*\b%s\s*;" % re.escape(name))
    for first, text in enumerate(lines, 1):
        if header.match(text):
            for last in range(first, len(lines) + 1):
                if lines[last - 1].strip().startswith("endfunction"):
                    return first <= number <= last
    return False


def read(paths, errors):
    # Counts are summed by the record's key without its hierarchy, so that
    # each point is split into fields once.
    raw = collections.defaultdict(int)
    raw_top = collections.defaultdict(int)
    for path in paths:
        top = os.path.basename(path).startswith("cov-")
        with open(path, errors="replace") as handle:
            for number, text in enumerate(handle, 1):
                if text.startswith("C '"):
                    # points outside the RTL and the cover groups are skipped unread
                    if "\x02rtl/ut_" not in text and "\x02covergroup" not in text:
                        continue
                    match = RECORD.match(text.rstrip("\n"))
                    if match:
                        key = match.group(1)
                        if "\x02covergroup" not in key:
                            start = key.find("\x01h\x02")
                            if start >= 0:
                                stop = key.find("\x01", start + 1)
                                key = key[:start] + (key[stop:] if stop >= 0 else "")
                        raw[key] += int(match.group(2))
                        if top and "\x02covergroup" in key:
                            raw_top[key] += int(match.group(2))
                        continue
                if text.strip() and not text.startswith("#"):
                    errors.append("%s:%d is not a coverage record" % (os.path.basename(path), number))

    points = {}
    bins = {}
    top_bins = {}
    for record, count in raw.items():
        info = fields(record)
        kind = info.get("t", "")
        if kind == "covergroup":
            group = info.get("page", "").split("/", 1)[-1]
            name = info.get("h", "")
            key = (group, name[len(group) + 1:] if name.startswith(group + ".") else name)
            bins[key] = bins.get(key, 0) + count
            top_bins[key] = top_bins.get(key, 0) + raw_top.get(record, 0)
            continue
        unit = unit_of(info.get("f", ""))
        if unit is None or kind not in KINDS:
            continue
        key = (unit, kind, info.get("f"), info.get("l"), info.get("n"), info.get("o"),
               info.get("S", ""))
        points[key] = points.get(key, 0) + count
    return points, bins, top_bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def table(build, points, goal, out):
    # per-unit totals, excluded points apart
    totals = collections.defaultdict(lambda: [0, 0])
    missed = collections.defaultdict(list)
    used = set()
    hit_notes = set()
    errors = []
    for (unit, kind, path, line, column, comment, span), count in sorted(points.items()):
        entry = excluded(build, path, line, comment) if kind != "toggle" else None
        if entry:
            used.add(entry)
            if count and len(entry) > 5:
                hit_notes.add(entry)
            elif count:
                errors.append("%s:%s %s %s is excluded but was hit" % (path, line, kind, comment))
            continue
        totals[(unit, kind)][1] += 1
        if count:
            totals[(unit, kind)][0] += 1
        elif kind != "toggle":
            missed[unit].append("%s:%s %s %s" % (path, line, kind, comment))

    units = sorted({unit for unit, _kind in totals})
    for unit in UNITS:
        if unit not in units:
            errors.append("%s build: no coverage point of unit %s" % (build, unit))
    print("%s build" % build)
    print("%-8s %20s %20s %22s  %s" % ("unit", "lines", "branches", "toggles", "goal"))
    short = []
    for unit in units:
        row = []
        for kind in KINDS:
            hit, total = totals[(unit, kind)]
            if kind == "toggle" and not total:
                row.append("-")
                continue
            row.append("%6.1f %% (%d/%d)" % (percent(hit, total), hit, total))
        for kind in ("line", "branch"):
            if not totals[(unit, kind)][1]:
                errors.append("%s build: unit %s has no %s point" % (build, unit, kind))
        line_pct = percent(*totals[(unit, "line")])
        branch_pct = percent(*totals[(unit, "branch")])
        met = line_pct >= goal and branch_pct >= goal
        if not met:
            short.append(unit)
        print("%-8s %20s %20s %22s  %s" % (unit, row[0], row[1], row[2], "met" if met else "missed"))

    # uncovered lines and branches, one file per unit
    if out:
        os.makedirs(out, exist_ok=True)
        for unit in units:
            with open(os.path.join(out, "uncovered_%s_%s.txt" % (build, unit)), "w") as handle:
                handle.write("\n".join(missed[unit]) + ("\n" if missed[unit] else ""))
    return short, used, hit_notes, errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--out", default=None)
    parser.add_argument("--expect", type=int, default=0)
    parser.add_argument("--build", action="append", choices=BUILDS)
    parser.add_argument("--units-only", action="store_true")
    parser.add_argument("data")
    args = parser.parse_args()

    builds = args.build or list(BUILDS)
    paths = sorted(path for path in glob.glob(os.path.join(args.data, "*.dat"))
                   if (build_of(path) in builds or build_of(path) is None)
                   and not (args.units_only and not os.path.basename(path).startswith("unit_")))
    print("coverage data: %d runs%s" % (len(paths), " of %d" % args.expect if args.expect else ""))
    failed = []
    by_build = collections.defaultdict(list)
    for path in paths:
        build = build_of(path)
        if build is None:
            failed.append("%s names no build" % os.path.basename(path))
        else:
            by_build[build].append(path)

    # one table per build
    bins_of = {}
    top_of = {}
    used = set()
    hit_notes_all = set()
    seen_files = set()
    for build in builds:
        if not by_build[build]:
            failed.append("no coverage data of the %s build in %s" % (build, args.data))
            continue
        points, bins_of[build], top_of[build] = read(by_build[build], failed)
        seen_files |= {key[2] for key in points}
        short, build_used, build_hit, errors = table(build, points, args.goal, args.out)
        used |= build_used
        hit_notes_all |= build_hit
        failed += errors
        if short:
            failed.append("%s build: %s under %.0f %% of lines or branches"
                          % (build, ", ".join(short), args.goal))
        print()

    # exclusions with their reasons, and those gone stale
    for entry in EXCLUDE:
        if entry[0] not in builds:
            continue
        if entry in used:
            print("excluded %s %s '%s' %s: %s" % (entry[:3] + (entry[3] or "any",) + entry[4:5]))
            if entry in hit_notes_all:
                print("  hit, accepted: %s" % entry[5])
        elif args.units_only and entry[1] not in seen_files:
            print("not elaborated by a unit bench: %s %s '%s'" % tuple(entry[:3]))
        else:
            failed.append("exclusion matches no point: %s %s '%s' %s" % tuple(entry[:4]))
    print()

    # cover group bins, a count per build
    measured = [build for build in builds if build in bins_of]
    keys = sorted(set().union(*[set(bins_of[build]) for build in measured])) if measured else []
    if measured and not keys:
        failed.append("no cover group bin in the coverage data")
    if args.units_only:
        print("cover group bins of the unit benches, not checked without the top-level runs")
    # The second count of a build is that of its top-level runs alone.
    heads = []
    for build in measured:
        heads.append("%10s" % build)
        if not args.units_only:
            heads.append("%10s" % "top")
    print("%-50s %s" % ("cover group bin", " ".join(heads)))
    waived = set()
    top_missed = collections.defaultdict(list)
    for group, bin_name in keys:
        row = []
        for build in measured:
            if not args.units_only:
                top = top_of[build].get((group, bin_name))
                if top is not None and not top:
                    top_missed[build].append("%s %s" % (group, bin_name))
            count = bins_of[build].get((group, bin_name))
            waiver = next((entry for entry in BIN_WAIVERS
                           if entry[:3] == (build, group, bin_name)), None)
            if waiver:
                waived.add(waiver)
                if count:
                    failed.append("%s build: bin %s %s is waived but was hit" % (build, group, bin_name))
                row.append("%10s" % "waived")
            elif count is None:
                if not args.units_only:
                    failed.append("%s build: bin %s %s was not elaborated" % (build, group, bin_name))
                row.append("%10s" % "absent")
            else:
                if not count and not args.units_only:
                    failed.append("%s build: bin %s %s missed" % (build, group, bin_name))
                row.append("%10d" % count)
            if not args.units_only:
                top = top_of[build].get((group, bin_name))
                row.append("%10s" % ("-" if top is None else top))
        print("%-50s %s" % ("%s %s" % (group, bin_name), " ".join(row)))
    print()

    # Bins that only a unit bench reached are listed, not failed.
    for build in measured:
        if args.units_only:
            continue
        print("%s build: %d bins not hit by a top-level test%s" % (
            build, len(top_missed[build]), ":" if top_missed[build] else ""))
        for name in top_missed[build]:
            print("  %s" % name)
    for entry in BIN_WAIVERS:
        if entry[0] in measured and entry not in waived and not args.units_only:
            failed.append("bin waiver matches no bin: %s %s %s" % tuple(entry[:3]))

    if args.expect and len(paths) < args.expect:
        failed.append("%d of %d runs left no data" % (args.expect - len(paths), args.expect))
    for reason in failed:
        print("FAIL coverage: %s" % reason)
    if failed:
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
