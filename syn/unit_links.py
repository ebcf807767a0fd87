#!/usr/bin/env python3
# ============================================================================
# unit_links.py : flop check on every connection between units
# ============================================================================
# Reads the Yosys JSON of ut_top elaborated with its hierarchy kept. A unit
# input must be driven by a flop, a synchronous RAM read, a constant or a
# block input. Any other input must be listed in unit_links.tsv, and its path
# is timed from the port slack of both units' synthesis runs.

import json
import os
import sys

from syn_table import read_table

PERIOD = 3103.0
UNIT_BUDGET = 0.8 * PERIOD
UNITS = ("ut_rxmac", "ut_parse", "ut_arb", "ut_dec", "ut_book", "ut_trg", "ut_risk",
         "ut_sched", "ut_txb", "ut_host", "ut_host_rx", "ut_host_tx", "ut_time")
REGISTERED_CELLS = ("ut_rst_sync",)
FLOPS = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff",
         "$aldffe", "$dffsr", "$dffsre", "$ff"}


def base_type(cell_type):
    return cell_type if cell_type.startswith("$") else cell_type.split("$")[0]


def bit_name(port, width, index):
    return port if width == 1 else "{}[{}]".format(port, index)


class Module:
    def __init__(self, name, body):
        self.name = name
        self.cells = body.get("cells", {})
        self.drivers = {}
        self.port_bits = {}
        for port, info in body.get("ports", {}).items():
            self.port_bits[port] = info["bits"]
            if info["direction"] == "input":
                for index, bit in enumerate(info["bits"]):
                    self.drivers[bit] = ("input", port, index)
        for cell_name, cell in self.cells.items():
            directions = cell.get("port_directions", {})
            for port, bits in cell["connections"].items():
                if directions.get(port) == "output":
                    for index, bit in enumerate(bits):
                        self.drivers[bit] = ("cell", cell_name, port, index)


class Design:
    def __init__(self, path):
        with open(path) as handle:
            body = json.load(handle)["modules"]
        self.modules = {name: Module(name, module) for name, module in body.items()}
        self.memo = {}

    def registered(self, module, bit):
        """True when the bit is a flop output, a synchronous read or a constant."""
        if isinstance(bit, str):
            return True
        key = (module.name, bit)
        if key in self.memo:
            return self.memo[key]
        self.memo[key] = False
        driver = module.drivers.get(bit)
        result = False
        if driver is not None and driver[0] == "cell":
            cell = module.cells[driver[1]]
            cell_type = cell["type"]
            if cell_type in FLOPS:
                result = driver[2] == "Q"
            elif cell_type == "$memrd_v2":
                result = cell["parameters"].get("CLK_ENABLE", "0").strip("0") != ""
            elif cell_type in self.modules:
                child = self.modules[cell_type]
                result = self.registered(child, child.port_bits[driver[2]][driver[3]])
        self.memo[key] = result
        return result


class PortSlack:
    """Port slack of each unit's own synthesis run at the slow corner."""

    def __init__(self, reports, build):
        self.reports = reports
        self.build = build
        self.tables = {}

    def slack(self, unit, direction, name):
        if unit not in self.tables:
            table = {}
            path = "{}/asap7/{}/{}/synth_timing_WC.ports".format(self.reports, unit, self.build)
            if os.path.exists(path):
                with open(path) as handle:
                    for line in handle:
                        fields = line.split()
                        if len(fields) != 3:
                            raise SystemExit("FAIL unit links: unparsed line in {}: {}".format(
                                path, line.rstrip()))
                        table[(fields[0], fields[1])] = None if fields[2] == "none" \
                            else float(fields[2])
            self.tables[unit] = table
        return self.tables[unit].get((direction, name), "missing")


