#!/usr/bin/env python3
"""Summaries of one synthesis run.

Reads the reports that tools/synth.tcl wrote into BUILDDIR and writes two
summaries beside them:

  units.txt         cells, registers and area of each unit named by --units,
                    added up over its variants and places, with the kept
                    units inside it
  path_groups.txt   the worst path of the whole design and of each group of
                    the --groups file: slack, logic levels, start and end

Every number comes from a report line. A report or section that is missing,
cut short or not understood is an error, and the script exits 1 after it
has written what it could, so a target never reads a missing figure as zero.
"""

import argparse
import re
import sys
from pathlib import Path

SECTION = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+([\d.]+) cells$")
CELL = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
SUBMODULES = re.compile(r"^\s+\d+\s+- submodules$")
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)")
STARTPOINT = re.compile(r"^Startpoint ([^,\s]+)")
PATH_CELL = re.compile(r"\s(\S+)/(\S+) -> \S+ \((\S+)\)")

# Register cells of the ASAP7 library
REGISTER = re.compile(r"^(DFF|DHL|DLL|ASYNC_DFF|SDF)")


class ReportError(Exception):
    pass


def unit_of(module):
    """The unit of a written module: srg_llr for srg_llr$1, srg_llr$v2 or srg_llr__3fa2."""
    return re.sub(r"(\$v?\d+|__[0-9a-f]+)$", "", module)


def read_cells(path):
    """Own cells, area, registers and kept modules of each module of cells.txt."""
    if not path.exists():
        raise ReportError(f"{path} is missing")
    modules = {}
    name = None
    in_submodules = False
    for line in path.read_text().splitlines():
        match = SECTION.match(line)
        if match:
            name = match.group(1)
            modules[name] = {"cells": None, "area": None, "registers": 0, "sub": {}}
            in_submodules = False
            continue
        if name is None or not line.strip():
            continue
        entry = modules[name]
        if SUBMODULES.match(line):
            in_submodules = True
            continue
        match = CELLS.match(line)
        if match:
            entry["cells"] = int(match.group(1))
            entry["area"] = float(match.group(2))
            continue
        match = SUBMODULE.match(line)
        if in_submodules and match:
            entry["sub"][match.group(2)] = int(match.group(1))
            continue
        match = CELL.match(line)
        if match and REGISTER.match(match.group(3)):
            entry["registers"] += int(match.group(1))
    for name, entry in modules.items():
        if entry["cells"] is None:
            raise ReportError(f"{path}: section {name} has no line of cells and area")
    return modules


def unit_table(builddir, units):
    """Lines of units.txt, with the figures added up over variants and places."""
    modules = read_cells(builddir / "cells.txt")
    whole = modules.pop("design hierarchy", None)
    if whole is None:
        raise ReportError("cells.txt has no section of the design hierarchy")

    # Totals of each module with the kept modules inside it
    totals = {}

    def total(name):
        if name not in totals:
            if name not in modules:
                raise ReportError(f"cells.txt lists {name} as a submodule without a section of its own")
            entry = modules[name]
            cells, area, registers = entry["cells"], entry["area"], entry["registers"]
            for sub, count in entry["sub"].items():
                sub_cells, sub_area, sub_registers = total(sub)
                cells += count * sub_cells
                area += count * sub_area
                registers += count * sub_registers
            totals[name] = (cells, area, registers)
        return totals[name]

    # Places of each module, counted down from the top
    children = {sub for entry in modules.values() for sub in entry["sub"]}
    tops = [name for name in modules if name not in children]
    if len(tops) != 1:
        raise ReportError(f"cells.txt has {len(tops)} modules that no other module holds: {tops}")
    top = tops[0]
    places = {name: 0 for name in modules}

    def count_places(name, times):
        places[name] += times
        for sub, count in modules[name]["sub"].items():
            count_places(sub, times * count)

    count_places(top, 1)

    top_cells, top_area, top_registers = total(top)
    if top_cells != whole["cells"] or abs(top_area - whole["area"]) > 0.01 * max(1, len(modules)):
        raise ReportError(
            f"the modules add up to {top_cells} cells and {top_area:.3f} um2, "
            f"the design hierarchy gives {whole['cells']} and {whole['area']:.3f}"
        )

    lines = [
        "Unit                Places  Variants  Cells      Registers  Area (um2)",
    ]
    for unit in units:
        variants = [name for name in modules if unit_of(name) == unit]
        if not variants:
            lines.append(f"{unit:<20}removed by synthesis, no module of this unit is in the netlist")
            continue
        unit_places = sum(places[name] for name in variants)
        cells = sum(places[name] * total(name)[0] for name in variants)
        area = sum(places[name] * total(name)[1] for name in variants)
        registers = sum(places[name] * total(name)[2] for name in variants)
        lines.append(f"{unit:<20}{unit_places:<8}{len(variants):<10}{cells:<11}{registers:<11}{area:.3f}")
    lines.append(f"{'whole design':<20}{'1':<8}{'':<10}{top_cells:<11}{top_registers:<11}{top_area:.3f}")
    lines.append("")
    lines.append("Each unit counts every place and variant, with the units kept inside it.")
    return lines


