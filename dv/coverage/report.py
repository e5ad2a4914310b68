#!/usr/bin/env python3
"""Coverage report."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

# Units by file name prefix; the first match wins
UNITS = [
    ("link_rx", ("psc_link_", "psc_crc32", "psc_round_timer")),
    ("cmd_ctrl", ("psc_cmd_", "psc_layout_table")),
    ("det_build", ("psc_det_",)),
    ("win_store", ("psc_store_bank", "psc_win_store", "psc_seam_store")),
    ("adj_gen", ("psc_adj_", "psc_seam_adj")),
    ("uf_engine", ("psc_uf_",)),
    ("peel", ("psc_peel",)),
    ("win_sched", ("psc_sched_", "psc_win_sched", "psc_seam_sched")),
    ("frame_out", ("psc_frame_", "psc_result_queue")),
    ("health_csr", ("psc_health_csr", "psc_csr_counters", "psc_fault_log", "psc_event_merge")),
    ("decoders", ("psc_tile_decoder", "psc_seam_decoder", "psc_seam_reader", "psc_reg_fifo")),
    ("common", ("psc_",)),
]

POINT = re.compile(r"^C '(.*)' (\d+)$")


def unit_of(path):
    name = Path(path).name
    for unit, prefixes in UNITS:
        if name.startswith(prefixes):
            return unit
    return None


def read_lines(path):
    """Line counts of each RTL file of an lcov trace, each source line once over the instances."""
    lines = defaultdict(dict)
    source = None
    for text in Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            source = text[3:]
        elif text.startswith("DA:"):
            number, hits = text[3:].split(",")[:2]
            key = int(number)
            lines[source][key] = max(lines[source].get(key, 0), int(hits))
        elif text == "end_of_record":
            source = None
    return lines


def read_branches(path):
    """Branch points of each RTL file of the merged data, each source point once.

    Verilator's branch points are the arms of if and case statements, each named by file, line,
    column and arm, and repeated for every instance (eight lanes, two variants, two testbench
    tops). A source point counts as taken when any instance took it, as a source line does. The
    lcov trace is not used here, because it lists the statement-block points as branches too,
    once per line of the block and per instance. The count per instance is returned as well."""
    branches = defaultdict(dict)
    per_instance = [0, 0]
    for text in Path(path).read_text(errors="replace").splitlines():
        match = POINT.match(text)
        if not match:
            continue
        fields = dict(re.findall(r"\x01(\w+)\x02([^\x01]*)", "\x01" + match.group(1)))
        if fields.get("t") != "branch":
            continue
        source = fields.get("f", "")
        key = (fields.get("l"), fields.get("n"), fields.get("o"), fields.get("S"))
        hits = int(match.group(2))
        branches[source][key] = max(branches[source].get(key, 0), hits)
        if is_design(source):
            per_instance[0] += 1 if hits > 0 else 0
            per_instance[1] += 1
    return branches, per_instance


def is_design(source):
    """Files of the design RTL; bound checkers are testbench code."""
    return "/rtl/" in "/" + source and not source.endswith("_checker.sv")


def read_user_points(path):
    """Cover points of the merged data: name to hit count."""
    points = {}
    for text in Path(path).read_text().splitlines():
        match = POINT.match(text)
        if not match:
            continue
        fields = dict(re.findall(r"\x01(\w+)\x02([^\x01]*)", "\x01" + match.group(1)))
        if fields.get("t") != "user":
            continue
        name = f"{fields.get('h', '?')}.{fields.get('o', '?')}"
        points[name] = points.get(name, 0) + int(match.group(2))
    return points


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point report of the RTL.")
    parser.add_argument("--info", required=True, help="lcov trace of the merged runs")
    parser.add_argument("--data", required=True, help="merged coverage data, for the branches and the cover points")
    parser.add_argument("--plan", required=True, help="cover points of the test plan, one name a line")
    parser.add_argument("--min", type=float, default=90.0, help="least percentage of lines and of branches")
    parser.add_argument("--known-short", action="store_true",
                        help="report a shortfall of the percentages or cover points, listed as a known issue, "
                             "without failing; missing or unreadable data still fails")
    args = parser.parse_args()

    lines = read_lines(args.info)
    branches, per_instance = read_branches(args.data)
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    files = 0
    for source in sorted(set(lines) | set(branches)):
        if not is_design(source):
            continue
        unit = unit_of(source)
        if unit is None:
            continue
        files += 1
        counts = per_unit[unit]
        counts[0] += sum(1 for hits in lines[source].values() if hits > 0)
        counts[1] += len(lines[source])
        counts[2] += sum(1 for hits in branches[source].values() if hits > 0)
        counts[3] += len(branches[source])
    if files == 0:
        print("coverage: no RTL file in the trace")
        return 1

    # Print each unit and the total
    total = [0, 0, 0, 0]
    print(f"{'unit':<12} {'lines':>17} {'branches':>17}")
    for unit, _ in UNITS:
        if unit not in per_unit:
            continue
        counts = per_unit[unit]
        total = [a + b for a, b in zip(total, counts)]
        print(f"{unit:<12} {counts[0]:6}/{counts[1]:<6} {100.0 * counts[0] / max(counts[1], 1):5.1f}% "
              f"{counts[2]:6}/{counts[3]:<6} {100.0 * counts[2] / max(counts[3], 1):5.1f}%")
    line_pct = 100.0 * total[0] / max(total[1], 1)
    branch_pct = 100.0 * total[2] / max(total[3], 1)
    print(f"{'total':<12} {total[0]:6}/{total[1]:<6} {line_pct:5.1f}% {total[2]:6}/{total[3]:<6} {branch_pct:5.1f}%")
    print(f"branches counted once per instance: {per_instance[0]}/{per_instance[1]} "
          f"{100.0 * per_instance[0] / max(per_instance[1], 1):.1f}%")

    # Check the cover points of the test plan
    points = read_user_points(args.data)
    plan = [w.split("#", 1)[0].strip() for w in Path(args.plan).read_text().splitlines()]
    plan = [w for w in plan if w]
    missed = []
    for name in plan:
        hits = sum(count for point, count in points.items() if point == name or point.endswith("." + name))
        found = any(point == name or point.endswith("." + name) for point in points)
        print(f"cover {name}: {hits if found else 'not built'}")
        if hits == 0:
            missed.append(name)

    short = False
    if line_pct < args.min or branch_pct < args.min:
        print(f"coverage: lines {line_pct:.1f}% and branches {branch_pct:.1f}%, below {args.min:.0f}%")
        short = True
    if missed:
        print(f"coverage: {len(missed)} of {len(plan)} cover points of the test plan not hit: {' '.join(missed)}")
        short = True
    if not plan or not points:
        print("coverage: the test plan lists no cover point, or the runs counted none")
        return 1
    if short and args.known_short:
        print("coverage: short of the target, a known issue (doc/known_issues.rst)")
        return 0
    print(f"coverage: {'fail' if short else 'pass'}")
    return 1 if short else 0


if __name__ == "__main__":
    sys.exit(main())
