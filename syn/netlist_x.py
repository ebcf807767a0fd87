#!/usr/bin/env python3
# ============================================================================
# netlist_x.py : unit netlist from X through reset in Icarus
# ============================================================================
# Every input is held at 0 and rst_n is released between two clock edges, as
# the reset synchronizer releases it. Flops without reset and RAM contents
# stay X, so a control output that depends on them shows up as X.

import argparse
import os
import re
import subprocess
import sys

from syn_table import read_table

RESET_CYCLES = 4
CHECK_CYCLES = 8
HALF_PERIOD_NS = 1.5515

PORT_RE = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_][A-Za-z0-9_]*)\s*;")
MODULE_RE = re.compile(r"^\s*module\s+(\S+?)\s*\(")


def fail(unit, build, reason):
    print("FAIL netlist-x {} {}: {}".format(build, unit, reason))
    sys.exit(1)


def module_ports(path, name):
    """Ports of one module of a Yosys netlist, in declaration order."""
    ports = []
    inside = False
    with open(path) as handle:
        for line in handle:
            if not inside:
                match = MODULE_RE.match(line)
                if match and match.group(1) == name:
                    inside = True
                continue
            if line.strip().startswith("endmodule"):
                break
            match = PORT_RE.match(line)
            if match:
                high = int(match.group(2)) if match.group(2) else 0
                low = int(match.group(3)) if match.group(3) else 0
                ports.append((match.group(1), match.group(4), abs(high - low) + 1))
    return ports if inside else None


def box_modules(path):
    """RAM shapes boxed in synthesis: name, kind, width, address width, depth."""
    boxes = []
    if not os.path.exists(path):
        return boxes
    current = None
    with open(path) as handle:
        for line in handle:
            match = MODULE_RE.match(line)
            if match:
                name = match.group(1)
                shape = re.match(r"(ut_ram_1p|ut_ram_1r1w)_(\d+)x(\d+)", name)
                if shape is None:
                    raise ValueError("unknown RAM box " + name)
                current = {"name": name, "kind": shape.group(1), "depth": int(shape.group(2)),
                           "width": int(shape.group(3)), "addr_w": None}
                boxes.append(current)
                continue
            match = PORT_RE.match(line)
            if match and current is not None and match.group(4) in ("addr_i", "raddr_i"):
                high = int(match.group(2)) if match.group(2) else 0
                current["addr_w"] = high + 1
    for box in boxes:
        if box["addr_w"] is None:
            raise ValueError("no address port on RAM box " + box["name"])
    return boxes


def write_ram_models(path, boxes):
    """Each box shape maps onto the RAM wrapper's own RTL."""
    with open(path, "w") as handle:
        handle.write("// RAM box shapes mapped onto the RAM wrapper RTL\n")
        for box in boxes:
            params = ".WIDTH({}), .DEPTH({}), .ADDR_W({})".format(box["width"], box["depth"],
                                                                box["addr_w"])
            if box["kind"] == "ut_ram_1p":
                pins = ["clk", "en_i", "we_i", "addr_i", "wdata_i", "rdata_o"]
                decls = ["input clk", "input en_i", "input we_i",
                         "input [{}:0] addr_i".format(box["addr_w"] - 1)]
            else:
                pins = ["clk", "re_i", "raddr_i", "rdata_o", "we_i", "waddr_i", "wdata_i"]
                decls = ["input clk", "input re_i", "input [{}:0] raddr_i".format(box["addr_w"] - 1),
                         "input we_i", "input [{}:0] waddr_i".format(box["addr_w"] - 1)]
            decls += ["input [{}:0] wdata_i".format(box["width"] - 1),
                      "output [{}:0] rdata_o".format(box["width"] - 1)]
            handle.write("module {} ({});\n".format(box["name"], ", ".join(pins)))
            for decl in decls:
                handle.write("  {};\n".format(decl))
            handle.write("  {} #({}) u_ram ({});\n".format(
                box["kind"], params, ", ".join(".{0}({0})".format(pin) for pin in pins)))
            handle.write("endmodule\n")


