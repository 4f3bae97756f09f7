#!/usr/bin/env python3
"""Per-unit cells, flops and RAM macros from the flow's synthesis statistics."""

import re
import sys
from collections import defaultdict

FLOP = re.compile(r"^(ASYNC_DFF|DFF|SDF)")
MACRO = re.compile(r"^fake")
COUNT = re.compile(r"^\s*(\d+)(\s+)(\S+)(\s*)(.*?)\s*$")
AREA = re.compile(r"^(-|[0-9.]+([eE][+-]?[0-9]+)?)$")


class StatError(Exception):
    pass


def parse(path):
    """Return the local cell types and submodules of every module, and the total."""
    modules = {}
    total = None
    section = None
    listing = None
    with open(path) as stat:
        for line in stat:
            heading = re.match(r"^=== (.+) ===\s*$", line)
            if heading:
                section = heading.group(1)
                listing = None
                if section != "design hierarchy":
                    modules[section] = {"cells": defaultdict(int), "submodules": defaultdict(int)}
                continue
            if section is None:
                continue
            match = COUNT.match(line)
            if not match:
                continue
            number = int(match.group(1))

            # Skip the area column that a liberty file adds
            if match.group(5) and AREA.match(match.group(3)):
                label, indented = match.group(5), len(match.group(4)) >= 3
            else:
                label = (match.group(3) + match.group(4) + match.group(5)).strip()
                indented = len(match.group(2)) >= 3
            if section == "design hierarchy":
                if label == "cells" and listing is None:
                    total = number
                    listing = "done"
                continue
            if label in ("cells", "submodules"):
                listing = label
            elif indented and listing:
                modules[section][listing][label] += number
            else:
                listing = None
    if not modules:
        raise StatError("no module sections")

    # A unit without kept submodules has one section and no hierarchy total
    if total is None and len(modules) == 1:
        (only,) = modules.values()
        if not only["submodules"]:
            total = sum(only["cells"].values())
    if total is None:
        raise StatError("no design hierarchy total")
    return modules, total


def tally(modules, name, memo):
    """Cells, flops and macros of one module with its submodules."""
    if name in memo:
        return memo[name]
    if name not in modules:
        raise StatError(f"submodule {name} has no section")
    cells = flops = macros = 0
    for cell, number in modules[name]["cells"].items():
        cells += number
        if FLOP.match(cell):
            flops += number
        if MACRO.match(cell):
            macros += number
    for child, number in modules[name]["submodules"].items():
        child_cells, child_flops, child_macros = tally(modules, child, memo)
        cells += number * child_cells
        flops += number * child_flops
        macros += number * child_macros
    memo[name] = (cells, flops, macros)
    return memo[name]


def main():
    if len(sys.argv) != 3:
        print("usage: unit_report.py synth_stat.txt top")
        return 2
    path, top = sys.argv[1], sys.argv[2]
    print(f"units: reading {path}")
    try:
        modules, total = parse(path)
        if top not in modules:
            raise StatError(f"no section for {top}")
        memo = {}
        rows = defaultdict(lambda: [0, 0, 0, 0])
        for child, number in modules[top]["submodules"].items():
            unit = child.split("$", 1)[0].lstrip("\\")
            cells, flops, macros = tally(modules, child, memo)
            row = rows[unit]
            row[0] += number
            row[1] += number * cells
            row[2] += number * flops
            row[3] += number * macros
        own = dict(modules[top])
        own["submodules"] = {}
        own_cells, own_flops, own_macros = tally({top: own}, top, {})
        rows[f"{top} (own cells)"] = [1, own_cells, own_flops, own_macros]
        summed = sum(row[1] for row in rows.values())
        if summed != total:
            raise StatError(f"units add up to {summed} cells, the report total is {total}")
    except (OSError, StatError) as error:
        print(f"units: FAILED, {error}")
        return 1
    print(f"units: {'unit':<28} {'instances':>9} {'cells':>9} {'flops':>8} {'macros':>6}")
    for unit, (instances, cells, flops, macros) in sorted(rows.items(), key=lambda item: -item[1][1]):
        print(f"units: {unit:<28} {instances:>9} {cells:>9} {flops:>8} {macros:>6}")
    flops = sum(row[2] for row in rows.values())
    macros = sum(row[3] for row in rows.values())
    print(f"units: {'total':<28} {'':>9} {total:>9} {flops:>8} {macros:>6}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
