#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout figures of one unit from the flow's reports
# ============================================================================

import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
NUMBER = r"(-?[0-9.]+(?:e[-+]?[0-9]+)?)"
CORNER_LINE = re.compile(
    r"^corner (\S+) +setup_ws {0} setup_tns {0} hold_ws {0} hold_tns {0} power_mw {0}$".format(NUMBER))
AREA_LINE = re.compile(
    r"^area std_um2 {0} macro_um2 {0} core_um2 {0} util_pct {0}$".format(NUMBER))
STEP_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")


def fail(message):
    print("FAIL pnr report: " + message)
    sys.exit(1)


def read_lines(path):
    try:
        with open(path) as handle:
            return [line.rstrip("\n") for line in handle if line.strip()]
    except OSError as error:
        fail("cannot read {} ({})".format(path, error.strerror))


def main():
    if len(sys.argv) != 4:
        fail("usage: pnr_report.py WORK_HOME UNIT BUILD")
    work, unit, build = sys.argv[1:]
    reports = "{}/reports/asap7/{}/{}".format(work, unit, build)
    logs = "{}/logs/asap7/{}/{}".format(work, unit, build)

    # Slack and power per corner, area
    corners = {}
    area = None
    for line in read_lines(reports + "/6_corners.rpt"):
        match = CORNER_LINE.match(line)
        if match:
            corners[match.group(1)] = [float(value) for value in match.groups()[1:]]
            continue
        match = AREA_LINE.match(line)
        if match:
            area = [float(value) for value in match.groups()]
            continue
        fail("unparsed line in 6_corners.rpt: " + line)
    for corner in CORNERS:
        if corner not in corners:
            fail("no figures for corner " + corner)
    if area is None:
        fail("no area line in 6_corners.rpt")

    # Router violations
    try:
        with open(logs + "/5_2_route.json") as handle:
            route = json.load(handle)
    except (OSError, ValueError) as error:
        fail("cannot read 5_2_route.json ({})".format(error))
    if "detailedroute__route__drc_errors" not in route:
        fail("5_2_route.json has no DRC count")
    drc = int(route["detailedroute__route__drc_errors"])

    # Run time and peak memory of the flow steps
    seconds = 0.0
    peak_kb = 0
    steps = 0
    for path in sorted(glob.glob(logs + "/[1-6]_*.log")):
        if os.path.basename(path).count(".") > 1:
            continue
        for line in read_lines(path):
            match = STEP_LINE.match(line)
            if match:
                hours, minutes, secs, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak_kb = max(peak_kb, int(memory))
                steps += 1
    if steps == 0:
        fail("no step times in " + logs)

    # Summary
    print("{:<12} {:<7} {:>6} {:>9} {:>9} {:>9} {:>9} {:>9}".format(
        "unit", "build", "corner", "setup_ws", "setup_tns", "hold_ws", "hold_tns", "power_mw"))
    for corner in CORNERS:
        setup_ws, setup_tns, hold_ws, hold_tns, power = corners[corner]
        print("{:<12} {:<7} {:>6} {:>9.1f} {:>9.1f} {:>9.1f} {:>9.1f} {:>9.3f}".format(
            unit, build, corner, setup_ws, setup_tns, hold_ws, hold_tns, power))
    std_area, macro_area, core_area, utilisation = area
    print("{:<12} {:<7} cell area {:.1f} um2, macro area {:.1f} um2, core {:.1f} um2, "
          "utilisation {:.1f} %, DRC {}".format(
              unit, build, std_area, macro_area, core_area, utilisation, drc))
    print("{:<12} {:<7} {} flow steps in {:.0f} min, peak memory {:.1f} GB".format(
        unit, build, steps, seconds / 60, peak_kb / 1024 / 1024))

    failed = [corner for corner in CORNERS if min(corners[corner][0], corners[corner][2]) < 0]
    if failed or drc:
        print("FAIL pnr-{}-{}: negative slack at {} or {} DRC".format(
            unit, build, " ".join(failed) or "no corner", drc))
        sys.exit(1)
    print("PASS pnr-{}-{}".format(unit, build))


if __name__ == "__main__":
    main()