def write_testbench(path, unit, ports, controls):
    lines = ["`timescale 1ns / 1ps", "module ut_netlist_x_tb;", ""]
    lines.append("  reg clk = 1'b0;")
    lines.append("  reg rst_n = 1'b0;")
    lines.append("  integer cycle;")
    lines.append("  integer unknown = 0;")
    for direction, name, width in ports:
        if name in ("clk", "rst_n"):
            continue
        kind = "reg " if direction == "input" else "wire"
        init = " = {}'d0".format(width) if direction == "input" else ""
        lines.append("  {} [{}:0] {}{};".format(kind, width - 1, name, init))
    lines.append("")
    lines.append("  always #{} clk = ~clk;".format(HALF_PERIOD_NS))
    lines.append("")
    lines.append("  {} u_dut (".format(unit))
    lines.append(",\n".join("      .{0}({0})".format(name) for _, name, _ in ports))
    lines.append("  );")
    lines.append("")
    lines.append("  task check;")
    lines.append("    input integer phase;")
    lines.append("    begin")
    for name in controls:
        lines.append("      if (^{0} === 1'bx) begin".format(name))
        lines.append("        $display(\"XOUT %0d {0} %b\", phase, {0});".format(name))
        lines.append("        unknown = unknown + 1;")
        lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")
    lines.append("  initial begin")
    lines.append("    repeat ({}) @(posedge clk);".format(RESET_CYCLES))
    lines.append("    @(negedge clk);")
    lines.append("    check(-1);")
    lines.append("    rst_n = 1'b1;")
    lines.append("    for (cycle = 0; cycle < {}; cycle = cycle + 1) begin".format(CHECK_CYCLES))
    lines.append("      @(negedge clk);")
    lines.append("      check(cycle);")
    lines.append("    end")
    lines.append("    $display(\"RESULT %0d\", unknown);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def run(command, log, timeout):
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return "time-out after {} s".format(timeout)
    return None if result.returncode == 0 else "exit code {}".format(result.returncode)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--boxes", required=True)
    parser.add_argument("--controls", required=True)
    parser.add_argument("--cells", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()
    unit, build = args.unit, args.build

    # Inputs of the check
    if not os.path.exists(args.netlist):
        fail(unit, build, "no netlist {} (run make synth-{} SYN_BUILD={})".format(
            args.netlist, unit, build))
    models = sorted(os.path.join(args.cells, name) for name in os.listdir(args.cells)
                    if "RVT" in name and name.endswith(".v"))
    empty = os.path.join(args.cells, "empty.v")
    if not models or not os.path.exists(empty):
        fail(unit, build, "no standard cell models in " + args.cells)
    try:
        controls = read_table(args.controls).get(unit, "").split()
        boxes = box_modules(args.boxes)
    except ValueError as error:
        fail(unit, build, str(error))
    if not controls:
        fail(unit, build, "no control outputs listed in " + args.controls)
    ports = module_ports(args.netlist, unit)
    if ports is None:
        fail(unit, build, "no module {} in {}".format(unit, args.netlist))
    names = {name: direction for direction, name, _ in ports}
    for name in ("clk", "rst_n"):
        if names.get(name) != "input":
            fail(unit, build, "no input " + name)
    missing = [name for name in controls if names.get(name) != "output"]
    if missing:
        fail(unit, build, "listed outputs not on the unit: " + " ".join(missing))

    # Testbench, RAM models and simulation
    os.makedirs(args.work, exist_ok=True)
    bench = os.path.join(args.work, "tb.v")
    rams = os.path.join(args.work, "ram_models.v")
    write_testbench(bench, unit, ports, controls)
    write_ram_models(rams, boxes)
    sources = [bench, args.netlist, rams, os.path.join(args.rtl, "ut_ram_1p.v"),
               os.path.join(args.rtl, "ut_ram_1r1w.v")] + models + [empty]
    image = os.path.join(args.work, "tb.vvp")
    error = run(["iverilog", "-g2005", "-s", "ut_netlist_x_tb", "-o", image] + sources,
                os.path.join(args.work, "iverilog.log"), args.timeout)
    if error:
        fail(unit, build, "iverilog {}, see {}/iverilog.log".format(error, args.work))
    log = os.path.join(args.work, "vvp.log")
    error = run(["vvp", "-n", image], log, args.timeout)
    if error:
        fail(unit, build, "vvp {}, see {}".format(error, log))

    # Verdict
    unknown = []
    result = None
    with open(log) as handle:
        for line in handle:
            fields = line.split()
            if fields[:1] == ["XOUT"]:
                unknown.append((int(fields[1]), fields[2]))
            elif fields[:1] == ["RESULT"]:
                result = int(fields[1])
    if result is None or result != len(unknown):
        fail(unit, build, "no verdict in " + log)
    if unknown:
        first = {}
        for phase, name in unknown:
            first.setdefault(name, phase)
        detail = ", ".join("{} ({})".format(name, "in reset" if phase < 0 else
                                             "cycle {} after reset".format(phase))
                           for name, phase in sorted(first.items()))
        fail(unit, build, "X on " + detail)
    print("PASS netlist-x {} {}: {} control outputs known in reset and {} cycles after, {} RAM "
          "shapes".format(build, unit, len(controls), CHECK_CYCLES, len(boxes)))


if __name__ == "__main__":
    main()
