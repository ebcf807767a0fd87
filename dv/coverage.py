#!/usr/bin/env python3
# ============================================================================
# coverage.py : per-unit table from Verilator coverage data
# ============================================================================
"""Merge Verilator coverage files and print one table per build.

  coverage.py [--goal PERCENT] [--out DIR] [--build NAME] [--units-only] [--name NAME] DATA ...

DATA is a data file that a run must have left, or a folder whose files are
all read. Within a build a point counts as hit when any of its runs hit it, whichever
hierarchy it was seen in, so unit benches and top-level runs add up. Each
build must meet the goal for every unit on its own, and every cover group bin
must be hit in every build measured unless it is waived below. Each bin is
also counted over the top-level runs alone, and the bins that only a unit
bench reached are listed without failing the check. With --units-only the
data holds the unit benches alone, so the bins are printed but not checked,
and an exclusion of a module that no bench elaborates is printed as such.
The verdict is one line per build, PASS NAME-BUILD or FAIL NAME-BUILD with
each reason.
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
KINDS = ("line", "branch")
UNITS = ("arb", "book", "dec", "host", "parse", "risk", "rxmac", "sched", "shared", "time", "trg", "txb")
BUILDS = ("quote", "spread")
DATA_FILE = re.compile(r"^(?:unit|top)_(quote|spread)_")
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
        top = os.path.basename(path).startswith("top_")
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
        entry = excluded(build, path, line, comment)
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
        else:
            missed[unit].append("%s:%s %s %s" % (path, line, kind, comment))

    units = sorted({unit for unit, _kind in totals})
    for unit in UNITS:
        if unit not in units:
            errors.append("no coverage point of unit %s" % unit)
    print("%s build" % build)
    print("%-8s %20s %20s  %s" % ("unit", "lines", "branches", "goal"))
    short = []
    for unit in units:
        row = []
        for kind in KINDS:
            hit, total = totals[(unit, kind)]
            row.append("%6.1f %% (%d/%d)" % (percent(hit, total), hit, total))
        for kind in ("line", "branch"):
            if not totals[(unit, kind)][1]:
                errors.append("unit %s has no %s point" % (unit, kind))
        line_pct = percent(*totals[(unit, "line")])
        branch_pct = percent(*totals[(unit, "branch")])
        met = line_pct >= goal and branch_pct >= goal
        if not met:
            short.append(unit)
        print("%-8s %20s %20s  %s" % (unit, row[0], row[1], "met" if met else "missed"))

    # uncovered lines and branches, one file per unit
    if out:
        os.makedirs(out, exist_ok=True)
        for unit in units:
            with open(os.path.join(out, "uncovered_%s_%s.txt" % (build, unit)), "w") as handle:
                handle.write("\n".join(missed[unit]) + ("\n" if missed[unit] else ""))
    return short, used, hit_notes, errors


def data_paths(items, builds, units_only, failed):
    # Files named on the command line must exist, folders give what they hold.
    paths = []
    for item in items:
        if os.path.isdir(item):
            found = sorted(glob.glob(os.path.join(item, "*.dat")))
        elif os.path.isfile(item):
            found = [item]
        else:
            failed[build_of(item)].append("%s left no data" % os.path.basename(item))
            continue
        for path in found:
            if build_of(path) not in builds and build_of(path) is not None:
                continue
            if units_only and not os.path.basename(path).startswith("unit_"):
                continue
            paths.append(path)
    return paths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--out", default=None)
    parser.add_argument("--build", action="append", choices=BUILDS)
    parser.add_argument("--units-only", action="store_true")
    parser.add_argument("--name", default="coverage")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    # reasons to fail, by build (None for the whole check)
    failed = collections.defaultdict(list)
    builds = args.build or list(BUILDS)
    paths = data_paths(args.data, builds, args.units_only, failed)
    missing = sum(len(reasons) for reasons in failed.values())
    print("coverage data: %d runs%s" % (len(paths), ", %d left none" % missing if missing else ""))
    by_build = collections.defaultdict(list)
    for path in paths:
        build = build_of(path)
        if build is None:
            failed[None].append("%s names no build" % os.path.basename(path))
        else:
            by_build[build].append(path)

    # one table per build
    bins_of = {}
    top_of = {}
    used = set()
    hit_notes_all = set()
    seen_files = set()
    summary = {}
    for build in builds:
        if not by_build[build]:
            failed[build].append("no coverage data of the %s build" % build)
            continue
        errors = []
        points, bins_of[build], top_of[build] = read(by_build[build], errors)
        seen_files |= {key[2] for key in points}
        short, build_used, build_hit, table_errors = table(build, points, args.goal, args.out)
        used |= build_used
        hit_notes_all |= build_hit
        failed[build] += errors + table_errors
        if short:
            failed[build].append("%s under %.0f %% of lines or branches" % (", ".join(short), args.goal))
        summary[build] = "%d runs" % len(by_build[build])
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
        elif entry[0] in bins_of:
            failed[entry[0]].append("exclusion matches no point: %s '%s' %s" % tuple(entry[1:4]))
    print()

    # cover group bins, a count per build
    measured = [build for build in builds if build in bins_of]
    keys = sorted(set().union(*[set(bins_of[build]) for build in measured])) if measured else []
    if measured and not keys:
        failed[None].append("no cover group bin in the coverage data")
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
    bins_hit = collections.Counter()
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
                    failed[build].append("bin %s %s is waived but was hit" % (group, bin_name))
                row.append("%10s" % "waived")
            elif count is None:
                if not args.units_only:
                    failed[build].append("bin %s %s was not elaborated" % (group, bin_name))
                row.append("%10s" % "absent")
            else:
                if count:
                    bins_hit[build] += 1
                elif not args.units_only:
                    failed[build].append("bin %s %s missed" % (group, bin_name))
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
            failed[entry[0]].append("bin waiver matches no bin: %s %s" % tuple(entry[1:3]))
    print()

    # one verdict line per build
    for build in builds:
        for reason in failed[build]:
            print("FAIL %s-%s: %s" % (args.name, build, reason))
        if not failed[build]:
            bins = "bins printed, not checked" if args.units_only else "%d bins hit" % bins_hit[build]
            print("PASS %s-%s: %s, every unit at %.0f %% of lines and branches, %s"
                  % (args.name, build, summary[build], args.goal, bins))
    for reason in failed[None]:
        print("FAIL %s: %s" % (args.name, reason))
    return 1 if any(failed.values()) else 0


if __name__ == "__main__":
    sys.exit(main())
