#!/usr/bin/env python3
"""Checks that the units' port budgets of syn/constraints.sdc add up across the block."""

import argparse
import json
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
UNITS = ["rsl_host", "rsl_slot_seq", "rsl_llr_gather", "rsl_result_writer", "rsl_uci_enc",
         "rsl_rate_recover", "rsl_code_construct", "rsl_sc_engine"]
MACROS = sorted((ROOT / "rtl/macros").glob("*.sv"))

# Paths between the block's pins and the units, which only the host keeps
ALLOWED = {
    "rsl_host": {
        "o_apb_prdata": {"i_apb_paddr", "i_open_slots", "i_seq_busy", "i_table_used"},
        "o_apb_pslverr": {"i_apb_paddr", "i_apb_psel", "i_apb_penable"},
        "o_axi_rready": {"i_axi_rid", "i_pay_ready"},
        "o_pay_valid": {"i_axi_rid", "i_axi_rvalid"},
        "o_pay_data": {"i_axi_rdata"},
        "o_pay_error": {"i_axi_rresp"},
    },
}

# Share of the period that the SDC gives a pin of the block
PIN_SHARE = 0.3

# Cell kinds
BITWISE = {"$buf", "$not", "$pos", "$and", "$or", "$xor", "$xnor", "$mux", "$bwmux", "$_BUF_", "$_NOT_",
           "$_AND_", "$_OR_", "$_XOR_", "$_MUX_"}
REGISTERS = ["$dff", "$adff", "$dffsr", "$aldff", "$sdff", "$dffe", "$adffe", "$sdffe", "$sdffce", "$dffsre",
             "$aldffe", "$ff"]


class Fault(Exception):
    pass


# Table of signals between units

def read_table(sdc):
    """The clock period and the rows of unit_signals, each (arrival, wire, source, sinks)."""
    text = Path(sdc).read_text()
    period = re.search(r"^set clock_period (\d+)\s*$", text, re.M)
    start = re.search(r"^set unit_signals \{", text, re.M)
    if not period or not start:
        raise Fault(f"{sdc} has no clock_period or no unit_signals table")
    rows = []
    for number, row in enumerate(tcl_list(text, start.end() - 1), 1):
        try:
            arrival, wire, source, *sinks = row
            if len(source) != 2 or any(len(sink) != 2 for sink in sinks):
                raise ValueError
            rows.append((int(arrival), int(wire), tuple(source), [tuple(sink) for sink in sinks]))
        except ValueError:
            raise Fault(f"unit_signals row {number} is not {{arrival wire {{unit port}} {{unit port}} ..}}")
    return int(period.group(1)), rows


def tcl_list(text, position):
    """The braced Tcl list that opens at position, as nested lists of words."""
    stack = [[]]
    word = ""
    for character in text[position + 1:]:
        if character in "{}" or character.isspace():
            if word:
                stack[-1].append(word)
                word = ""
            if character == "{":
                stack.append([])
            elif character == "}":
                if len(stack) == 1:
                    return stack[0]
                inner = stack.pop()
                stack[-1].append(inner)
        else:
            word += character
    raise Fault("unit_signals has no closing brace")


def check_table(period, rows, wiring, ports):
    """Faults of the table against the wiring and the units' ports."""
    faults = []
    row_of = {}
    for arrival, wire, source, sinks in rows:
        name = " ".join(source)
        if ports.get(source[0], {}).get(source[1]) != "output":
            faults.append(f"row of {name}: no such output port of a unit")
        if source in row_of:
            faults.append(f"row of {name}: a second row of the same source")
        row_of.setdefault(source, []).extend(sinks)
        if not sinks:
            faults.append(f"row of {name}: no sink")
        if arrival + wire >= period:
            faults.append(f"row of {name}: arrival {arrival} ps and wire {wire} ps leave its sinks "
                          f"no time of the {period} ps period")
        for sink in sinks:
            drivers = wiring.get(sink, set())
            pins = sorted(driver[1] for driver in drivers if driver[0] == "pin")
            if ports.get(sink[0], {}).get(sink[1]) != "input":
                faults.append(f"row of {name}: {' '.join(sink)} is no input port of a unit")
            elif pins:
                faults.append(f"row of {name}: {' '.join(sink)} is driven by the block's pin "
                              f"{' '.join(pins)} and keeps the pin delay")
            elif source not in drivers:
                faults.append(f"row of {name}: {' '.join(sink)} is not connected to it")

    for sink, drivers in sorted(wiring.items()):
        for source in sorted(drivers):
            if source[0] == "pin":
                continue
            listed = [other for other, sinks in row_of.items() if sink in sinks and other != source]
            elsewhere = f", listed under the row of {' '.join(listed[0])}" if listed else ""
            if source not in row_of:
                faults.append(f"no row of {' '.join(source)}, which drives {' '.join(sink)}{elsewhere}")
            elif sink not in row_of[source]:
                faults.append(f"row of {' '.join(source)}: misses its sink {' '.join(sink)}{elsewhere}")
    return faults


# Netlists

