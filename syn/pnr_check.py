#!/usr/bin/env python3
"""Check one routed unit from its layout summary and the router's DRC report."""

import re
import sys

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?|none)"
LAYOUT_LINES = {
    "design": re.compile(r"design (\S+)$"),
    "cells": re.compile(r"cells ([0-9]+) macros ([0-9]+)$"),
    "area": re.compile(r"area cells ([0-9.]+) macros ([0-9.]+) core ([0-9.]+)$"),
    "unrouted": re.compile(r"unrouted ([0-9]+)$"),
    "slack": re.compile(rf"slack (\S+) (\S+) setup {NUMBER} hold {NUMBER}$"),
    "worst": re.compile(rf"worst (\S+) setup {NUMBER} hold {NUMBER}$"),
}
DRC_LINES = [
    re.compile(r"violation type: (.*)$"),
    re.compile(r"\s*srcs:.*$"),
    re.compile(r"\s*congestion information:.*$"),
    re.compile(r"\s*bbox = .*$"),
    re.compile(r"\s*$"),
]
CORNERS = ("WC", "BC")


def read_layout(path, problems):
    found = {"worst": {}}
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        problems.append(f"no layout report ({error.strerror}: {path})")
        return found
    for number, line in enumerate(lines, 1):
        for kind, pattern in LAYOUT_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            problems.append(f"unparsed line {number} of {path}: {line!r}")
            continue
        if kind == "design":
            found["design"] = match.group(1)
        elif kind == "cells":
            found["cells"] = int(match.group(1))
            found["macros"] = int(match.group(2))
        elif kind == "area":
            found["area"] = float(match.group(1)) + float(match.group(2))
            found["core"] = float(match.group(3))
        elif kind == "unrouted":
            found["unrouted"] = int(match.group(1))
        elif kind == "worst":
            found["worst"][match.group(1)] = (match.group(2), match.group(3))
    return found


def count_drc(path, problems):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        problems.append(f"no DRC report ({error.strerror}: {path})")
        return None
    count = 0
    for number, line in enumerate(lines, 1):
        for pattern in DRC_LINES:
            if pattern.match(line):
                break
        else:
            problems.append(f"unparsed line {number} of {path}: {line!r}")
        if DRC_LINES[0].match(line):
            count += 1
    return count


def main():
    if len(sys.argv) != 4:
        print("usage: pnr_check.py UNIT LAYOUT_REPORT DRC_REPORT")
        return 2
    unit, layout_path, drc_path = sys.argv[1:]
    problems = []
    layout = read_layout(layout_path, problems)
    drc = count_drc(drc_path, problems)

    # Require every section
    for key in ("design", "cells", "area", "unrouted"):
        if key not in layout:
            problems.append(f"no {key} line in {layout_path}")
    for corner in CORNERS:
        if corner not in layout["worst"]:
            problems.append(f"no worst {corner} line in {layout_path}")

    # Flag violations
    if layout.get("unrouted", 0):
        problems.append(f"{layout['unrouted']} unrouted nets")
    if drc:
        problems.append(f"{drc} DRC violations")
    figures = []
    for corner in CORNERS:
        setup, hold = layout["worst"].get(corner, ("none", "none"))
        figures.append(f"{corner} setup {setup} hold {hold}")
        for check, slack in (("setup", setup), ("hold", hold)):
            if slack == "none":
                problems.append(f"no {check} path at {corner}")
            elif float(slack) < 0:
                problems.append(f"{check} slack {slack} ps at {corner}")

    # Print one summary line
    status = "passed" if not problems else "FAILED"
    print(
        f"pnr: {unit} {status}: {layout.get('cells', '?')} cells, "
        f"{layout.get('macros', '?')} macros, {layout.get('area', 0):.1f} of "
        f"{layout.get('core', 0):.1f} um2, {layout.get('unrouted', '?')} unrouted, "
        f"{drc if drc is not None else '?'} DRC, {', '.join(figures)} (ps)"
    )
    for problem in problems:
        print(f"pnr:   {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
