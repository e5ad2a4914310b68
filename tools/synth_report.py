#!/usr/bin/env python3
"""Synthesis summary of one variant of psc_top, or of one unit alone.

Reads the log and the reports that tools/psc_synth.tcl (or tools/psc_synth_unit.tcl with --unit)
wrote, prints worst and total negative slack, the worst path of each unit (of the unit alone),
cell area, cell count and macro count, and exits 1 when the log holds an error or a failed
constraint (SDC-002), or when a report is missing or cannot be parsed. Negative slack is reported,
not failed. A unit need not contain every macro; the top must.
"""

import argparse
import re
import sys
from pathlib import Path

MACRO_CELLS = ("fakeram7_2048x39", "fakeram7_256x32", "fakeram7_128x64")

# Units in the order of the summary; each has a report unit_NAME.rpt
UNITS = [
    ("reset_sync", "u_reset_sync"),
    ("link_rx", "u_link_rx"),
    ("cmd_ctrl", "u_cmd_ctrl"),
    ("det_build", "u_det_build"),
    ("win_store", "u_win_store"),
    ("win_sched", "u_win_sched"),
    ("decoder", "g_tile[*].u_decoder"),
    ("frame_out", "u_frame_out"),
    ("event_merge", "u_merge_*"),
    ("health_csr", "u_health_csr"),
    ("top", "registers of psc_top and output ports"),
]

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?(?:e[-+]?[0-9]+)?)"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"{path}: empty")
    return text


def check_log(path):
    """Refuse errors and constraints that did not run; return the layout estimate note."""
    text = read(path)
    problems = [line for line in text.splitlines() if "SDC-002" in line or line.startswith("ERROR")]
    if problems:
        raise ReportError(f"{path}: " + "; ".join(problems[:5]))
    match = re.search(r"\[FLOW-040\] (.*)", text)
    if not match:
        raise ReportError(f"{path}: no layout estimate note (FLOW-040)")
    return match.group(1)


def parse_results(path):
    text = read(path)
    fields = {}
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        match = re.search(rf"^{key} {NUMBER}$", text, re.MULTILINE)
        if not match:
            raise ReportError(f"{path}: no line '{key} N'")
        fields[key] = float(match.group(1))
    return fields


def parse_macros(path, required=True):
    """Count and area of each macro, from the lines 'count area cell' of the cell usage."""
    text = read(path)
    macros = []
    for cell in MACRO_CELLS:
        match = re.search(rf"^\s*([0-9]+)\s+{NUMBER}\s+{cell}\s*$", text, re.MULTILINE)
        if match:
            macros.append((cell, int(match.group(1)), float(match.group(2))))
        elif required:
            raise ReportError(f"{path}: no line for {cell}")
        else:
            macros.append((cell, 0, 0.0))
    return macros


def parse_path(path):
    """Start, end, slack and logic depth of the one path of a report_checks report."""
    text = read(path)
    start = re.search(r"^Startpoint ([^\s,]+)", text, re.MULTILINE)
    end = re.search(r"arrival at (\S+)", text)
    slack = re.search(rf"^\s*{NUMBER}\s+slack\b", text, re.MULTILINE)
    if not (start and end and slack):
        raise ReportError(f"{path}: no timed path (start, arrival and slack lines)")

    # Count the cells between start and end; a register's clock-to-output arc is not logic
    cells = []
    for line in text.splitlines():
        arc = re.search(r"\s(\S+)/\S+ -> \S+ \((\S+)\)", line)
        if arc and arc.group(1) not in cells:
            cells.append(arc.group(1))
    start_cell = start.group(1).rsplit("/", 1)[0]
    depth = len([cell for cell in cells if cell != start_cell])
    return {
        "start": start.group(1),
        "end": end.group(1),
        "slack": float(slack.group(1)),
        "depth": depth,
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--variant")
    parser.add_argument("--surgery")
    parser.add_argument("--unit", help="top module of a unit synthesized alone")
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()
    if args.unit:
        label = args.unit
        title = f"synth {args.unit} alone"
    elif args.variant and args.surgery:
        label = args.variant
        title = f"synth {args.variant} (SURGERY_EN={args.surgery})"
    else:
        parser.error("give --unit, or --variant and --surgery")

    try:
        estimate = check_log(args.dir / "synth.log")
        results = parse_results(args.dir / "results.rpt")
        macros = parse_macros(args.dir / "cells.rpt", required=not args.unit)
        if args.unit:
            paths = [(args.unit, parse_path(args.dir / "worst.rpt"))]
        else:
            paths = [(name, parse_path(args.dir / f"unit_{name}.rpt")) for name, _ in UNITS]
    except ReportError as error:
        print(f"synth {label}: FAIL: {error}")
        return 1

    lines = [
        f"{title}, ASAP7 SS RVT, clock 2083 ps",
        f"  worst slack {results['worst slack']:.1f} ps, "
        f"total negative slack {results['total negative slack']:.1f} ps "
        "(ideal clock, wires by fan-out, before repair)",
        f"  layout estimate: {estimate}",
        f"  cells {int(results['cells'])} ({int(results['registers'])} registers), "
        f"cell area {results['area']:.1f} um2, of which macros "
        f"{sum(area for _, _, area in macros):.1f} um2, macros "
        + ", ".join(f"{count} x {cell}" for cell, count, _ in macros),
        "  worst path of each unit (slack ps, logic depth, start -> end):",
    ]
    for name, found in paths:
        lines.append(
            f"    {name:<12} {found['slack']:>8.1f} {found['depth']:>4}  "
            f"{found['start']} -> {found['end']}"
        )
    args.out.write_text("\n".join(lines) + "\n")
    print(f"synth {label}: reports parsed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
