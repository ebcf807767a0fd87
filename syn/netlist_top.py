#!/usr/bin/env python3
# ============================================================================
# netlist_top.py : file list of ut_top with unit netlists
# ============================================================================
# Each netlist is flattened onto the Liberty functions of its cells before
# Verilator reads it. With the platform's Verilog cell models, whose flops
# are UDP tables, three units of 95,000 cells gave 229 MB of C++, against
# 39 MB for ut_dec alone when flattened.
#
# A unit is replaced by a wrapper of its own name. An instance whose
# parameters equal the synthesized values takes the netlist, and any other
# instance keeps the unit's RTL, renamed. The synthesized values are the RTL
# defaults with the unit's top parameters from the flow config. Each wrapper
# prints at time 0 which of the two it holds, so the run log shows the
# instances that ran as netlists.

import argparse
import glob
import os
import re
import subprocess
import sys

from netlist_x import box_modules, module_ports, write_ram_models

PARAM_RE = re.compile(r"^\s*parameter\s+([A-Z_][A-Z0-9_]*)\s*=\s*(\d+)")


def fail(reason):
    print("FAIL netlist-top: " + reason)
    sys.exit(1)


def unit_parameters(rtl, unit):
    """Parameters of the unit's top module with their default values.

    A module may declare its parameters in the body, after the include files,
    so the whole module is read. Defaults that are not plain numbers name the
    build's localparams and are left to the RTL.
    """
    params = []
    with open(os.path.join(rtl, unit + ".v")) as handle:
        for line in handle:
            match = PARAM_RE.match(line)
            if match:
                params.append((match.group(1), int(match.group(2))))
            if re.match(r"^\s*endmodule", line):
                break
    return params


def parameter_used(rtl, unit, name):
    """True when the unit's top file uses the parameter beyond its declaration."""
    with open(os.path.join(rtl, unit + ".v")) as handle:
        text = re.sub(r"//.*", "", handle.read())
    return len(re.findall(r"\b{}\b".format(name), text)) > 1


def top_parameters(config, rtl, build, unit):
    """Top parameters that the flow config sets for one unit's synthesis."""
    goal = "netlist-top-params"
    command = ["make", "-s", "--no-print-directory", "-f", config,
               "DESIGN_CONFIG=" + config, "UNIT=" + unit, "UT_BUILD=" + build,
               "UT_RTL=" + rtl, "UT_RAM_MACROS=0",
               "--eval", goal + ": ; @echo $(VERILOG_TOP_PARAMS)", goal]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            universal_newlines=True)
    if result.returncode != 0:
        fail("reading the top parameters of {} from {}: {}".format(unit, config,
                                                                    result.stdout.strip()))
    words = result.stdout.split()
    if len(words) % 2:
        fail("odd top parameter list for {}: {}".format(unit, result.stdout.strip()))
    values = {}
    for index in range(0, len(words), 2):
        if not words[index + 1].isdigit():
            fail("top parameter {} of {} is not a number".format(words[index], unit))
        values[words[index]] = int(words[index + 1])
    return values


def rename_module(source, target, old, new):
    """Copy a Verilog file with one module declaration renamed."""
    pattern = re.compile(r"^(\s*module\s+){}\b".format(re.escape(old)))
    found = False
    with open(source) as reader, open(target, "w") as writer:
        for line in reader:
            if not found and pattern.match(line):
                line = pattern.sub(r"\g<1>" + new, line, count=1)
                found = True
            writer.write(line)
    return found


