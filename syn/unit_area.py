#!/usr/bin/env python3
"""Cells, flip-flops, macros and area per unit of a flat netlist.

Usage: syn/unit_area.py NETLIST LIBERTY... [--depth N] [--registers BITS]

A cell belongs to the unit named by the first N parts of its instance name (u_admission, or
u_admission.u_arb with N=2). Areas come from the Liberty files; flip-flops are the cells with an ff
group there. A cell type that no library defines stops the script. With --registers, the script
lists instead every register of more than BITS flip-flops, named as in the RTL (the flip-flop's
instance name without its bit indices and cell suffix).
"""
import argparse
import collections
import gzip
import re
import sys


def read_liberty(path, areas, flops):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        cell = None
        for line in handle:
            match = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
            if match:
                cell = match.group(1)
                continue
            if cell is None:
                continue
            match = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
            if match and cell not in areas:
                areas[cell] = float(match.group(1))
            if re.match(r"\s*ff\s*\(", line):
                flops.add(cell)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("liberty", nargs="+")
    parser.add_argument("--depth", type=int, default=1)
    parser.add_argument("--registers", type=int)
    args = parser.parse_args()

    areas = {}
    flops = set()
    for path in args.liberty:
        read_liberty(path, areas, flops)

    instance = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$.\[\]]*)\s*\(")
    units = collections.defaultdict(lambda: [0, 0, 0, 0.0])
    registers = collections.Counter()
    in_module = False
    with open(args.netlist) as handle:
        for line in handle:
            if line.startswith("module "):
                if in_module:
                    sys.exit("error: more than one module; the netlist must be flat")
                in_module = True
                continue
            match = instance.match(line)
            if not match or match.group(1) in ("module", "input", "output", "wire", "assign"):
                continue
            cell, name = match.groups()
            if cell not in areas:
                sys.exit(f"error: no library defines {cell}")
            parts = name.lstrip("\\").split(".")
            unit = ".".join(parts[: args.depth]) if len(parts) > 1 else "(top)"
            row = units[unit]
            row[0] += 1
            row[1] += cell in flops
            row[2] += cell.startswith("fake")
            row[3] += areas[cell]
            if cell in flops:
                register = re.sub(r"(\[\d+\])+$", "", name.lstrip("\\").split("$")[0])
                registers[register] += 1

    if args.registers is not None:
        print(f"{'register':70} {'bits':>8}")
        for register, bits in sorted(registers.items(), key=lambda item: -item[1]):
            if bits > args.registers:
                print(f"{register:70} {bits:>8}")
        return

    total = [0, 0, 0, 0.0]
    print(f"{'unit':40} {'cells':>10} {'flops':>9} {'macros':>7} {'area_um2':>12}")
    for unit, row in sorted(units.items(), key=lambda item: -item[1][3]):
        print(f"{unit:40} {row[0]:>10} {row[1]:>9} {row[2]:>7} {row[3]:>12.1f}")
        total = [a + b for a, b in zip(total, row)]
    print(f"{'total':40} {total[0]:>10} {total[1]:>9} {total[2]:>7} {total[3]:>12.1f}")


if __name__ == "__main__":
    main()