def main():
    if len(sys.argv) != 5:
        print("FAIL unit links: usage: unit_links.py JSON BUILD REPORTS WAIVERS")
        sys.exit(1)
    json_path, build, reports, waiver_path = sys.argv[1:]
    design = Design(json_path)
    slacks = PortSlack(reports, build)
    try:
        waivers = read_table(waiver_path)
    except ValueError as error:
        print("FAIL unit links: " + str(error))
        sys.exit(1)
    top = design.modules.get("ut_top")
    if top is None:
        print("FAIL unit links: no ut_top in " + json_path)
        sys.exit(1)
    units = {name: cell for name, cell in top.cells.items() if base_type(cell["type"]) in UNITS}
    if not units:
        print("FAIL unit links: no unit instances in ut_top")
        sys.exit(1)

    # Sources of one bit in ut_top, through its glue logic
    def sources(bit, seen, found):
        if isinstance(bit, str) or bit in seen:
            return True
        seen.add(bit)
        driver = top.drivers.get(bit)
        if driver is None:
            found.add(("undriven", None, None, None))
            return False
        if driver[0] == "input":
            found.add(("block input", None, driver[1], driver[2]))
            return True
        cell = top.cells[driver[1]]
        cell_type = cell["type"]
        if cell_type in FLOPS or base_type(cell_type) in REGISTERED_CELLS:
            return True
        if base_type(cell_type) in UNITS:
            child = design.modules[cell_type]
            ok = design.registered(child, child.port_bits[driver[2]][driver[3]])
            found.add((driver[1], base_type(cell_type), driver[2], driver[3]))
            return ok
        for port, bits in cell["connections"].items():
            if cell.get("port_directions", {}).get(port) == "input":
                for source in bits:
                    sources(source, seen, found)
        return False

    # Every unit input bit
    checked = 0
    failures = 0
    exceptions = {}
    for name, cell in sorted(units.items()):
        unit = base_type(cell["type"])
        directions = cell.get("port_directions", {})
        for port, bits in sorted(cell["connections"].items()):
            if directions.get(port) != "input" or port in ("clk", "rst_n"):
                continue
            for index, bit in enumerate(bits):
                checked += 1
                found = set()
                if sources(bit, set(), found):
                    continue
                key = "{}.{}".format(name, port)
                entry = exceptions.setdefault(key, {"unit": unit, "port": port, "worst": None,
                                                    "sources": set(), "missing": set()})
                in_slack = slacks.slack(unit, "in", bit_name(port, len(bits), index))
                if in_slack == "missing":
                    entry["missing"].add("{} input {}".format(unit, port))
                for instance, source_unit, source_port, source_index in found:
                    if instance in ("undriven",):
                        entry["missing"].add("undriven bit")
                        continue
                    entry["sources"].add(source_port if instance == "block input"
                                         else "{}.{}".format(instance, source_port))
                    if instance == "block input":
                        out_slack = PERIOD - 0.2 * PERIOD
                    else:
                        width = len(design.modules[units[instance]["type"]].port_bits[source_port])
                        out_slack = slacks.slack(source_unit, "out",
                                                 bit_name(source_port, width, source_index))
                        if out_slack == "missing":
                            entry["missing"].add("{} output {}".format(source_unit, source_port))
                            continue

                    # A bit that no timed path uses on either side needs no figure.
                    if in_slack in ("missing", None) or out_slack is None:
                        continue

                    # 20 % of the period is left for the wire and the glue
                    path_slack = out_slack + in_slack - UNIT_BUDGET
                    if entry["worst"] is None or path_slack < entry["worst"]:
                        entry["worst"] = path_slack

    # Verdict per port
    for key, entry in sorted(exceptions.items()):
        waiver = waivers.get("{}.{}".format(entry["unit"], entry["port"]))
        if entry["missing"]:
            timed = "not timed ({})".format(", ".join(sorted(entry["missing"])))
        elif entry["worst"] is None:
            timed = "no timed path"
        else:
            timed = "slack {:.1f} ps".format(entry["worst"])
        verdict = "LISTED"
        if waiver is None or entry["missing"] or (entry["worst"] is not None and entry["worst"] < 0):
            verdict = "FAIL"
            failures += 1
        print("{:<6} {} {} <- {}; {}{}".format(verdict, build, key, ", ".join(sorted(entry["sources"])),
                                              timed, "; " + waiver if waiver else ""))
    print("{} unit input bits checked in {}, {} ports not driven by a flop, {} failing".format(
        checked, build, len(exceptions), failures))
    if failures:
        print("FAIL unit links {}".format(build))
        sys.exit(1)
    print("PASS unit links {}".format(build))


if __name__ == "__main__":
    main()
