#!/usr/bin/env python3
# Netlist cut for one unit

import argparse
import re
import sys

MODULE_START = re.compile(r"^\s*module\s+(\\\S+|[\w$]+)")
MODULE_END = re.compile(r"^\s*endmodule\b")
INSTANCE = re.compile(r"^(\s*)(\\\S+|[\w$]+)(\s+)(\\\S+\s|[\w$\[\]]+)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1"}


def base_name(name):
    return re.sub(r"\$\d+$", "", name.lstrip("\\"))


def split_modules(lines):
    modules = []
    current = None
    for line in lines:
        if current is None:
            match = MODULE_START.match(line)
            if match:
                current = {"name": match.group(1).lstrip("\\"), "lines": []}
            elif line.strip():
                modules.append({"name": None, "lines": [line]})
                continue
        if current is not None:
            current["lines"].append(line)
            if MODULE_END.match(line):
                modules.append(current)
                current = None
    if current is not None:
        sys.exit("eq_unit: module %s has no endmodule" % current["name"])
    return modules


def main():
    parser = argparse.ArgumentParser(description="keep one unit of a hierarchical netlist")
    parser.add_argument("netlist")
    parser.add_argument("--open", required=True, help="unit left in, or - for the glue alone")
    parser.add_argument("--units", required=True, nargs="+", help="every kept unit")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    units = set(args.units)
    boxed = units - {args.open}
    with open(args.netlist) as handle:
        modules = split_modules(handle.readlines())

    # Count the modules found, so a unit missing from the netlist stops the cut
    found = {base_name(module["name"]) for module in modules if module["name"]}
    missing = sorted(units - found)
    if missing:
        sys.exit("eq_unit: not in %s: %s" % (args.netlist, " ".join(missing)))

    # Drop the boxed units and point their instances at the box names
    #
    # Synthesis writes a unit with several places in variants (srg_llr,
    # srg_llr$1), but the reference has one box under the unit's own name.
    kept = 0
    renamed = 0
    cells = 0
    unit_cells = 0
    with open(args.output, "w") as out:
        for module in modules:
            if module["name"] and base_name(module["name"]) in boxed:
                continue
            if module["name"]:
                kept += 1
            for line in module["lines"]:
                match = INSTANCE.match(line)
                if match and match.group(2) not in KEYWORDS:
                    if base_name(match.group(2)) in boxed:
                        if match.group(2).lstrip("\\") != base_name(match.group(2)):
                            line = match.group(1) + base_name(match.group(2)) + line[match.end(2):]
                            renamed += 1
                    elif base_name(match.group(2)) not in found:
                        cells += 1
                        if base_name(module["name"]) == args.open:
                            unit_cells += 1
                out.write(line)
    print("eq_unit: %s open, %d modules kept, %d boxed units, %d variant instances renamed"
          % (args.open, kept, len(boxed), renamed))
    print("eq_unit: cells %d, %d of them in %s" % (cells, unit_cells, args.open))


if __name__ == "__main__":
    main()
