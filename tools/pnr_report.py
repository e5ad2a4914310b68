#!/usr/bin/env python3
"""Figures of one routed unit, from the reports of syn/layout_report.tcl and the router's.

Exits 2 when a report is missing, a section is absent or a line cannot be parsed, and 1 when a
figure misses: an unrouted net, a router DRC violation, negative setup or hold slack at either
corner, or a gap in the constraints. The figures are written to --out in every case.
"""

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
CORNERS = (("WC", "SS, 0.63 V, 100 C"), ("BC", "FF, 0.77 V, 25 C"))


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


def parse_fixed(path, patterns, repeated=()):
    """Read a report of known lines: each pattern once, the repeated ones any number of times."""
    found = {}
    extra = []
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip():
            continue
        for key, pattern in patterns.items():
            match = re.fullmatch(pattern, line)
            if match:
                if key in found:
                    raise ReportError(f"{path}:{number}: '{key}' given twice")
                found[key] = match.groups()
                break
        else:
            for pattern in repeated:
                match = re.fullmatch(pattern, line)
                if match:
                    extra.append(match.groups())
                    break
            else:
                raise ReportError(f"{path}:{number}: unparsed line: {line}")
    missing = [key for key in patterns if key not in found]
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(missing)}")
    return found, extra


def parse_drc(path):
    """Count the router's violations; every line of the report must belong to one."""
    count = 0
    kinds = {}
    forms = (r"\s+srcs:.*", r"\s+bbox = .*", r"\s+congestion information:.*", r"\s+comment:.*")
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip():
            continue
        match = re.fullmatch(r"violation type: (.+)", line)
        if match:
            count += 1
            kinds[match.group(1)] = kinds.get(match.group(1), 0) + 1
        elif count and any(re.fullmatch(form, line) for form in forms):
            continue
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    return count, kinds


def parse_route_log(path):
    """The router's own count of violations after its last iteration."""
    counts = []
    for line in read_lines(path):
        match = re.search(r"\[INFO DRT-0199\]\s+Number of violations = ([0-9]+)\.", line)
        if match:
            counts.append(int(match.group(1)))
    if not counts:
        raise ReportError(f"{path}: no count of violations (DRT-0199)")
    return counts[-1]


def parse_flow_time(path):
    """Wall clock and peak memory of the flow, as /usr/bin/time -v gives them."""
    wall = memory = None
    for line in read_lines(path):
        match = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", line)
        if match:
            wall = match.group(1)
        match = re.search(r"Maximum resident set size \(kbytes\): ([0-9]+)", line)
        if match:
            memory = int(match.group(1))
    if wall is None or memory is None:
        raise ReportError(f"{path}: no wall clock or peak memory")
    return wall, memory