def write_wrapper(path, unit, params, synthesized, compared, ports):
    """Module of the unit's name that picks the netlist or the RTL per instance."""
    lines = ["module {} #(".format(unit)]
    lines.append(",\n".join("    parameter {} = {}".format(name, value)
                            for name, value in params))
    lines.append(") (")
    lines.append(",\n".join("    " + name for _, name, _ in ports))
    lines.append(");")
    lines.append("")
    for direction, name, width in ports:
        vector = "[{}:0] ".format(width - 1) if width > 1 else ""
        lines.append("  {} {}{};".format(direction, vector, name))
    lines.append("")
    pins = ",\n".join("        .{0}({0})".format(name) for _, name, _ in ports)
    condition = " && ".join("({} == {})".format(name, synthesized[name]) for name in compared)
    lines.append("  generate")
    lines.append("    if ({}) begin : g_netlist".format(condition or "1"))
    lines.append("      initial $display(\"netlist-top: {} netlist at %m\");".format(unit))
    lines.append("      {}_netlist u_unit (".format(unit))
    lines.append(pins)
    lines.append("      );")
    lines.append("    end else begin : g_rtl")
    lines.append("      initial $display(\"netlist-top: {} RTL at %m\");".format(unit))
    if params:
        overrides = ", ".join(".{0}({0})".format(name) for name, _ in params)
        lines.append("      {}_rtl #({}) u_unit (".format(unit, overrides))
    else:
        lines.append("      {}_rtl u_unit (".format(unit))
    lines.append(pins)
    lines.append("      );")
    lines.append("    end")
    lines.append("  endgenerate")
    lines.append("")
    lines.append("endmodule")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--syn-work", required=True)
    parser.add_argument("--unit-work", action="append", default=[],
                        help="UNIT=FOLDER, a synthesis work folder for one unit")
    parser.add_argument("--config", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--liberty", required=True)
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    units = args.units.split()
    rtl = os.path.abspath(args.rtl)
    config = os.path.abspath(args.config)
    os.makedirs(args.out, exist_ok=True)
    work = {}
    for entry in args.unit_work:
        unit, _, folder = entry.partition("=")
        if not folder:
            fail("--unit-work takes UNIT=FOLDER, not " + entry)
        work[unit] = folder

    listing = os.path.join(rtl, args.build + ".f")
    entries = [line.strip() for line in open(listing) if line.strip()]
    files = [os.path.basename(entry) for entry in entries if entry.endswith(".v")]
    for unit in units:
        if unit + ".v" not in files:
            fail("{} is not in {}".format(unit, listing))

    libraries = sorted(path for path in glob.glob(os.path.join(args.liberty, "*_RVT_TT_*"))
                       if "FAKE" not in path)
    if not libraries:
        fail("no standard cell Liberty in " + args.liberty)

    # Netlist, renamed RTL and wrapper of each unit
    replaced = {}
    boxes = {}
    for unit in units:
        syn_work = work.get(unit, args.syn_work)
        netlist = os.path.join(syn_work, "results", "asap7", unit, args.build, "1_2_yosys.v")
        if not os.path.exists(netlist):
            fail("no netlist of {} ({}), run make synth-{} SYN_BUILD={}".format(
                unit, args.build, unit, args.build))
        boxes_file = os.path.join(syn_work, "objects", "asap7", unit, args.build, "ram_boxes.v")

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

        ports = module_ports(flat, unit)
        if not ports:
            fail("no module {} in {}".format(unit, netlist))
        gate = os.path.join(args.out, unit + "_netlist.v")
        rename_module(flat, gate, unit, unit + "_netlist")
        source = os.path.join(args.out, unit + "_rtl.v")
        if not rename_module(os.path.join(rtl, unit + ".v"), source, unit, unit + "_rtl"):
            fail("no module {} in {}.v".format(unit, unit))

        params = unit_parameters(rtl, unit)
        synthesized = dict(params)
        for name, value in top_parameters(config, rtl, args.build, unit).items():
            if name not in synthesized:
                fail("the flow sets {} on {}, which has no such parameter".format(name, unit))
            synthesized[name] = value
        compared = [name for name, _ in params if parameter_used(rtl, unit, name)]
        wrapper = os.path.join(args.out, unit + "_select.v")
        write_wrapper(wrapper, unit, params, synthesized, compared, ports)
        replaced[unit + ".v"] = [source, gate, wrapper]
        where = " and ".join("{} = {}".format(name, synthesized[name]) for name in compared)
        print("netlist-top {}: {} from {}, netlist {}".format(
            args.build, unit, syn_work, "where " + where if where else "at every instance"))

        try:
            for box in box_modules(boxes_file):
                boxes[box["name"]] = box
        except ValueError as error:
            fail(str(error))

    # File list: the build's RTL with each unit file swapped for its three
    rams = os.path.join(args.out, "ram_models.v")
    write_ram_models(rams, [boxes[name] for name in sorted(boxes)])
    with open(os.path.join(args.out, "gl.f"), "w") as handle:
        for entry in entries:
            if entry.startswith("+"):
                handle.write(entry.replace("rtl/", rtl + "/") + "\n")
        for name in files:
            for path in replaced.get(name, [os.path.join(rtl, name)]):
                handle.write(os.path.abspath(path) + "\n")
        handle.write(os.path.abspath(rams) + "\n")
    print("netlist-top {}: {} with netlists, {} RAM shapes".format(args.build, " ".join(units),
                                                                   len(boxes)))


if __name__ == "__main__":
    main()