def read_netlist(top, blackboxes, out, prune=False):
    """The flattened top module of a Yosys JSON netlist, and every module for the black boxes' ports.
    Pruned, it holds only the logic between the top's inputs and its outputs."""
    if not (ROOT / "rtl" / f"{top}.f").exists():
        raise Fault(f"rtl/{top}.f not found")
    if not shutil.which("yosys"):
        raise Fault("yosys is not installed")
    out.mkdir(parents=True, exist_ok=True)
    netlist = out / f"{top}.json"
    log = out / f"{top}.log"
    netlist.unlink(missing_ok=True)
    blackboxes = blackboxes + [model.stem for model in MACROS]
    boxes = " ".join(f"--blackboxed-module {box}" for box in blackboxes)
    macros = " ".join(str(model.relative_to(ROOT)) for model in MACROS)

    # The reader builds registers and latches itself and leaves processes of
    # decision trees only, so proc_mux is all of proc that runs. On
    # rsl_rate_recover proc_prune ran for over 7 minutes, and proc_dlatch and
    # proc_dff took over 12 GB and 7 GB. A process left over fails the check.
    # The cones are taken a whole wire at a time, so the pruned netlist still
    # holds every path of its bits. Unpruned, rsl_rate_recover took 1.6 GB of
    # JSON.
    stops = ",".join(REGISTERS + blackboxes)
    pruning = (f"select -set back o:* %ci*:-{stops}; select -set forth i:* %co*:-{stops}; "
               f"delete t:* @back @forth %i %d; opt_clean -purge; ") if prune else ""
    script = (f"read_slang --no-proc --ignore-assertions --ignore-timing --unroll-limit=10000000 -D SYNTHESIS "
              f"--top {top} {boxes} -f rtl/{top}.f {macros}; hierarchy -top {top}; "
              f"proc_clean; proc_rmdead; proc_mux; proc_clean; select -assert-none p:*; flatten; "
              f"{pruning}write_json {netlist}")
    run = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script], cwd=ROOT, capture_output=True, text=True)
    if run.returncode != 0 or not netlist.exists():
        lines = (run.stdout + run.stderr).strip().splitlines() or ["no message"]
        raise Fault(f"yosys failed on {top}: {lines[-1]} (log {log})")
    modules = json.loads(netlist.read_text())["modules"]
    if top not in modules:
        raise Fault(f"{top} not found in the netlist")
    return modules[top], modules


def cell_edges(cell):
    """(output bit, input bits) of a cell's logic. A cell that is not bitwise gets a node of its own."""
    kind = cell["type"]
    directions = cell.get("port_directions", {})
    connections = cell["connections"]
    outputs = [bit for port, bits in connections.items() if directions.get(port) == "output" for bit in bits]
    inputs = {port: bits for port, bits in connections.items() if directions.get(port) == "input"}

    # Registers and black boxes
    if not kind.startswith("$") or "dff" in kind or kind in ("$ff", "$sr"):
        return [(bit, []) for bit in outputs]
    if kind.startswith("$memrd"):
        registered = int(str(cell["parameters"].get("CLK_ENABLE", "0")), 2)
        return [(bit, [] if registered else connections["ADDR"] + connections.get("EN", []))
                for bit in connections["DATA"]]

    width = len(connections.get("Y", []))
    data = [bits for port, bits in inputs.items() if port != "S"]
    if kind in BITWISE and all(len(bits) == width for bits in data):
        select = inputs.get("S", [])
        return [(bit, [bits[index] for bits in data] + select) for index, bit in enumerate(connections["Y"])]
    if kind == "$pmux" and len(connections["A"]) == width:
        return [(bit, [connections["A"][index]] + connections["S"] + connections["B"][index::width])
                for index, bit in enumerate(connections["Y"])]
    node = ("cell", id(cell))
    return [(node, [bit for bits in inputs.values() for bit in bits])] + [(bit, [node]) for bit in outputs]


def reaching(module, sources, targets):
    """For each target bit, the mask of the sources that reach it combinationally. Sources are bit -> mask."""
    drivers = {}
    for cell in module["cells"].values():
        for bit, inputs in cell_edges(cell):
            drivers[bit] = inputs

    # Cones in depth-first post-order
    masks = {}
    order = []
    for target in targets:
        if target in masks:
            continue
        masks[target] = sources.get(target, 0)
        stack = [(target, iter(() if target in sources else drivers.get(target, ())))]
        while stack:
            bit, pending = stack[-1]
            for driver in pending:
                if isinstance(driver, (int, tuple)) and driver not in masks:
                    masks[driver] = sources.get(driver, 0)
                    stack.append((driver, iter(() if driver in sources else drivers.get(driver, ()))))
                    break
            else:
                stack.pop()
                order.append(bit)

    # A cell's node can close a loop that its bits do not, so the sweeps
    # repeat until no mask changes
    changed = True
    while changed:
        changed = False
        for bit in order:
            if bit in sources:
                continue
            mask = masks[bit]
            for driver in drivers.get(bit, ()):
                mask |= masks.get(driver, 0)
            if mask != masks[bit]:
                masks[bit] = mask
                changed = True
    return {bit: masks[bit] for bit in targets}


