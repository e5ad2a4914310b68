#!/usr/bin/env python3
"""Mutant runs."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "operator", "test"]
MAX_WAIVERS = 2


def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def unescape(text):
    out = []
    chars = iter(text)
    for char in chars:
        if char == "\\":
            following = next(chars, "")
            out.append("\t" if following == "t" else following)
        else:
            out.append(char)
    return "".join(out)


def read_table(path):
    """Rows of the mutant table as dictionaries; comment lines and the header are skipped."""
    rows = []
    if not path.exists():
        return rows
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path}:{number}: expected {len(COLUMNS)} fields, found {len(fields)}")
        row = dict(zip(COLUMNS, fields))
        row["old"] = unescape(row["old"])
        row["new"] = unescape(row["new"])
        row["line"] = int(row["line"])
        rows.append(row)
    return rows


def read_words(path):
    """First words of the lines of a list file, without comments."""
    if not path.exists():
        return []
    words = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            words.append(line)
    return words


def make_copy(folder):
    """A tree that shares everything with the repository but holds its own copy of rtl/."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for entry in ROOT.iterdir():
        if entry.name in ("rtl", "build", ".git"):
            continue
        (folder / entry.name).symlink_to(entry)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    return folder


def apply_change(folder, row):
    """Replace the row's line in the copy; the old text must match exactly."""
    path = folder / row["file"]
    if not path.exists():
        return f"{row['file']} is gone"
    lines = path.read_text().split("\n")
    index = row["line"] - 1
    if index >= len(lines) or lines[index] != row["old"]:
        return f"{row['file']}:{row['line']} no longer reads as the old text"
    lines[index] = row["new"]
    path.write_text("\n".join(lines))
    return None


def child_env(timeout):
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    env["TEST_TIMEOUT"] = str(timeout)
    return env


def run_make(folder, target, timeout):
    """Run one target in the copy; returns the exit code, or None when the wall clock ran out."""
    command = ["make", "--no-print-directory", "-C", str(folder), target, f"TEST_TIMEOUT={timeout}"]
    log = folder / "make.log"
    with log.open("a") as handle:
        try:
            return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                  env=child_env(timeout), timeout=timeout * 3 + 60).returncode
        except subprocess.TimeoutExpired:
            return None


def run_test(folder, test, timeout):
    """Status word of a test in a copy: pass, fail, nobuild, timeout or error."""
    if run_make(folder, f"mutant-test-{test}", timeout) is None:
        return "timeout"
    status = folder / "build" / "mutant" / f"{test}.status"
    return status.read_text().strip() if status.exists() else "error"


def run_one(row, work, timeout):
    folder = make_copy(work / row["id"])
    problem = apply_change(folder, row)
    if problem:
        return row, "mismatch", problem, 0.0
    start = time.monotonic()
    status = run_test(folder, row["test"], timeout)
    verdict = {"pass": "survived", "fail": "killed", "nobuild": "no build"}.get(status, status)
    return row, verdict, "", time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description="Apply each enabled mutant to a copy of rtl/ and run its test.")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--enabled", type=Path, default=HERE / "enabled.txt")
    parser.add_argument("--waivers", type=Path, default=HERE / "waivers.tsv")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds of one run")
    parser.add_argument("--only", nargs="*", help="mutant ids to run")
    args = parser.parse_args()

    if not args.enabled.exists():
        raise SystemExit(f"{args.enabled} is missing")
    units = read_words(args.enabled)
    rows = read_table(args.table)
    waivers = {}
    for line in (args.waivers.read_text().splitlines() if args.waivers.exists() else []):
        if line.startswith("#") or not line.strip():
            continue
        mutant, _, reason = line.partition("\t")
        if not reason.strip():
            raise SystemExit(f"waiver of {mutant} has no reason")
        waivers[mutant.strip()] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        raise SystemExit(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    unknown = set(waivers) - {row["id"] for row in rows}
    if unknown:
        raise SystemExit(f"waivers name no row of the table: {' '.join(sorted(unknown))}")

    if not units:
        print("mutants: no unit is enabled in dv/mutants/enabled.txt, so no mutant runs")
        return 0
    selected = [row for row in rows if row["unit"] in units]
    if args.only:
        selected = [row for row in selected if row["id"] in args.only]
    missing = [unit for unit in units if not any(row["unit"] == unit for row in rows)]
    if missing:
        raise SystemExit(f"enabled units without rows in the table: {' '.join(missing)}")

    args.work.mkdir(parents=True, exist_ok=True)
    failures = []

    # Run each test once unchanged, since a mutant can only be killed by a test that passes
    tests = sorted({row["test"] for row in selected})
    print(f"mutants: {len(selected)} rows of units {' '.join(units)}; baseline of tests {' '.join(tests)}", flush=True)
    for test in tests:
        status = run_test(make_copy(args.work / f"baseline-{test}"), test, args.timeout)
        print(f"baseline {test}: {status}", flush=True)
        if status != "pass":
            failures.append(f"baseline {test} {status}")
    if failures:
        print("mutants: a baseline test does not pass, so no mutant can be judged")
        return 1

    # Run the mutants
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, args.work, args.timeout) for row in selected]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, problem, seconds = future.result()
            if verdict == "survived" and row["id"] in waivers:
                verdict = "survived, waived"
            results.append((row, verdict))
            note = f" ({problem})" if problem else ""
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: "
                  f"{verdict} in {seconds:.0f} s{note}", flush=True)

    # Report
    results.sort(key=lambda item: item[0]["id"])
    report = args.work / "report.tsv"
    with report.open("w") as handle:
        handle.write("id\tunit\ttest\tverdict\n")
        for row, verdict in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\n")
    counts = {}
    for _, verdict in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    print("mutants: " + ", ".join(f"{n} {v}" for v, n in sorted(counts.items())) + f" (report {report})")
    bad = [row["id"] for row, verdict in results if verdict not in ("killed", "survived, waived")]
    if bad:
        print(f"mutants: not killed {' '.join(bad)}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
