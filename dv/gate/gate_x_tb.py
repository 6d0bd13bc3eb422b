#!/usr/bin/env python3
"""Writes the Icarus testbench that resets a netlist from X and checks its outputs."""

import argparse
import re
import sys

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
# Outputs that steer a neighbour: handshakes, flags, interrupts, counts and states. Every
# one-bit output counts as control too. Other buses are data and may stay X until written.
CONTROL = re.compile(r"valid|ready|irq|interrupt|state|count|busy|lock|start|first|last|"
                     r"room|avail|found|resp|done|error|mode|active|cut|enable|sel")
RESET = re.compile(r"rst_n$")
# An AXI payload signal (o_axil_rresp, o_axis_tuser) needs to be known only while its
# channel's valid is asserted, as in the AXI4 and AXI4-Stream rules. TLAST is left out
# because the output register resets it with TVALID, so it is control like any flag.
PAYLOAD = re.compile(r"^(.*_)([a-z])(user|keep|strb|data|id|dest|resp)$")


def ports(netlist, module):
    found, inside = [], False
    for line in open(netlist):
        if re.match(rf"^\s*module\s+{module}\b", line):
            inside = True
        elif inside and re.match(r"^\s*endmodule", line):
            break
        elif inside and (match := PORT.match(line)):
            high, low = match.group(2), match.group(3)
            width = abs(int(high) - int(low)) + 1 if high else 1
            found.append((match.group(1), width, match.group(4).lstrip("\\")))
    return found