def collect(unit, flow, folder):
    base = f"asap7/{unit}/base"
    figures = {}

    cells, _ = parse_fixed(folder / "cells.rpt", {
        "cells": r"cells ([0-9]+)",
        "macros": r"macros ([0-9]+)",
        "cell area": rf"cell area {NUMBER}",
        "core": rf"core {NUMBER} by {NUMBER}",
    })
    figures["cells"] = int(cells["cells"][0])
    figures["macros"] = int(cells["macros"][0])
    figures["cell area"] = float(cells["cell area"][0])
    figures["core"] = (float(cells["core"][0]), float(cells["core"][1]))

    nets, unrouted_names = parse_fixed(folder / "nets.rpt", {
        "signal": r"signal nets ([0-9]+)",
        "routed": r"routed nets ([0-9]+)",
        "unrouted": r"unrouted nets ([0-9]+)",
    }, repeated=(r"unrouted net (\S+)",))
    figures["signal nets"] = int(nets["signal"][0])
    figures["routed nets"] = int(nets["routed"][0])
    figures["unrouted nets"] = int(nets["unrouted"][0])
    if figures["signal nets"] == 0:
        raise ReportError(f"{folder / 'nets.rpt'}: no signal net")
    if figures["routed nets"] + figures["unrouted nets"] != figures["signal nets"]:
        raise ReportError(f"{folder / 'nets.rpt'}: routed and unrouted nets do not add up")
    figures["unrouted names"] = [name for (name,) in unrouted_names]

    drc, kinds = parse_drc(flow / "reports" / base / "5_route_drc.rpt")
    logged = parse_route_log(flow / "logs" / base / "5_2_route.log")
    if drc != logged:
        raise ReportError(f"router report holds {drc} violations, its log says {logged}")
    figures["drc"] = drc
    figures["drc kinds"] = kinds

    for corner, _ in CORNERS:
        timing, _ = parse_fixed(folder / f"timing_{corner}.rpt", {
            "corner": r"corner (\S+)",
            "setup": rf"worst slack max {NUMBER}",
            "setup tns": rf"tns max {NUMBER}",
            "hold": rf"worst slack min {NUMBER}",
            "hold tns": rf"tns min {NUMBER}",
        })
        if timing["corner"][0] != corner:
            raise ReportError(f"timing_{corner}.rpt: times corner {timing['corner'][0]}")
        for key in ("setup", "setup tns", "hold", "hold tns"):
            figures[f"{corner} {key}"] = float(timing[key][0])
        gaps = [line for line in read_lines(folder / f"checks_{corner}.rpt") if line.strip()]
        figures[f"{corner} gaps"] = gaps

    figures["wall"], figures["memory"] = parse_flow_time(flow.parent / "flow.time")
    return figures


def misses(figures):
    found = []
    if figures["unrouted nets"]:
        found.append(f"{figures['unrouted nets']} unrouted nets")
    if figures["drc"]:
        found.append(f"{figures['drc']} router DRC violations")
    for corner, _ in CORNERS:
        for key, name in (("setup", "setup"), ("hold", "hold")):
            if figures[f"{corner} {key}"] < 0 or figures[f"{corner} {key} tns"] < 0:
                found.append(f"negative {name} slack at {corner}")
        if figures[f"{corner} gaps"]:
            found.append(f"constraint gaps at {corner}")
    return found


def summary(unit, figures, found):
    width, height = figures["core"]
    lines = [
        f"pnr {unit}: ASAP7 RVT, clock 2083 ps, routed in {figures['wall']}, "
        f"peak memory {figures['memory'] / 1e6:.1f} GB",
        f"  cells {figures['cells']} ({figures['macros']} macros), cell area {figures['cell area']:.1f} um2, "
        f"core {width:.1f} x {height:.1f} um, utilization {100 * figures['cell area'] / (width * height):.0f} %",
        f"  nets {figures['signal nets']}, routed {figures['routed nets']}, unrouted {figures['unrouted nets']}",
        f"  router DRC violations {figures['drc']}"
        + "".join(f", {count} {kind}" for kind, count in sorted(figures["drc kinds"].items())),
    ]
    for corner, label in CORNERS:
        lines.append(
            f"  {corner} ({label}): setup worst {figures[corner + ' setup']:.1f} ps, TNS "
            f"{figures[corner + ' setup tns']:.1f} ps; hold worst {figures[corner + ' hold']:.1f} ps, "
            f"TNS {figures[corner + ' hold tns']:.1f} ps")
        for gap in figures[f"{corner} gaps"][:10]:
            lines.append(f"  {corner} constraint gap: {gap.strip()}")
    for name in figures["unrouted names"][:10]:
        lines.append(f"  unrouted: {name}")
    lines.append(f"  result: {'met' if not found else 'missed: ' + ', '.join(found)}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--flow", required=True, type=Path, help="WORK_HOME of the flow")
    parser.add_argument("--dir", required=True, type=Path, help="folder of the layout reports")
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    try:
        figures = collect(args.unit, args.flow, args.dir)
    except ReportError as error:
        print(f"pnr {args.unit}: report error: {error}")
        return 2
    found = misses(figures)
    text = summary(args.unit, figures, found)
    args.out.write_text(text)
    print(text, end="")
    return 1 if found else 0


if __name__ == "__main__":
    sys.exit(main())
