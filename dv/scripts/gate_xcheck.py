#!/usr/bin/env python3
"""Write an Icarus testbench that starts a unit netlist from X and checks its outputs after reset"""
import re
import sys

PERIOD_NS = 10.18
RESET_CLOCKS = 8
SETTLE_CLOCKS = 32


def ports(netlist, unit):
    with open(netlist) as source:
        text = source.read()
    match = re.search(r"^module\s+" + re.escape(unit) + r"\s*\((.*?)\);(.*?)^endmodule", text, re.S | re.M)
    if not match:
        sys.exit(f"gate_xcheck: module {unit} not found in {netlist}")
    body = match.group(2)
    found = []
    for direction, width, name in re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\]\s*)?(\w+)\s*;", body, re.M):
        bits = 1
        if width:
            high, low = re.findall(r"\d+", width)
            bits = abs(int(high) - int(low)) + 1
        found.append((direction, bits, name))
    if not found:
        sys.exit(f"gate_xcheck: no ports parsed for {unit}")
    return found


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: gate_xcheck.py <netlist> <unit> <tb.v> [exempt output ...]")
    netlist, unit, out = sys.argv[1:4]
    exempt = set(sys.argv[4:])
    port_list = ports(netlist, unit)
    names = {name for _, _, name in port_list}
    for name in exempt:
        if name not in names:
            sys.exit(f"gate_xcheck: exempt output {name} is not a port of {unit}")
    for needed in ("clk_i", "rst_ni"):
        if needed not in names:
            sys.exit(f"gate_xcheck: {unit} has no {needed}")

    lines = ["`timescale 1ns/10ps", "module gate_xcheck;"]
    for direction, bits, name in port_list:
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{bits - 1}:0] {name};")
    connections = ",\n".join(f"    .{name}({name})" for _, _, name in port_list)
    lines.append(f"  {unit} u_unit (\n{connections}\n  );")
    checked = [(bits, name) for direction, bits, name in port_list if direction == "output" and name not in exempt]
    lines.append("  integer unknown;")
    lines.append(f"  always #{PERIOD_NS / 2:.2f} clk_i = ~clk_i;")
    lines.append("  initial begin")
    # Hold every data input at zero and reset from the first clock
    for direction, _, name in port_list:
        if direction == "input" and name != "clk_i":
            lines.append(f"    {name} = 0;")
    lines.append("    clk_i = 0;")
    lines.append(f"    repeat ({RESET_CLOCKS}) @(posedge clk_i);")
    lines.append("    #1 rst_ni = 1;")
    lines.append(f"    repeat ({SETTLE_CLOCKS}) @(posedge clk_i);")
    lines.append("    #1 unknown = 0;")
    for bits, name in checked:
        lines.append(f"    if ((^{name}) === 1'bx) begin unknown = unknown + 1; "
                     f"$display(\"gate_xcheck: {unit}.{name} unknown: %b\", {name}); end")
    lines.append(f"    $display(\"gate_xcheck: {unit}: %0d of {len(checked)} outputs unknown after reset\", unknown);")
    lines.append("    if (unknown == 0) $display(\"gate_xcheck: TEST PASSED\");")
    lines.append("    else $display(\"gate_xcheck: TEST FAILED\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    with open(out, "w") as sink:
        sink.write("\n".join(lines) + "\n")
    print(f"gate_xcheck: {unit}: {len(checked)} outputs checked ({', '.join(n for _, n in checked)})")


if __name__ == "__main__":
    main()
