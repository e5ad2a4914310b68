#!/usr/bin/env python3
"""Mutant runs."""

import argparse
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


def make_copy(folder, vectors=None):
    """A tree that shares everything with the repository but holds its own copy of rtl/.

    With vectors, the copy's build folder links to that folder of scenario files, so a mutant
    run does not make them again."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for entry in ROOT.iterdir():
        if entry.name in ("rtl", "build", ".git"):
            continue
        (folder / entry.name).symlink_to(entry)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    if vectors is not None and vectors.is_dir():
        (folder / "build").mkdir()
        (folder / "build" / "vectors").symlink_to(vectors.resolve())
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
    # Drop BUILD too: make exports a command-line BUILD, and a copy that inherits it would run
    # in the caller's build folder and overwrite the stamps of the unchanged tests
    dropped = ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "BUILD")
    env = {k: v for k, v in os.environ.items() if k not in dropped}
    env["TEST_TIMEOUT"] = str(timeout)
    return env


def run_make(folder, target, timeout):
    """Run one target in the copy; returns the exit code, or None when the wall clock ran out."""
    command = ["make", "--no-print-directory", "-C", str(folder), target, "BUILD=build",
               f"TEST_TIMEOUT={timeout}"]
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


def changed_copy(row, work, vectors=None):
    """A copy of the tree with the row's change applied, and the problem if it did not apply."""
    folder = make_copy(work / row["id"], vectors)
    return folder, apply_change(folder, row)


def run_one(row, work, timeout, vectors=None):
    folder, problem = changed_copy(row, work, vectors)
    if problem:
        return row, "mismatch", problem, 0.0
    start = time.monotonic()
    status = run_test(folder, row["test"], timeout)
    verdict = {"pass": "survived", "fail": "killed", "nobuild": "no build"}.get(status, status)
    return row, verdict, "", time.monotonic() - start


def read_waivers(path, rows):
    """Waived survivors: id to reason."""
    waivers = {}
    for line in (path.read_text().splitlines() if path.exists() else []):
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
    return waivers


def selected_rows(args):
    """Rows of the enabled units; every enabled unit must have rows."""
    if not args.enabled.exists():
        raise SystemExit(f"{args.enabled} is missing")
    units = read_words(args.enabled)
    rows = read_table(args.table)
    if not units:
        raise SystemExit("no unit is enabled in dv/mutants/enabled.txt, so no mutant runs")
    missing = [unit for unit in units if not any(row["unit"] == unit for row in rows)]
    if missing:
        raise SystemExit(f"enabled units without rows in the table: {' '.join(missing)}")
    return rows, [row for row in rows if row["unit"] in units]


def verdict_path(work, mutant):
    return work / f"{mutant}.verdict"


def report(args, rows, selected):
    """Collect the verdict of every selected row; fails unless each is killed or waived."""
    waivers = read_waivers(args.waivers, rows)
    results = []
    for row in selected:
        path = verdict_path(args.work, row["id"])
        verdict = path.read_text().strip() if path.exists() else "not run"
        if verdict == "survived" and row["id"] in waivers:
            verdict = "survived, waived"
        results.append((row, verdict))
    out = args.work / "report.tsv"
    with out.open("w") as handle:
        handle.write("id\tunit\ttest\tverdict\n")
        for row, verdict in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\n")
    counts = {}
    for _, verdict in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    print(f"mutants: {len(results)} rows; " + ", ".join(f"{n} {v}" for v, n in sorted(counts.items())) +
          f" (report {out})")
    bad = [row["id"] for row, verdict in results if verdict not in ("killed", "survived, waived")]
    if bad:
        print(f"mutants: not killed {' '.join(bad)}")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description="Apply enabled mutants to copies of rtl/ and run their tests.")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--enabled", type=Path, default=HERE / "enabled.txt")
    parser.add_argument("--waivers", type=Path, default=HERE / "waivers.tsv")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--vectors", type=Path, help="folder of scenario files that the copies share")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds of one run")
    mode = parser.add_mutually_exclusive_group(required=True)
    mode.add_argument("--list", action="store_true", help="print id:test of every enabled row")
    mode.add_argument("--one", metavar="ID", help="run one row and write its verdict")
    mode.add_argument("--report", action="store_true", help="collect the verdicts of every enabled row")
    mode.add_argument("--copy", metavar="ID", help="make the changed copy of one row for a proof")
    args = parser.parse_args()

    rows, selected = selected_rows(args)
    read_waivers(args.waivers, rows)
    if args.list:
        print(" ".join(f"{row['id']}:{row['test']}" for row in selected))
        return 0
    if args.report:
        return report(args, rows, selected)
    if args.copy:
        matches = [row for row in rows if row["id"] == args.copy]
        if not matches:
            raise SystemExit(f"{args.copy} is not a row of the table")
        folder, problem = changed_copy(matches[0], args.work)
        if problem:
            raise SystemExit(f"{args.copy}: {problem}")
        print(f"mutant {args.copy}: copy in {folder}")
        return 0

    # Run one row; the make rule that calls this has already passed the row's test unchanged
    matches = [row for row in selected if row["id"] == args.one]
    if not matches:
        raise SystemExit(f"{args.one} is not an enabled row of the table")
    args.work.mkdir(parents=True, exist_ok=True)
    verdict_path(args.work, args.one).unlink(missing_ok=True)
    row, verdict, problem, seconds = run_one(matches[0], args.work, args.timeout, args.vectors)
    verdict_path(args.work, args.one).write_text(verdict + "\n")
    note = f" ({problem})" if problem else ""
    print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']} "
          f"against {row['test']}: {verdict} in {seconds:.0f} s{note}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
