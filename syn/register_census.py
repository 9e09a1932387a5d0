#!/usr/bin/env python3
"""Count the register bits and macros of a flattened netlist by unit and by array.

Usage: register_census.py NETLIST [--register-cells REGEX] [--macro-cells REGEX] [--least BITS]

Instance names keep the RTL hierarchy, joined by dots. Every index in a name is replaced by [*],
so the bits of one array, and the copies of one array in generate loops, fall in one family. A
copy is one bank, port or monitor slice, told apart by the index of the unit's generate loop.
"""

import argparse
import collections
import re
import sys

INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
INDEX = re.compile(r"\[\d+\]")
UNIT_LOOP = re.compile(r"^(g_bank|g_umon|g_engine|u_frontend\.g_port)\[(\d+)\]")


def family_of(name):
    name = name.lstrip("\\")
    name = name.split("$", 1)[0]
    return INDEX.sub("[*]", name)


def copy_of(name):
    match = UNIT_LOOP.match(name.lstrip("\\"))
    return match.group(2) if match else ""


def unit_of(family):
    parts = family.split(".")
    # the banks' and ports' units sit one level down, the front end's shared units two
    if len(parts) > 2 and parts[0] in ("g_bank[*]", "u_frontend"):
        if parts[1] == "g_port[*]" and len(parts) > 3:
            return ".".join(parts[:4])
        if parts[1] == "u_shared" and len(parts) > 3:
            return ".".join(parts[:3])
        return ".".join(parts[:2])
    return parts[0] if len(parts) > 1 else "(top)"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist")
    parser.add_argument("--register-cells", default=r"^sg13g2_(s?df|dl)")
    parser.add_argument("--macro-cells", default=r"^RM_")
    parser.add_argument("--least", type=int, default=512,
                        help="list arrays of at least this many bits")
    args = parser.parse_args()

    register_cell = re.compile(args.register_cells)
    macro_cell = re.compile(args.macro_cells)
    families = collections.Counter()
    copies = collections.defaultdict(set)
    units = collections.Counter()
    macros = collections.Counter()
    total = 0

    with open(args.netlist) as netlist:
        for line in netlist:
            match = INSTANCE.match(line)
            if not match:
                continue
            cell, name = match.groups()
            if register_cell.search(cell):
                family = family_of(name)
                families[family] += 1
                copies[family].add(copy_of(name))
                units[unit_of(family)] += 1
                total += 1
            elif macro_cell.search(cell):
                macros[(unit_of(family_of(name)), cell)] += 1

    if total == 0:
        sys.exit(f"register_census.py: no register cells in {args.netlist}")

    print(f"register bits {total}")
    print()
    print("register bits by unit")
    for unit, bits in units.most_common():
        print(f"{bits:9d}  {unit}")
    print()
    print("macros by unit")
    for (unit, cell), count in sorted(macros.items()):
        print(f"{count:9d}  {unit}  {cell}")
    print()
    print(f"arrays of {args.least} bits or more: bits, copies, bits of one copy")
    for family, bits in families.most_common():
        if bits < args.least:
            break
        count = len(copies[family])
        print(f"{bits:9d} {count:4d} {bits // count:7d}  {family}")


if __name__ == "__main__":
    main()
