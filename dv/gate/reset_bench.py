#!/usr/bin/env python3
"""Writes a bench that resets a gate-level netlist from unknown state."""

import argparse
import re
import sys

RESET_CYCLES = 16
CHECK_CYCLES = 16

PORT_RE = re.compile(r"^\s*(input|output)\s*(?:wire\s*)?(?:\[(\d+):(\d+)\])?\s*([^;]+);")


def read_ports(netlist, top):
    """Port directions and widths of module top, in declaration order."""
    ports = []
    inside = False
    with open(netlist, encoding="utf-8") as handle:
        for line in handle:
            if not inside:
                inside = re.match(r"^\s*module\s+" + re.escape(top) + r"\b", line) is not None
                continue
            if re.match(r"^\s*endmodule\b", line):
                break
            match = PORT_RE.match(line)
            if not match:
                if re.match(r"^\s*(input|output|inout)\b", line):
                    sys.exit(f"{netlist}: port declaration not understood: {line.strip()}")
                continue
            direction, msb, lsb, names = match.groups()
            width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
            for name in names.split(","):
                ports.append((direction, name.strip(), width))
    return ports


def read_data_outputs(path, top):
    """Outputs of top that carry data qualified by a control output."""
    data = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if len(words) >= 3 and words[0] == top:
                data[words[1]] = words[2]
    return data


def declaration(width, name):
    return f"[{width - 1}:0] {name}" if width > 1 else name


def write_bench(top, ports, data, out):
    inputs = [(name, width) for direction, name, width in ports if direction == "input"]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    checked = [(name, width) for name, width in outputs if name not in data]
    lines = [
        "`timescale 1ns / 1ps",
        "",
        "module kp_reset_x_tb;",
        "",
        f"  localparam int ResetCycles = {RESET_CYCLES};",
        f"  localparam int CheckCycles = {CHECK_CYCLES};",
        "",
    ]
    for name, width in inputs:
        lines.append(f"  logic {declaration(width, name)};")
    for name, width in outputs:
        lines.append(f"  wire {declaration(width, name)};")
    lines += ["", "  int errors = 0;", "", f"  {top} dut ("]
    connections = [f"      .{name}({name})" for _, name, _ in ports]
    lines.append(",\n".join(connections))
    lines += ["  );", "", "  always #1 clk = ~clk;", ""]

    lines += ["  task automatic check_outputs(input int cycle);"]
    for name, width in checked:
        lines += [
            f"    if ($isunknown({name})) begin",
            f'      $display("cycle %0d after reset: {name} = %b", cycle, {name});',
            "      errors++;",
            "    end",
        ]
    # Each bit of a wide qualifier stands for its own equal slice of the data
    widths = {name: width for _, name, width in ports}
    for name, qualifier in sorted(data.items()):
        bits = widths[qualifier] if widths[name] % widths[qualifier] == 0 else 1
        slice_width = widths[name] // bits
        for bit in range(bits):
            flag = f"{qualifier}[{bit}]" if bits > 1 else qualifier
            part = f"{name}[{bit * slice_width + slice_width - 1}:{bit * slice_width}]" if bits > 1 else name
            lines += [
                f"    if ($isunknown({flag}) || ({flag} != '0 && $isunknown({part}))) begin",
                f'      $display("cycle %0d after reset: {flag} = %b qualifies {part} = %b", cycle, {flag}, {part});',
                "      errors++;",
                "    end",
            ]
    lines += ["  endtask", ""]

    lines += ["  initial begin", "    clk = 1'b0;", "    rst_n = 1'b0;"]
    for name, _ in inputs:
        if name not in ("clk", "rst_n"):
            lines.append(f"    {name} = '0;")
    lines += [
        "    repeat (ResetCycles) @(posedge clk);",
        "    rst_n <= 1'b1;",
        "    for (int cycle = 0; cycle < CheckCycles; cycle++) begin",
        "      @(negedge clk);",
        "      check_outputs(cycle);",
        "    end",
        "    if (errors != 0) begin",
        '      $error("reset from X: %0d unknown control outputs", errors);',
        "    end else begin",
        f'      $display("reset from X: {len(checked)} control outputs known over %0d cycles, '
        f'{len(data)} data outputs held by their qualifiers", CheckCycles);',
        "    end",
        "    $finish;",
        "  end",
        "",
        "endmodule",
        "",
    ]
    out.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("data_outputs")
    parser.add_argument("output")
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.top)
    names = {name for _, name, _ in ports}
    if "clk" not in names or "rst_n" not in names:
        sys.exit(f"{args.netlist}: no module {args.top} with clk and rst_n ports")
    data = read_data_outputs(args.data_outputs, args.top)
    for name, qualifier in data.items():
        if name not in names or qualifier not in names:
            sys.exit(f"{args.data_outputs}: {args.top} has no port {name} or {qualifier}")
    with open(args.output, "w", encoding="utf-8") as out:
        write_bench(args.top, ports, data, out)


if __name__ == "__main__":
    main()
