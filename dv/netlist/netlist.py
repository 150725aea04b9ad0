#!/usr/bin/env python3
"""Wrapper and reset testbench for the gate-level runs of a flattened netlist."""

import argparse
import re
import sys

PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+|reg\s+)?(\[[^\]]+\]\s*)?(\\\S+|\w+)\s*;")
MODULE_RE = re.compile(r"^module\s+(\\\S+|\w+)")

# handshake outputs and the interrupt, by the last part of the port name
CONTROLS = ["valid", "ready", "irq"]


def read_ports(path, top):
    ports = []
    current = None
    with open(path) as netlist:
        for line in netlist:
            match = MODULE_RE.match(line)
            if match:
                current = match.group(1)
                continue
            if current != top:
                continue
            if line.startswith("endmodule"):
                break
            match = PORT_RE.match(line)
            if match:
                direction, width, name = match.groups()
                ports.append((direction, (width or "").strip(), name.lstrip("\\")))
    if not ports:
        sys.exit(f"netlist: no ports of {top} in {path}")
    return ports


def rtl_header(path, module):
    lines = []
    inside = False
    with open(path) as rtl:
        for line in rtl:
            if line.startswith(f"module {module}"):
                inside = True
            if inside:
                lines.append(line)
                if line.startswith(");"):
                    return "".join(lines)
    sys.exit(f"netlist: no header of {module} in {path}")


def escaped(name):
    return name if re.fullmatch(r"\w+", name) else f"\\{name} "


def wrap(args):
    ports = read_ports(args.netlist, args.netlist_top)
    out = [rtl_header(args.rtl, args.module)]
    params = dict(zip(args.params[0::2], args.params[1::2]))
    for name, value in params.items():
        out.append(f"\n  if ({name} != {value}) begin : g_{name.lower()}_check\n")
        out.append(f'    $error("the netlist of {args.module} was synthesized with {name} = {value}");\n')
        out.append("  end\n")
    out.append(f"\n  {args.netlist_top} u_netlist (\n")
    out.append(",\n".join(f"      .{escaped(name)}({name})" for _, _, name in ports))
    out.append("\n  );\n\nendmodule\n")
    with open(args.out, "w") as wrapper:
        wrapper.write("".join(out))


def xreset(args):
    ports = read_ports(args.netlist, args.netlist_top)
    inputs = [(w, n) for d, w, n in ports if d == "input" and n not in ("clk", "rst_n")]
    outputs = [(w, n) for d, w, n in ports if d == "output"]
    control_re = re.compile(f"({'|'.join(args.controls)})$")
    controls = [n for _, n in outputs if control_re.search(n)]
    if not controls:
        sys.exit("netlist: no control output found")

    # the bench keeps the netlist's port names, escaped, because a flattened interface
    # member (err.valid) and a plain port (err_valid) would meet if the dot became "_"
    out = ["`timescale 1ns / 10ps\n\nmodule xreset_tb;\n\n", "  reg clk = 1'b0;\n  reg rst_n = 1'b0;\n"]
    for width, name in inputs:
        out.append(f"  reg {width + ' ' if width else ''}{escaped(name)};\n")
    for width, name in outputs:
        out.append(f"  wire {width + ' ' if width else ''}{escaped(name)};\n")
    out.append("  integer cycle;\n  integer errors;\n\n")

    connections = ["      .clk(clk)", "      .rst_n(rst_n)"]
    connections += [f"      .{escaped(n)}({escaped(n)})" for _, n in inputs + outputs]
    out.append(f"  {args.netlist_top} dut (\n" + ",\n".join(connections) + "\n  );\n\n")
    out.append("  always #1.5 clk = ~clk;\n\n")

    # the manager side keeps its valids and readies low in reset, data stays X
    out.append("  task idle_inputs;\n    begin\n")
    for _, name in inputs:
        value = "'0" if control_re.search(name) else "'x"
        out.append(f"      {escaped(name)} = {value};\n")
    out.append("    end\n  endtask\n\n")

    out.append("  task check(input integer in_reset);\n    begin\n")
    for name in controls:
        signal = escaped(name)
        out.append(f"      if (^{signal} === 1'bx) begin\n")
        out.append(f'        $display("X %0d %s %b", cycle, "{name}", {signal});\n')
        out.append("        errors = errors + 1;\n")
        if args.low:
            out.append(f"      end else if (in_reset && {signal} !== 0) begin\n")
            out.append(f'        $display("HIGH %0d %s %b", cycle, "{name}", {signal});\n')
            out.append("        errors = errors + 1;\n")
        out.append("      end\n")
    out.append("    end\n  endtask\n\n")

    # the reset is synchronous, so the outputs are checked from the first edge in reset on
    out.append("  initial begin\n    errors = 0;\n    idle_inputs;\n")
    out.append(f"    for (cycle = 0; cycle < {args.reset_cycles}; cycle = cycle + 1) begin\n")
    out.append("      @(negedge clk);\n      check(1);\n    end\n")
    out.append("    rst_n = 1'b1;\n")
    out.append(f"    for (cycle = {args.reset_cycles}; cycle < {args.reset_cycles + args.idle_cycles}; "
               "cycle = cycle + 1) begin\n")
    out.append("      @(negedge clk);\n      check(0);\n    end\n")
    out.append(f'    $display("xreset: %0d control outputs, %0d errors", {len(controls)}, errors);\n')
    out.append('    if (errors == 0) $display("RESULT PASS");\n    else $display("RESULT FAIL");\n')
    out.append("    $finish;\n  end\n\nendmodule\n")
    with open(args.out, "w") as bench:
        bench.write("".join(out))


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    wrap_parser = sub.add_parser("wrap")
    wrap_parser.add_argument("--rtl", required=True)
    wrap_parser.add_argument("--module", required=True)
    wrap_parser.add_argument("--params", nargs="*", default=[])
    xreset_parser = sub.add_parser("xreset")
    xreset_parser.add_argument("--reset-cycles", type=int, default=8)
    xreset_parser.add_argument("--idle-cycles", type=int, default=16)
    xreset_parser.add_argument("--controls", nargs="+", default=CONTROLS)
    # only the top's ports must also be low in reset
    xreset_parser.add_argument("--low", action="store_true")
    for command in (wrap_parser, xreset_parser):
        command.add_argument("--netlist", required=True)
        command.add_argument("--netlist-top", required=True)
        command.add_argument("--out", required=True)
    args = parser.parse_args()
    wrap(args) if args.command == "wrap" else xreset(args)


if __name__ == "__main__":
    main()
