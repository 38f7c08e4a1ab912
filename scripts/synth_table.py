#!/usr/bin/env python3
"""Synthesis result tables"""

# Generates the full-design tables of doc/synthesis.rst from the reports,
# netlist and Yosys log of one make synth run. A missing or unreadable report
# section is an error.

import argparse
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
MACRO_PREFIX = "fakeregfile_"
FLOP_PREFIX = "DFF"
UNIT_LEVELS = 2


class ReportError(Exception):
    pass


def progress(text):
    print(f"[synth-table] {text}", file=sys.stderr)


def merge_indices(part):
    return re.sub(r"\[[0-9]+\]", "[*]", part, count=1)


def unit_of(parts):
    """Return the unit of an instance path: two levels, generate scopes kept."""
    unit = []
    levels = 0
    for part in parts:
        unit.append(merge_indices(part))
        if not part.startswith("g_"):
            levels += 1
        if levels == UNIT_LEVELS:
            break
    return ".".join(unit) if unit else "(top)"


def read_stat(path, top):
    """Read the local figures and submodules of every module in synth_stat.txt."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    modules = {}
    hierarchy_total = None
    current = None
    in_hierarchy = False
    header = re.compile(r"^=== (.+) ===$")
    cells_line = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
    type_line = re.compile(r"^\s+(\d+)\s+\S+\s+(\S+)$")
    submodule_count = re.compile(r"^\s+(\d+)\s+-\s+submodules$")
    submodule_line = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")
    area_line = re.compile(r"^\s+Chip area for module '\\?(.+)': ([0-9.]+)$")
    hierarchy_top = re.compile(rf"^\s+(\d+)\s+\S+\s+{re.escape(top)}$")

    for line in path.read_text().splitlines():
        match = header.match(line)
        if match:
            in_hierarchy = match.group(1) == "design hierarchy"
            current = None
            if not in_hierarchy:
                current = {"cells": None, "area": None, "flops": 0, "macros": {},
                           "children": [], "submodules": None}
                modules[match.group(1)] = current
            continue

        if in_hierarchy:
            match = hierarchy_top.match(line)
            if match and hierarchy_total is None:
                hierarchy_total = int(match.group(1))
            continue
        if current is None:
            continue

        match = cells_line.match(line)
        if match:
            current["cells"] = int(match.group(1))
            continue
        match = submodule_count.match(line)
        if match:
            current["submodules"] = int(match.group(1))
            continue
        match = area_line.match(line)
        if match:
            current["area"] = float(match.group(2))
            continue
        if current["submodules"] is not None:
            match = submodule_line.match(line)
            if match:
                current["children"].append((match.group(2), int(match.group(1))))
                continue
        match = type_line.match(line)
        if match and match.group(2) != "-":
            count, cell = int(match.group(1)), match.group(2)
            if cell.startswith(FLOP_PREFIX):
                current["flops"] += count
            elif cell.startswith(MACRO_PREFIX):
                current["macros"][cell] = current["macros"].get(cell, 0) + count

    if top not in modules:
        raise ReportError(f"{path} has no section for the top module {top}")
    if hierarchy_total is None:
        raise ReportError(f"{path} has no design hierarchy total for {top}")
    for name, module in modules.items():
        if module["cells"] is None or module["area"] is None:
            raise ReportError(f"{path}: no cell count or chip area for {name}")
        listed = sum(count for _, count in module["children"])
        if module["submodules"] is not None and listed != module["submodules"]:
            raise ReportError(f"{path}: {name} lists {listed} of its "
                              f"{module['submodules']} submodules")
    return modules, hierarchy_total


def add_units(modules, instances, top):
    """Add up the figures of every module instance into its unit."""
    units = {}

    def add(name, path, parents):
        if name in parents:
            raise ReportError(f"synth_stat.txt instantiates {name} inside itself")
        module = modules[name]
        total = units.setdefault(unit_of(path), {"cells": 0, "area": 0.0, "flops": 0,
                                                 "macros": {}})
        total["cells"] += module["cells"]
        total["area"] += module["area"]
        total["flops"] += module["flops"]
        for cell, count in module["macros"].items():
            total["macros"][cell] = total["macros"].get(cell, 0) + count
        for child, instance in instances[name]:
            add(child, path + instance.split("."), parents | {name})

    add(top, [], frozenset())
    return units


def read_instances(path, modules):
    """Read the instance names of every kept module from the netlist."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    header = re.compile(r"^module \\?(\S+) ?\(")
    instance = re.compile(r"^\s+\\?(\S+)\s+\\?(\S+)\s+\($")
    instances = {name: [] for name in modules}
    current = None
    with path.open() as netlist:
        for line in netlist:
            if line.startswith("module "):
                match = header.match(line)
                if not match:
                    raise ReportError(f"{path}: module line cannot be read: {line.strip()}")
                current = match.group(1)
                continue
            if current is None or not line.startswith("  ") or not line.endswith("(\n"):
                continue
            match = instance.match(line)
            if match and match.group(1) in modules:
                if current not in instances:
                    raise ReportError(f"{path}: module {current} is not in synth_stat.txt")
                instances[current].append((match.group(1), match.group(2)))

    # Check the netlist against the statistics
    for name, module in modules.items():
        listed = {}
        for child, _ in instances[name]:
            listed[child] = listed.get(child, 0) + 1
        if listed != dict(module["children"]):
            raise ReportError(f"{path}: the instances in {name} differ from synth_stat.txt")
    return instances


def read_blocks(path):
    """Read the worst path of every block from synth_setup_blocks.rpt."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("Block"):
        raise ReportError(f"{path} has no header line")
    row = re.compile(r"^(\S+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(\S+) -> (\S+)$")
    blocks = {}
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        match = row.match(line)
        if not match:
            raise ReportError(f"{path} line {number} cannot be read: {line}")
        blocks[match.group(1)] = (float(match.group(2)), match.group(4), match.group(5))
    if not blocks:
        raise ReportError(f"{path} lists no block")
    return blocks


def read_log(path):
    """Read the run time, CPU time, peak memory and ABC time of the Yosys log."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text()
    elapsed = re.search(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec\. CPU time: user ([0-9.]+) "
                        r"sys ([0-9.]+) \(\d+%\)\. Peak memory: (\d+)KB", text)
    abc = re.search(r"Took (\d+) seconds: abc ", text)
    if not elapsed:
        raise ReportError(f"{path} has no elapsed time line")
    if not abc:
        raise ReportError(f"{path} has no run time of the abc pass")
    seconds = 0.0
    for field in elapsed.group(1).split(":"):
        seconds = 60 * seconds + float(field)
    return {"wall": seconds, "user": float(elapsed.group(2)) + float(elapsed.group(3)),
            "memory": int(elapsed.group(4)) * 1024, "abc": int(abc.group(1))}


def block_unit(block, units):
    """Return the unit that holds a block, or the top if no unit does."""
    best = "(top)"
    for unit in units:
        if unit != "(top)" and (block == unit or block.startswith(unit + ".")):
            if best == "(top)" or len(unit) > len(best):
                best = unit
    return best


def short_pin(name):
    name = re.sub(r"/[A-Za-z0-9_]+$", "", name)
    return re.sub(r"\$_[A-Z0-9_]+_$", "", name)


def minutes(seconds):
    return f"{seconds / 60:.0f} minutes"


def list_table(header, rows):
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + rows:
        lines.append(f"   * - {row[0]}")
        for cell in row[1:]:
            lines.append(f"     - {cell}" if cell != "" else "     -")
    return "\n".join(lines)


def macro_text(macros):
    if not macros:
        return "none"
    return ", ".join(f"{count} {cell}" for cell, count in sorted(macros.items()))


def main():
    parser = argparse.ArgumentParser(description="Print the synthesis result tables "
                                     "of one make synth run as reStructuredText.")
    parser.add_argument("work", type=Path, help="WORK folder of the run (build/flow)")
    parser.add_argument("--design", default="mnr_top", help="DESIGN_NAME of the run")
    parser.add_argument("--variant", default="base", help="flow variant folder")
    args = parser.parse_args()

    reports = args.work / "reports" / PLATFORM / args.design / args.variant
    logs = args.work / "logs" / PLATFORM / args.design / args.variant
    try:
        progress(f"reading {reports / 'synth_stat.txt'}")
        modules, hierarchy_total = read_stat(reports / "synth_stat.txt", args.design)
        netlist = args.work / "results" / PLATFORM / args.design / args.variant / "1_2_yosys.v"
        progress(f"reading the instance names of {netlist}")
        instances = read_instances(netlist, modules)
        units = add_units(modules, instances, args.design)
        cells = sum(unit["cells"] for unit in units.values())
        if cells != hierarchy_total:
            raise ReportError(f"the units add up to {cells} cells, and the design "
                              f"hierarchy of synth_stat.txt to {hierarchy_total}")
        progress(f"{len(modules)} modules in {len(units)} units, {cells} cells")

        progress(f"reading {reports / 'synth_setup_blocks.rpt'}")
        blocks = read_blocks(reports / "synth_setup_blocks.rpt")
        progress(f"reading {logs / '1_2_yosys.log'}")
        run = read_log(logs / "1_2_yosys.log")
    except ReportError as error:
        print(f"[synth-table] error: {error}", file=sys.stderr)
        return 1

    # Join every block to its unit
    worst = {}
    for block, (slack, start, end) in blocks.items():
        unit = block_unit(block, units)
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, start, end)
    worst_slack, worst_start, worst_end = min(worst.values())

    # Sum the full design
    macros = {}
    for unit in units.values():
        for cell, count in unit["macros"].items():
            macros[cell] = macros.get(cell, 0) + count
    summary = [
        ["Cells", f"{cells:,}"],
        ["Area", f"{sum(unit['area'] for unit in units.values()):,.1f} um\\ :sup:`2`"],
        ["Flops", f"{sum(unit['flops'] for unit in units.values()):,}"],
        ["Register-file macros", macro_text(macros)],
        ["Worst setup slack at WC", f"{worst_slack:+,.1f} ps"],
        ["Worst path", f"``{short_pin(worst_start)}`` to ``{short_pin(worst_end)}``"],
        ["Yosys run time", f"{minutes(run['wall'])} ({minutes(run['abc'])} in ABC), "
                           f"{minutes(run['user'])} of CPU time"],
        ["Yosys peak memory", f"{run['memory'] / 2**30:.1f} GB"],
    ]

    # List the units, largest first
    rows = []
    for name, unit in sorted(units.items(), key=lambda item: -item[1]["cells"]):
        if name in worst:
            slack, start, end = worst[name]
            slack_text = f"{slack:+,.1f}"
            path_text = f"``{short_pin(start)}`` to ``{short_pin(end)}``"
        else:
            slack_text = "no path"
            path_text = "no timed endpoint"
        rows.append([f"``{name}``", f"{unit['cells']:,}", f"{unit['area']:,.1f}",
                     f"{unit['flops']:,}", macro_text(unit["macros"]), slack_text, path_text])

    print(list_table(["Figure", "Value"], summary))
    print()
    print(list_table(["Unit", "Cells", "Area (um\\ :sup:`2`)", "Flops", "Macros",
                      "Worst setup slack (ps)", "Worst path"], rows))
    progress(f"{len(rows)} units, worst setup slack {worst_slack:.1f} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