def read_wiring(out):
    """The drivers of every unit input, each (unit, output) or ("pin", pin of the block), and the units'
    ports with their directions."""
    top, modules = read_netlist("rsl_top", UNITS, out)
    missing = [unit for unit in UNITS if unit not in modules]
    if missing:
        raise Fault(f"units not found in rsl_top: {' '.join(missing)}")
    ports = {unit: {name: port["direction"] for name, port in modules[unit]["ports"].items()} for unit in UNITS}

    labels = []
    sources = {}
    sinks = {}
    for name, port in top["ports"].items():
        if port["direction"] == "input" and name != "i_clk":
            labels.append(("pin", name))
            for bit in port["bits"]:
                sources[bit] = 1 << (len(labels) - 1)
    for cell in top["cells"].values():
        if cell["type"] not in ports:
            continue
        for name, bits in cell["connections"].items():
            if cell["port_directions"][name] == "output":
                labels.append((cell["type"], name))
                for bit in bits:
                    sources.setdefault(bit, 1 << (len(labels) - 1))
            elif name != "i_clk":
                for bit in bits:
                    sinks.setdefault(bit, []).append((cell["type"], name))

    wiring = {}
    for bit, mask in reaching(top, sources, list(sinks)).items():
        for sink in sinks[bit]:
            wiring.setdefault(sink, set()).update(label for index, label in enumerate(labels) if mask >> index & 1)
    return wiring, ports


# Paths through a unit

def unit_paths(unit, out):
    """Each output of the unit with the inputs that reach it combinationally."""
    module, _ = read_netlist(unit, [], out, prune=True)
    inputs = [name for name, port in module["ports"].items() if port["direction"] == "input" and name != "i_clk"]
    sources = {bit: 1 << index for index, name in enumerate(inputs) for bit in module["ports"][name]["bits"]}
    outputs = {name: port["bits"] for name, port in module["ports"].items() if port["direction"] == "output"}
    masks = reaching(module, sources, [bit for bits in outputs.values() for bit in bits])
    paths = {}
    for name, bits in outputs.items():
        mask = 0
        for bit in bits:
            mask |= masks[bit]
        if mask:
            paths[name] = {input_name for index, input_name in enumerate(inputs) if mask >> index & 1}
    return paths


def check_allowed(unit, paths, period, rows, wiring):
    """Faults of allowed paths whose output is due no later than its input arrives."""
    arrivals = {}
    for arrival, wire, source, sinks in rows:
        arrivals[source] = arrival
        for sink in sinks:
            arrivals[sink] = arrival + wire
    feeds_unit = {driver for drivers in wiring.values() for driver in drivers}
    faults = []
    for output, inputs in sorted(paths.items()):
        end = arrivals.get((unit, output))
        if end is None and (unit, output) not in feeds_unit:
            end = (1 - PIN_SHARE) * period
        for input_name in sorted(inputs & ALLOWED.get(unit, {}).get(output, set())):
            start = arrivals.get((unit, input_name))
            if any(driver[0] == "pin" for driver in wiring.get((unit, input_name), ())):
                start = PIN_SHARE * period
            if start is not None and end is not None and end <= start:
                faults.append(f"{unit} {output} is due at {end:g} ps, no later than {input_name} arrives "
                              f"at {start:g} ps")
    return faults


def check_unit(unit, sdc, out):
    paths = unit_paths(unit, out / unit)
    faults = []
    for output, inputs in sorted(paths.items()):
        allowed = ALLOWED.get(unit, {}).get(output, set())
        if inputs <= allowed:
            print(f"allowed {unit} {output} <- {' '.join(sorted(inputs))}")
        else:
            faults.append(f"{unit} {output} has a combinational path from {' '.join(sorted(inputs - allowed))}")
    if any(inputs & ALLOWED.get(unit, {}).get(output, set()) for output, inputs in paths.items()):
        wiring, _ = read_wiring(out / "wiring" / unit)
        faults += check_allowed(unit, paths, *read_table(sdc), wiring)
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("what", nargs="?", help="a unit, whose paths from inputs to outputs are checked, or 'table'")
    parser.add_argument("--sdc", default=str(ROOT / "syn/constraints.sdc"))
    parser.add_argument("--out", default=str(ROOT / "build/port_budgets"), help="folder for the netlists")
    parser.add_argument("--list", action="store_true", help="print the units and stop")
    args = parser.parse_args()
    if args.list:
        print(" ".join(UNITS))
        return 0

    out = Path(args.out).resolve()
    try:
        if args.what == "table":
            wiring, ports = read_wiring(out / "wiring" / "table")
            faults = check_table(*read_table(args.sdc), wiring, ports)
        elif args.what in UNITS:
            faults = check_unit(args.what, args.sdc, out)
        else:
            raise Fault(f"{args.what} is not one of the units {' '.join(UNITS)}")
    except Fault as fault:
        faults = [f"cannot check: {fault}"]
    for fault in faults:
        print(f"FAIL {fault}")
    if not faults:
        print(f"PASS {args.what}")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
