#!/usr/bin/env python3
# =============================================================================
# gl_reset_tb.py : reset testbench for a synthesized netlist
# =============================================================================

import argparse
import re
import sys

# Control outputs by the last part of their name
CONTROL = re.compile(r"^(?:.*[._])?(valid|ready|ack|req|state|init|pready|pslverr|irq|mask|throttle|ld_done|ld_replay)$")

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*;")


def module_ports(path, module):
    ports = []
    inside = False
    header = re.compile(rf"^module\s+{re.escape(module)}\s*\(")
    with open(path) as handle:
        for line in handle:
            if not inside:
                inside = bool(header.match(line))
                continue
            if line.startswith("endmodule"):
                return ports
            match = PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, name.lstrip("\\"), width))
    if not inside:
        raise SystemExit(f"gl_reset_tb: no module {module} in {path}")
    raise SystemExit(f"gl_reset_tb: module {module} in {path} has no end")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--module", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--reset-cycles", type=int, default=16)
    parser.add_argument("--check-cycles", type=int, default=16)
    args = parser.parse_args()

    ports = module_ports(args.netlist, args.module)
    names = [name for _, name, _ in ports]
    for required in ("clk", "rst_n"):
        if required not in names:
            raise SystemExit(f"gl_reset_tb: {args.module} has no port {required}")
    controls = [(name, width) for direction, name, width in ports
                if direction == "output" and CONTROL.match(name)]
    if not controls:
        raise SystemExit(f"gl_reset_tb: {args.module} has no control output")

    lines = ["`timescale 1ns/10ps", "", "module sf_gl_reset_tb;", ""]

    # Signals
    signals = {}
    for index, (direction, name, width) in enumerate(ports):
        signal = {"clk": "clk", "rst_n": "rst_n"}.get(name, f"port_{index}")
        signals[name] = signal
        kind = "reg " if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {signal};")
    lines.append("  integer errors;")
    lines.append("  integer cycle;")
    lines.append("")

    # Design
    lines.append(f"  {args.module} dut (")
    connections = [f"    .\\{name} ({signals[name]})" for name in names]
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")

    # Clock
    lines.append("  always #5 clk = ~clk;")
    lines.append("")

    # Stimulus and check
    # Every input but the clock and the reset is held at zero, the idle value
    # of every valid, request and select.
    lines.append("  initial begin")
    lines.append("    errors = 0;")
    lines.append("    clk    = 1'b0;")
    lines.append("    rst_n  = 1'b0;")
    for direction, name, _ in ports:
        if direction == "input" and name not in ("clk", "rst_n"):
            lines.append(f"    {signals[name]} = '0;")
    lines.append(f"    repeat ({args.reset_cycles}) @(posedge clk);")
    lines.append("    @(negedge clk);")
    lines.append("    rst_n = 1'b1;")
    lines.append(f"    for (cycle = 1; cycle <= {args.check_cycles}; cycle = cycle + 1) begin")
    lines.append("      @(negedge clk);")
    for name, _ in controls:
        lines.append(f"      if ((^{signals[name]}) === 1'bx) begin")
        lines.append("        errors = errors + 1;")
        lines.append(f"        $display(\"gl-reset: cycle %0d after reset: {name} unknown: %b\", cycle, {signals[name]});")
        lines.append("      end")
    lines.append("    end")
    lines.append("    if (errors == 0)")
    lines.append(f"      $display(\"gl-reset: pass, {len(controls)} control outputs of {args.module} known "
                 f"for {args.check_cycles} cycles after reset\");")
    lines.append("    else")
    lines.append("      $display(\"gl-reset: fail, %0d unknown control outputs\", errors);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")

    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"gl_reset_tb: {len(controls)} control outputs: "
          + " ".join(name for name, _ in controls))
    return 0


if __name__ == "__main__":
    sys.exit(main())
