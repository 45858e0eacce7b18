#!/usr/bin/env python3
"""Resets a unit's gate netlist in Icarus from unknown state and checks its control outputs."""

import argparse
import glob
import os
import re
import subprocess
import sys

# Handshake and status outputs that must be known once reset is asserted
CONTROL = re.compile(r"(valid|ready|done|busy|idle|irq)\w*_o$")
RESET_CYCLES = 4
CHECK_CYCLES = 16
HALF_PERIOD_NS = 1.39


def read_ports(netlist, top):
    """Direction, width and name of every port of top, in declaration order."""
    with open(netlist) as handle:
        text = handle.read()
    match = re.search(r"^module\s+" + re.escape(top) + r"\b(.*?)^endmodule", text, re.S | re.M)
    if not match:
        sys.exit(f"gate-reset: no module {top} in {netlist}")
    ports = []
    for line in match.group(1).splitlines():
        decl = re.match(r"\s*(input|output)\s*(?:\[(\d+):(\d+)\])?\s*([\w, ]+);", line)
        if decl:
            width = abs(int(decl.group(2)) - int(decl.group(3))) + 1 if decl.group(2) else 1
            for name in decl.group(4).replace(" ", "").split(","):
                ports.append((decl.group(1), width, name))
    return ports


def write_bench(path, top, ports):
    inputs = [(width, name) for kind, width, name in ports
              if kind == "input" and name not in ("clk_i", "rst_ni")]
    outputs = [(width, name) for kind, width, name in ports if kind == "output"]
    control = [name for width, name in outputs if CONTROL.search(name)]
    lines = ["`timescale 1ns/1ps", "module tb_gate_reset;", "  reg clk_i = 1'b0;", "  reg rst_ni = 1'b0;"]
    lines += [f"  reg [{width - 1}:0] {name} = '0;" for width, name in inputs]
    lines += [f"  wire [{width - 1}:0] {name};" for width, name in outputs]
    connections = ",\n".join(f"      .{name}({name})" for kind, width, name in ports)
    lines += [f"  {top} dut (\n{connections}\n  );", ""]
    lines += [f"  always #{HALF_PERIOD_NS} clk_i = ~clk_i;", ""]
    lines += ["  integer errors = 0;", "  integer cycle;", ""]
    lines += ["  task check(input integer at);", "    begin"]
    for name in control:
        lines += [f"      if (^{name} === 1'bx) begin",
                  f"        $display(\"unknown {name} = %b at cycle %0d\", {name}, at);",
                  "        errors = errors + 1;", "      end"]
    lines += ["    end", "  endtask", ""]

    # Inputs idle and reset asserted from time zero, then released between edges
    lines += ["  initial begin",
              f"    repeat ({RESET_CYCLES}) @(posedge clk_i);",
              "    #0.5 check(-1);",
              "    @(negedge clk_i) rst_ni = 1'b1;",
              f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin",
              "      @(posedge clk_i);",
              "      #0.5 check(cycle);",
              "    end",
              f"    $display(\"checked {len(control)} control outputs: %0d unknown\", errors);",
              "    $finish;",
              "  end",
              "endmodule"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return control


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", required=True, help="the platform's verilog/stdcell folder")
    parser.add_argument("--models", default="syn/models", help="RAM macro models")
    parser.add_argument("--work", required=True)
    args = parser.parse_args()

    if not os.path.isfile(args.netlist):
        sys.exit(f"gate-reset: no netlist {args.netlist}")
    os.makedirs(args.work, exist_ok=True)
    ports = read_ports(args.netlist, args.top)
    bench = os.path.join(args.work, "tb_gate_reset.v")
    control = write_bench(bench, args.top, ports)
    if not control:
        sys.exit(f"gate-reset: no control outputs found on {args.top}")

    cells = sorted(glob.glob(os.path.join(args.cells, "*RVT*.v")))
    cells.append(os.path.join(args.cells, "empty.v"))
    with open(args.netlist) as handle:
        uses_macros = re.search(r"\bfake(ram|regfile)", handle.read())
    models = sorted(glob.glob(os.path.join(args.models, "*.sv"))) if uses_macros else []
    binary = os.path.join(args.work, "tb_gate_reset.vvp")
    subprocess.run(["iverilog", "-g2012", "-o", binary, "-s", "tb_gate_reset", bench, args.netlist]
                   + cells + models, check=True)
    result = subprocess.run(["vvp", "-n", binary], capture_output=True, text=True)
    print(result.stdout, end="")
    print(result.stderr, end="", file=sys.stderr)
    summary = re.search(r"checked (\d+) control outputs: (\d+) unknown", result.stdout)
    if result.returncode != 0 or not summary:
        sys.exit("gate-reset: simulation did not finish")
    if int(summary.group(2)) != 0:
        sys.exit(f"gate-reset: FAIL, {summary.group(2)} unknown control output samples")
    print(f"gate-reset: PASS, {', '.join(control)} known from the last reset cycle on")


if __name__ == "__main__":
    main()
