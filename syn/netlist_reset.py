#!/usr/bin/env python3
# =============================================================================
# netlist_reset.py : reset-from-X check of a routed unit netlist
# =============================================================================
# Usage: syn/netlist_reset.py NETLIST TOP WORK_DIR CELL_FILE [CELL_FILE ...]
#
# Writes a testbench for TOP into WORK_DIR, builds it with Icarus Verilog
# against the cell models and runs it. Every flop starts at X. The clocks
# (inputs ending in clk) toggle, the resets (inputs ending in rst_n) are
# held low for RESET_CYCLES, and every other input is held at zero
# throughout. Every output is sampled on the falling edge of each of the
# CHECK_CYCLES cycles after reset and must hold no X or Z bit. Exit status
# 1 lists the outputs that did not.

import re
import subprocess
import sys

RESET_CYCLES = 16
CHECK_CYCLES = 64


def read_ports(path, top):
    text = open(path).read()
    match = re.search(r"\bmodule\s+\\?%s\s*\((.*?)\);(.*?)\bendmodule" % re.escape(top), text, re.S)
    if not match:
        sys.exit("netlist_reset: module %s not found in %s" % (top, path))
    body = match.group(2)
    ports = []
    for kind, width, names in re.findall(r"^\s*(input|output)\s*(\[[^\]]+\])?\s*([^;]+);", body, re.M):
        for name in names.split(","):
            ports.append((kind, width or "", name.strip()))
    if not ports:
        sys.exit("netlist_reset: no ports read for %s" % top)
    return ports


def testbench(top, ports):
    lines = ["`timescale 1ns / 1ps", "module tb_netlist_reset;"]
    clocks = [n for k, w, n in ports if k == "input" and n.endswith("clk")]
    resets = [n for k, w, n in ports if k == "input" and n.endswith("rst_n")]
    if not clocks or not resets:
        sys.exit("netlist_reset: %s has no clock or no reset input" % top)
    for kind, width, name in ports:
        if kind == "input":
            lines.append("  reg %s %s = '0;" % (width, name))
        else:
            lines.append("  wire %s %s;" % (width, name))
    conns = ",\n".join("    .%s(%s)" % (n, n) for k, w, n in ports)
    lines.append("  %s dut (\n%s\n  );" % (top, conns))
    for clock in clocks:
        lines.append("  always #1 %s = ~%s;" % (clock, clock))
    lines.append("  integer errors = 0;")
    lines.append("  integer cycle;")
    lines.append("  initial begin")
    lines.append("    repeat (%d) @(posedge %s);" % (RESET_CYCLES, clocks[0]))
    lines.append("    #0.2;")
    for reset in resets:
        lines.append("    %s = 1'b1;" % reset)
    lines.append("    for (cycle = 0; cycle < %d; cycle = cycle + 1) begin" % CHECK_CYCLES)
    lines.append("      @(negedge %s);" % clocks[0])
    for kind, width, name in ports:
        if kind == "output":
            lines.append("      if ((^%s) === 1'bx) begin" % name)
            lines.append("        errors = errors + 1;")
            lines.append("        $display(\"X on %s cycle %%0d: %%b\", cycle, %s);" % (name, name))
            lines.append("      end")
    lines.append("    end")
    outputs = sum(1 for k, w, n in ports if k == "output")
    lines.append("    if (errors == 0) $display(\"RESET CHECK PASSED: %d outputs known for %d cycles\");"
                 % (outputs, CHECK_CYCLES))
    lines.append("    else $display(\"RESET CHECK FAILED: %0d unknown samples\", errors);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    if len(sys.argv) < 5:
        sys.exit("usage: netlist_reset.py NETLIST TOP WORK_DIR CELL_FILE [CELL_FILE ...]")
    netlist, top, work = sys.argv[1:4]
    cells = sys.argv[4:]
    ports = read_ports(netlist, top)
    tb = "%s/tb_netlist_reset.v" % work
    with open(tb, "w") as out:
        out.write(testbench(top, ports))
    sim = "%s/tb_netlist_reset.vvp" % work
    subprocess.run(["iverilog", "-g2012", "-o", sim, "-s", "tb_netlist_reset", tb, netlist] + cells,
                   check=True)
    run = subprocess.run(["vvp", "-n", sim], capture_output=True, text=True)
    sys.stdout.write(run.stdout)
    sys.stderr.write(run.stderr)
    if run.returncode != 0 or "RESET CHECK PASSED" not in run.stdout:
        sys.exit(1)


if __name__ == "__main__":
    main()