def read_groups(path):
    """Group names of a groups file, in order."""
    names = []
    for line in Path(path).read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words:
            names.append(words[0])
    return names


def path_figures(lines, where):
    """Slack, levels, start and end of the first path in lines."""
    end = start = slack = None
    levels = 0
    for line in lines:
        match = ENDPOINT.match(line)
        if match and end is None:
            end, slack = match.group(1), float(match.group(2))
            continue
        if end is None:
            continue
        match = STARTPOINT.match(line)
        if match and start is None:
            start = match.group(1)
            continue
        match = PATH_CELL.search(line)
        if match and match.group(2) not in ("CLK", "CK"):
            levels += 1
        if "slack (" in line:
            break
    if end is None or start is None or slack is None:
        raise ReportError(f"{where}: no path with a start, an end and a slack")
    return slack, levels, start, end


def path_table(builddir, groups_file):
    """Lines of path_groups.txt, the whole design first."""
    errors = []
    timing = builddir / "timing.txt"
    if not timing.exists():
        raise ReportError(f"{timing} is missing")
    rows = [("whole design",) + path_figures(timing.read_text().splitlines(), str(timing))]

    if groups_file:
        source = builddir / "group_paths.txt"
        if not source.exists():
            raise ReportError(f"{source} is missing")
        text = source.read_text().splitlines()
        for name in read_groups(groups_file):
            try:
                first = text.index(f"=== group {name} ===")
            except ValueError:
                errors.append(f"group {name}: no section in group_paths.txt")
                continue
            try:
                last = text.index(f"=== end of group {name} ===", first)
            except ValueError:
                errors.append(f"group {name}: the section is cut short")
                continue
            section = text[first + 1:last]
            unmatched = [line for line in section if line.startswith("no object matches")]
            if unmatched:
                errors.extend(f"group {name}: {line}" for line in unmatched)
                continue
            if any(line.strip() == "no path is found" for line in section):
                errors.append(f"group {name}: no path is found between its starts and ends")
                continue
            try:
                rows.append((name,) + path_figures(section, f"group {name}"))
            except ReportError as error:
                errors.append(str(error))

    lines = ["Group               Slack (ps)  Levels  Start -> end"]
    for name, slack, levels, start, end in rows:
        lines.append(f"{name:<20}{slack:<12.1f}{levels:<8}{start} -> {end}")
    lines.append("")
    lines.append("Slacks are those of the report, by ideal clocks and before repair. Levels count")
    lines.append("the cells of the path after its start.")
    if not groups_file:
        lines.append("No path groups were asked for (SYN_PATH_GROUPS is empty).")
    return lines, errors


def main():
    parser = argparse.ArgumentParser(description="Summaries of a synthesis run.")
    parser.add_argument("builddir", type=Path)
    parser.add_argument("--groups", default="", help="file of named path groups")
    parser.add_argument("--units", default="", help="units to add up, as one list")
    args = parser.parse_args()

    failed = False
    units = list(dict.fromkeys(args.units.split()))
    if units:
        try:
            lines = unit_table(args.builddir, units)
            (args.builddir / "units.txt").write_text("\n".join(lines) + "\n")
            print("syn_report: area by unit")
            print("\n".join(lines))
        except ReportError as error:
            print(f"syn_report: FAILED, area by unit: {error}")
            failed = True
    else:
        print("syn_report: no units kept, so no area by unit")

    try:
        lines, errors = path_table(args.builddir, args.groups.strip())
        (args.builddir / "path_groups.txt").write_text("\n".join(lines + errors) + "\n")
        print("syn_report: worst paths")
        print("\n".join(lines))
        for error in errors:
            print(f"syn_report: FAILED, {error}")
        failed |= bool(errors)
    except ReportError as error:
        print(f"syn_report: FAILED, worst paths: {error}")
        failed = True

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
