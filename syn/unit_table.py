#!/usr/bin/env python3
# =============================================================================
# unit_table.py : cells, flops and area per instance of a netlist
# =============================================================================
# Usage: syn/unit_table.py NETLIST TOP DEPTH LIB [LIB ...]
#
# Reads the hierarchical Yosys netlist and the Liberty files, and prints one
# row per instance down to DEPTH levels below TOP, with the totals of its
# subtree. Cells with an ff or latch group count as flops, and cells from a
# Liberty file with no such group and a name starting with "fake" count as
# macros. An instance of a cell that no Liberty file defines, or a module
# that is neither a cell nor in the netlist, stops the script.

import gzip
import re
import sys


def open_text(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


# -----------------------------------------------------------------------------
# Liberty cells
# -----------------------------------------------------------------------------
def read_liberty(paths):
    area = {}
    flop = set()
    cell_re = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
    area_re = re.compile(r"^\s*area\s*:\s*([0-9.eE+-]+)")
    seq_re = re.compile(r"^\s*(ff|latch|ff_bank|latch_bank)\s*\(")
    for path in paths:
        cell = None
        with open_text(path) as text:
            for line in text:
                match = cell_re.match(line)
                if match:
                    cell = match.group(1)
                    continue
                if cell is None:
                    continue
                match = area_re.match(line)
                if match and cell not in area:
                    area[cell] = float(match.group(1))
                elif seq_re.match(line):
                    flop.add(cell)
    return area, flop


# -----------------------------------------------------------------------------
# Netlist modules and instances
# -----------------------------------------------------------------------------
def read_netlist(path):
    modules = {}
    name = None
    inst_re = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$.\[\]]*)\s*\(\s*$")
    keywords = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}
    with open(path) as text:
        for line in text:
            stripped = line.strip()
            if stripped.startswith("module "):
                name = stripped.split()[1].split("(")[0].lstrip("\\")
                modules[name] = []
                continue
            if stripped.startswith("endmodule"):
                name = None
                continue
            if name is None:
                continue
            match = inst_re.match(line)
            if match and match.group(1) not in keywords:
                modules[name].append((match.group(1).lstrip("\\"), match.group(2).lstrip("\\")))
    return modules


def main():
    if len(sys.argv) < 5:
        sys.exit("usage: unit_table.py NETLIST TOP DEPTH LIB [LIB ...]")
    netlist, top, depth = sys.argv[1], sys.argv[2], int(sys.argv[3])
    area, flop = read_liberty(sys.argv[4:])
    modules = read_netlist(netlist)
    if top not in modules:
        sys.exit(f"unit_table.py: top {top} not in {netlist}")

    totals = {}

    def total(module):
        if module in totals:
            return totals[module]
        cells = flops = macros = 0
        cell_area = 0.0
        for kind, _ in modules[module]:
            if kind in modules:
                sub = total(kind)
                cells += sub[0]
                flops += sub[1]
                macros += sub[2]
                cell_area += sub[3]
            elif kind in area:
                cells += 1
                cell_area += area[kind]
                if kind in flop:
                    flops += 1
                elif kind.startswith("fake"):
                    macros += 1
            else:
                sys.exit(f"unit_table.py: {kind} in {module} is neither a cell nor a module")
        totals[module] = (cells, flops, macros, cell_area)
        return totals[module]

    print(f"{'instance':<44} {'module':<40} {'cells':>9} {'flops':>7} {'macros':>6} {'area_um2':>11}")

    def walk(module, path, level):
        cells, flops, macros, cell_area = total(module)
        print(f"{path:<44} {module:<40} {cells:>9} {flops:>7} {macros:>6} {cell_area:>11.1f}")
        if level == depth:
            return
        for kind, inst in modules[module]:
            if kind in modules:
                walk(kind, "  " * (level + 1) + inst, level + 1)

    walk(top, top, 0)


if __name__ == "__main__":
    main()