def pin(name):
    return name if re.fullmatch(r"\w+", name) else f"\\{name} "


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--module", required=True)
    parser.add_argument("--reset-cycles", type=int, default=8)
    parser.add_argument("--idle-cycles", type=int, default=0,
                        help="for a pipeline without reset: cycles of idle input before the checks")
    parser.add_argument("--check-cycles", type=int, default=32)
    parser.add_argument("--control", nargs="*", default=[],
                        help="control bits inside struct ports, as NAME[BIT] or NAME[HIGH:LOW]")
    parser.add_argument("--payload", nargs="*", default=[],
                        help="one-bit data outputs known only with their write or valid flag, "
                             "as NAME=FLAG")
    parser.add_argument("--data", nargs="*", default=[],
                        help="one-bit outputs that are read data with no flag of their own")
    parser.add_argument("netlist")
    args = parser.parse_args()

    all_ports = ports(args.netlist, args.module)
    if not any(name == "i_clk" for _, _, name in all_ports):
        sys.exit(f"{args.netlist}: module {args.module} with an i_clk port not found")
    # Pins of cut-out submodules inside generate blocks come as escaped names
    # (\g_stage[1].u_first__i_block), which the testbench wires under plain ones
    net = {name: re.sub(r"\W", "_", name) for _, _, name in all_ports}
    if len(set(net.values())) < len(net):
        sys.exit(f"{args.netlist}: two ports of {args.module} map to one testbench name")
    outputs = [(width, name) for direction, width, name in all_ports if direction == "output"]
    names = {n for _, n in outputs}
    widths = {n: w for w, n in outputs}
    qualifier = {}
    for _, name in outputs:
        match = PAYLOAD.match(name)
        if match and f"{match.group(1)}{match.group(2)}valid" in names:
            qualifier[name] = f"{match.group(1)}{match.group(2)}valid"
    for spec in args.payload:
        name, _, flag = spec.partition("=")
        if name not in names or flag not in names or widths[flag] != 1:
            sys.exit(f"{args.netlist}: payload {spec} does not name two outputs of {args.module}")
        qualifier[name] = flag
    for name in args.data:
        if name not in names or widths[name] != 1 or CONTROL.search(name):
            sys.exit(f"{args.netlist}: data {name} is not a one-bit data output of {args.module}")
    control = [(w, n, net[n]) for w, n in outputs
               if (w == 1 or CONTROL.search(n)) and n not in qualifier and n not in args.data]
    payload = [(w, n) for w, n in outputs if n in qualifier]
    data = [(w, n) for w, n in outputs
            if not any(n == c for _, c, _ in control) and n not in qualifier]
    resets = [n for d, w, n in all_ports if d == "input" and RESET.search(n)]
    # Flags of packed struct ports, which the netlist flattens into plain buses
    fields = []
    for spec in args.control:
        match = re.fullmatch(r"\\?(.+)\[(\d+)(?::(\d+))?\]", spec)
        if not match or match.group(1) not in names:
            sys.exit(f"{args.netlist}: control bit {spec} is not an output of {args.module}")
        high, low = int(match.group(2)), int(match.group(3) or match.group(2))
        bits = f"[{high}:{low}]" if high != low else f"[{high}]"
        fields.append((high - low + 1, match.group(1) + bits, net[match.group(1)] + bits))
    control += fields
    if not control:
        sys.exit(f"{args.netlist}: {args.module} has no control output")
    # A pipeline without reset clears its valid flags only by shifting in idle input, so it
    # must name its latency
    if bool(resets) == bool(args.idle_cycles):
        sys.exit(f"{args.netlist}: {args.module} needs either a reset input or --idle-cycles")
    settle = args.idle_cycles or args.reset_cycles

    out = ["// Generated by dv/gate/gate_x_tb.py from the netlist's port list",
           "`timescale 1ns/10ps", "module tb_gate_x;", "  reg i_clk = 1'b0;"]
    for direction, width, name in all_ports:
        if name == "i_clk":
            continue
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if direction == "input":
            out.append(f"  reg {vector}{net[name]} = '0;")
        else:
            out.append(f"  wire {vector}{net[name]};")
    out.append("  integer errors = 0;")
    out.append("  integer data_unknown;")
    out.append("  integer cycle;")
    out.append("")
    connections = ",\n".join(f"      .{pin(name)}({net[name]})" for _, _, name in all_ports)
    out.append(f"  {args.module} u_dut (\n{connections}\n  );")
    out.append("")
    out.append("  always #1 i_clk = ~i_clk;")
    out.append("")
    out.append("  task check_outputs;")
    out.append("    begin")
    for width, name, expr in control:
        out.append(f"      if (^{expr} === 1'bx) begin")
        out.append(f"        $display(\"FAIL cycle %0d: {name} = %b\", cycle, {expr});")
        out.append("        errors = errors + 1;")
        out.append("      end")
    # A valid bus of one bit per channel qualifies its own slice of the payload
    for width, name in payload:
        lanes = widths[qualifier[name]]
        if width % lanes:
            sys.exit(f"{args.netlist}: {name} does not split into the {lanes} lanes of "
                     f"{qualifier[name]}")
        for lane in range(lanes):
            valid = f"{net[qualifier[name]]}[{lane}]" if lanes > 1 else net[qualifier[name]]
            field = (f"{net[name]}[{(lane + 1) * width // lanes - 1}:{lane * width // lanes}]"
                     if lanes > 1 else net[name])
            out.append(f"      if ({valid} === 1'b1 && ^{field} === 1'bx) begin")
            out.append(f"        $display(\"FAIL cycle %0d: {field} = %b while {valid} is asserted\", "
                       f"cycle, {field});")
            out.append("        errors = errors + 1;")
            out.append("      end")
    out.append("    end")
    out.append("  endtask")
    out.append("")
    out.append("  initial begin")
    for name in resets:
        out.append(f"    {net[name]} = '0;")
    out.append(f"    repeat ({settle}) @(posedge i_clk);")
    out.append("    @(negedge i_clk);")
    out.append("    cycle = 0;")
    out.append("    check_outputs;")
    for name in resets:
        out.append(f"    {net[name]} = '1;")
    out.append(f"    for (cycle = 1; cycle <= {args.check_cycles}; cycle = cycle + 1) begin")
    out.append("      @(negedge i_clk);")
    out.append("      check_outputs;")
    out.append("    end")
    out.append("    data_unknown = 0;")
    for width, name in data:
        out.append(f"    if (^{net[name]} === 1'bx) $display(\"NOTE data output {name} = %b\", {net[name]});")
        if width == 1:
            out.append(f"    if ({net[name]} === 1'bx) data_unknown = data_unknown + 1;")
            continue
        out.append(f"    for (cycle = 0; cycle < {width}; cycle = cycle + 1)")
        out.append(f"      if ({net[name]}[cycle] === 1'bx) data_unknown = data_unknown + 1;")
    bits = sum(w for w, _, _ in control)
    data_bits = sum(w for w, _ in data)
    start = "the last idle cycle" if args.idle_cycles else "the last reset cycle"
    out.append(f"    $display(\"NOTE {len(control)} control outputs ({bits} bits) checked over "
               f"{args.check_cycles + 1} cycles from {start}\");")
    out.append(f"    $display(\"NOTE control: {' '.join(n for _, n, _ in control)}\");")
    if payload:
        listed = ", ".join(n for _, n in payload)
        out.append(f"    $display(\"NOTE {listed} checked only while their valid is asserted\");")
    out.append(f"    $display(\"NOTE %0d of {data_bits} data output bits unknown at the end\", "
               "data_unknown);")
    out.append("    if (errors == 0) $display(\"PASS gate-x " + args.module + "\");")
    out.append("    else $display(\"FAIL gate-x " + args.module + ": %0d unknown control values\", errors);")
    out.append("    $finish;")
    out.append("  end")
    out.append("endmodule")
    print("\n".join(out))


if __name__ == "__main__":
    main()
