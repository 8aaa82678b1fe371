#!/usr/bin/env python3
"""Icarus reset check of one unit's gate netlist, written as a testbench.

Usage: gates_reset_tb.py NETLIST MODULE OUTPUT

Every input other than clk and rst_n is held at 0, its value while the slice
is in reset, and the pin reset is held for eight cycles. Over the 200 cycles
after it, the control outputs (valids, commits, the APB and FEC marks, the
monitor's read handshake) must be 0 or 1 on every cycle. The other outputs
are data and are only counted.
"""
import re
import sys

CONTROL = re.compile(
    r"^(apb_p\w+|irq|ctrl_soft_reset|ctrl_fe_commit|ctrl_cdc_prepare|ctrl_pm_(los|write|read)"
    r"|dm_fec_(valid|lane_mask|frame_start|start_lane|damaged)|\w+_valid|fe_ctrl_marked"
    r"|foe_ctrl_search_busy|pm_ctrl_read_(hit|only|wait|refused))$")


def ports(netlist, module):
    text = open(netlist).read()
    match = re.search(rf"^module {re.escape(module)}\(.*?^endmodule", text, re.S | re.M)
    if not match:
        sys.exit(f"gates_reset_tb: no module {module} in {netlist}")
    found = []
    for direction, width, name in re.findall(
            r"^\s*(input|output)\s*(?:\[(\d+):0\])?\s*(\w+);", match.group(0), re.M):
        found.append((direction, int(width) + 1 if width else 1, name))
    if not any(name == "clk" for _, _, name in found) or not any(
            name == "rst_n" for _, _, name in found):
        sys.exit(f"gates_reset_tb: {module} has no clk or rst_n")
    return found


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    netlist, module, output = sys.argv[1:]
    found = ports(netlist, module)
    lines = ["`timescale 1ns / 1ps", "module tb_gates_reset_unit;", "",
             "  reg clk = 1'b0;", "  reg rst_n = 1'b0;", "  integer cycle;",
             "  integer unknown_cycles = 0;", "  integer data_unknown = 0;", ""]
    for direction, width, name in found:
        if name in ("clk", "rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name}" + (" = '0;" if kind == "reg" else ";"))
    lines += ["", "  always #1.5 clk = ~clk;", "", f"  {module} u_unit ("]
    connections = [f"      .{name}({name})" for _, _, name in found]
    lines.append(",\n".join(connections))
    lines += ["  );", ""]
    control = [name for direction, _, name in found if direction == "output" and CONTROL.match(name)]
    data = [name for direction, _, name in found if direction == "output" and not CONTROL.match(name)]
    lines += ["  initial begin", "    repeat (8) @(negedge clk);", "    rst_n = 1'b1;",
              "    repeat (4) @(negedge clk);", "    for (cycle = 0; cycle < 200; cycle = cycle + 1) begin"]
    for name in control:
        lines += [f"      if ($isunknown({name})) begin",
                  "        unknown_cycles = unknown_cycles + 1;",
                  f"        if (unknown_cycles <= 5) $display(\"cycle %0d: {name} = %b\", cycle, {name});",
                  "      end"]
    lines += ["      @(negedge clk);", "    end"]
    for name in data:
        lines.append(f"    if ($isunknown({name})) data_unknown = data_unknown + 1;")
    lines += [f"    $display(\"{module}: {len(control)} control outputs checked, %0d of {len(data)} "
              f"data outputs hold X bits\", data_unknown);",
              "    if (unknown_cycles != 0) begin",
              f"      $display(\"gates reset: FAIL {module}, control outputs unknown %0d times\","
              " unknown_cycles);",
              "      $fatal(1);", "    end",
              f"    $display(\"gates reset: pass {module}\");", "    $finish;", "  end", "",
              "endmodule", ""]
    if not control:
        sys.exit(f"gates_reset_tb: {module} has no control output to check")
    open(output, "w").write("\n".join(lines))


if __name__ == "__main__":
    main()
