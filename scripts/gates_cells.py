#!/usr/bin/env python3
"""One simulation model file from the ASAP7 standard-cell Verilog models.

Usage: gates_cells.py OUTPUT [--no-udp] MODEL.v [MODEL.v ...]

The PDK files each repeat the same UDP tables, which are kept once. Their
specify blocks hold only zero delays and timing checks, and Icarus rejects
some of their edge paths, so each block is dropped and the delayed_ copies of
the pins that its timing checks drove are tied to the pins. With --no-udp
(Verilator, which has no UDP tables) the UDPs and every cell that uses them
are left out, for the testbench's own flop models to take their place.
"""
import re
import sys

PRIMITIVE = re.compile(r"^\s*primitive\s+(\w+).*?^\s*endprimitive\b[^\n]*\n", re.S | re.M)
MODULE = re.compile(r"^\s*module\s+(\w+).*?^\s*endmodule\b[^\n]*\n", re.S | re.M)
SPECIFY = re.compile(r"^\s*specify\b.*?^\s*endspecify\b[^\n]*\n", re.S | re.M)
DELAYED = re.compile(r"\bdelayed_(\w+)")


def main():
    args = sys.argv[1:]
    if len(args) < 2:
        sys.exit(__doc__)
    output = args.pop(0)
    no_udp = False
    if args[0] == "--no-udp":
        no_udp = True
        args.pop(0)
    primitives = {}
    modules = {}
    for path in args:
        text = open(path).read()
        for match in PRIMITIVE.finditer(text):
            primitives.setdefault(match.group(1), match.group(0))
        for match in MODULE.finditer(text):
            modules.setdefault(match.group(1), match.group(0))
    if not modules:
        sys.exit("gates_cells: no cell models read")
    kept = 0
    with open(output, "w") as out:
        out.write("`timescale 1ns / 10ps\n")
        if not no_udp:
            for body in primitives.values():
                out.write(body)
        for name, body in modules.items():
            if no_udp and any(re.search(rf"\b{udp}\s*\(", body) for udp in primitives):
                continue
            pins = sorted(set(DELAYED.findall(body)))
            ties = "".join(f"  assign delayed_{pin} = {pin};\n" for pin in pins)
            body, count = SPECIFY.subn(ties, body)
            if pins and count != 1:
                sys.exit(f"gates_cells: {name} has delayed pins outside one timing block")
            out.write(body)
            kept += 1
    print(f"gates_cells: {kept} cell models, {0 if no_udp else len(primitives)} UDPs in {output}")


if __name__ == "__main__":
    main()
