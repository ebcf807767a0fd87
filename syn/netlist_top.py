#!/usr/bin/env python3
# ============================================================================
# netlist_top.py : file list of ut_top with unit netlists
# ============================================================================
# Each netlist is flattened onto the Liberty functions of its cells before
# Verilator reads it. With the platform's Verilog cell models, whose flops
# are UDP tables, three units of 95,000 cells gave 229 MB of C++, against
# 39 MB for ut_dec alone when flattened. A unit parameter that the netlist no
# longer has is declared again with its synthesized value. The list fails
# when an instance of ut_top could need another netlist than the one
# synthesized.

import argparse
import glob
import os
import re
import subprocess
import sys

from netlist_x import box_modules, write_ram_models

PARAM_RE = re.compile(r"^\s*parameter\s+([A-Z_][A-Z0-9_]*)\s*=\s*(\d+)")
DEFINES_RE = re.compile(r"^\s*module\s+([A-Za-z_][A-Za-z0-9_$]*)\b")


def fail(reason):
    print("FAIL netlist-top: " + reason)
    sys.exit(1)


def unit_files(rtl, files, unit):
    """RTL files used by one unit alone, found from module instances."""
    defined = {}
    uses = {}
    for name in files:
        text = re.sub(r"//.*", "", open(os.path.join(rtl, name)).read())
        for module in re.findall(r"^\s*module\s+(\w+)", text, re.M):
            defined[module] = name
        uses[name] = set(re.findall(r"^\s*(ut_\w+)\s*(?:#|\w+\s*\()", text, re.M))
    used = set()
    todo = [unit]
    while todo:
        module = todo.pop()
        if module in used or module not in defined:
            continue
        used.add(module)
        todo.extend(uses[defined[module]])
    return {defined[module] for module in used}, uses, defined


def parameter_used(rtl, unit, name):
    """True when the unit's top file uses the parameter beyond its declaration."""
    with open(os.path.join(rtl, unit + ".v")) as handle:
        text = re.sub(r"//.*", "", handle.read())
    return len(re.findall(r"\b{}\b".format(name), text)) > 1


def build_count(rtl, build, name):
    with open(os.path.join(rtl, "include", build, "ut_build.vh")) as handle:
        for line in handle:
            match = re.match(r"^\s*localparam\s+{}\s*=\s*(\d+)".format(name), line)
            if match:
                return int(match.group(1))
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--syn-work", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--liberty", required=True)
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    units = args.units.split()
    os.makedirs(args.out, exist_ok=True)

    # RTL file list of the build
    listing = os.path.join(args.rtl, args.build + ".f")
    entries = [line.strip() for line in open(listing) if line.strip()]
    files = [os.path.basename(entry) for entry in entries if entry.endswith(".v")]
    # A unit's files leave the list unless RTL that stays needs them.
    removed = set()
    for unit in units:
        own, uses, defined = unit_files(args.rtl, files, unit)
        removed |= own
    seen = set()
    todo = ["ut_top"]
    while todo:
        module = todo.pop()
        if module in seen or module not in defined or module in units:
            continue
        seen.add(module)
        todo.extend(uses[defined[module]])
    needed = {defined[module] for module in seen}
    kept = [name for name in files if name not in removed or name in needed]

    # Unit netlists on the cells' Liberty functions
    libraries = sorted(path for path in glob.glob(os.path.join(args.liberty, "*_RVT_TT_*"))
                       if "FAKE" not in path)
    if not libraries:
        fail("no standard cell Liberty in " + args.liberty)
    netlists = []
    boxes = {}
    for unit in units:
        netlist = os.path.join(args.syn_work, "results", "asap7", unit, args.build, "1_2_yosys.v")
        if not os.path.exists(netlist):
            fail("no netlist of {} ({}), run make synth-{} SYN_BUILD={}".format(
                unit, args.build, unit, args.build))
        params = {}
        with open(os.path.join(args.rtl, unit + ".v")) as handle:
            for line in handle:
                match = PARAM_RE.match(line)
                if match:
                    params[match.group(1)] = match.group(2)
        # One netlist serves every instance only if the value cannot differ.
        for name, value in params.items():
            if not parameter_used(args.rtl, unit, name):
                continue
            if name == "FEED" and value == "0" and build_count(args.rtl, args.build, "UT_FEEDS") == 1:
                continue
            fail("{} needs one netlist per {} value".format(unit, name))
        boxes_file = os.path.join(args.syn_work, "objects", "asap7", unit, args.build, "ram_boxes.v")
        flat = os.path.join(args.out, unit + "_flat.v")
        if not os.path.exists(flat) or os.path.getmtime(flat) < os.path.getmtime(netlist):
            script = "read_liberty -ignore_miss_func {}; {}read_verilog {}; hierarchy -top {}; " \
                     "flatten; opt_clean; write_verilog -noattr {}".format(
                         " ".join(libraries),
                         "read_verilog -lib {}; ".format(boxes_file) if os.path.exists(boxes_file) else "",
                         netlist, unit, flat + ".tmp")
            log = os.path.join(args.out, unit + "_flat.log")
            with open(log, "w") as handle:
                result = subprocess.run([args.yosys, "-q", "-p", script], stdout=handle,
                                        stderr=subprocess.STDOUT)
            if result.returncode != 0:
                fail("flattening {} failed, see {}".format(unit, log))
            os.replace(flat + ".tmp", flat)
        copy = os.path.join(args.out, unit + "_netlist.v")
        header = re.compile(r"^module {}\(".format(re.escape(unit)))
        found = False
        in_header = False
        with open(flat) as source, open(copy, "w") as target:
            for line in source:
                target.write(line)
                if not found and header.match(line):
                    in_header = True
                if in_header and line.rstrip().endswith(");"):
                    in_header = False
                    found = True
                    for name, value in sorted(params.items()):
                        target.write("  parameter {} = {};\n".format(name, value))
        if not found:
            fail("no module {} in {}".format(unit, netlist))
        netlists.append(copy)
        try:
            for box in box_modules(boxes_file):
                boxes[box["name"]] = box
        except ValueError as error:
            fail(str(error))

    rams = os.path.join(args.out, "ram_models.v")
    write_ram_models(rams, [boxes[name] for name in sorted(boxes)])
    with open(os.path.join(args.out, "gl.f"), "w") as handle:
        for entry in entries:
            if entry.startswith("+"):
                handle.write(entry.replace("rtl/", os.path.abspath(args.rtl) + "/") + "\n")
        for name in kept:
            handle.write(os.path.join(os.path.abspath(args.rtl), name) + "\n")
        for path in netlists + [rams]:
            handle.write(os.path.abspath(path) + "\n")
    print("netlist-top {}: {} as netlists, {} RAM shapes".format(args.build, " ".join(units),
                                                                  len(boxes)))


if __name__ == "__main__":
    main()
