#!/usr/bin/env python3
"""Mutant draw."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

from run import COLUMNS, ROOT, HERE, apply_change, escape, make_copy, read_table, run_make

HEADER = """\
# Deliberate test bugs: each row is one line of RTL changed to a fault that a test should catch.
# A row is applied to a copy of the RTL by run.py, never to the product.
# Rows are drawn by draw.py, which only adds rows; a row leaves only if it does not build or its line is gone.
# Tabs and backslashes in the text columns are written as \\t and \\\\.
"""

SKIP_START = re.compile(
    r"^((input|output|inout|logic|wire|reg|bit|byte|int|integer|shortint|longint|genvar|parameter|"
    r"localparam|typedef|import|export|module|endmodule|package|endpackage|function|endfunction|task|"
    r"endtask|interface|endinterface|struct|enum|union|begin|end|endcase|generate|endgenerate|for|"
    r"always_ff|always_comb|always_latch|always|initial|final|bind|return)\b|[`.()])")
RESET = re.compile(r"\brst_n\w*")
TYPED_DECLARATION = re.compile(r"^[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*(\s*,\s*\w+)*\s*;$")
ASSERTION = re.compile(r"\b(assert|assume|cover|restrict|property|sequence|expect)\b")
CONTROL_WORDS = re.compile(r"\b(if|else|case|casez|casex)\b|\?|&&|\|\||==|!=|!(?!=)")
ENABLE_TARGET = re.compile(r"(_en\b|_en_|enable|valid|ready|_req\b|_req_|_ack\b|_ack_|busy|done|stall|grant|start)",
                           re.IGNORECASE)
CONTROL_TARGET = re.compile(r"state|" + ENABLE_TARGET.pattern, re.IGNORECASE)
CASE_ITEM = re.compile(r"^(\s*[\w:']+(?:\s*,\s*[\w:']+)*\s*:\s*)([\w.]+(?:\[[^\]]*\])?)(\s*<?=\s*)([^;]+)(;.*)$")
ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?)([\w.]+(?:\[[^\]]*\])*)(\s*<?=\s*)([^;]+)(;\s*)$")
SIM_ONLY_MACROS = ("SYNTHESIS",)


def split_comment(line):
    """Code and trailing line comment of a line."""
    index = line.find("//")
    return (line, "") if index < 0 else (line[:index], line[index:])


def candidate_lines(path):
    """Lines that are built by default and may carry a fault, with their class."""
    lines = path.read_text().split("\n")
    active = [True]
    in_comment = False
    in_assertion = False
    in_block = None
    for number, line in enumerate(lines, 1):
        code, _ = split_comment(line)
        stripped = code.strip()

        # Follow block comments and conditional text
        if in_comment:
            in_comment = "*/" not in line
            continue
        if stripped.startswith("/*"):
            in_comment = "*/" not in stripped
            continue
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            word, name = directive.groups()
            if word == "ifdef":
                active.append(False)
            elif word == "ifndef":
                active.append(name not in SIM_ONLY_MACROS)
            elif word == "elsif":
                active[-1] = False
            elif word == "else":
                active[-1] = not active[-1] and all(active[:-1])
            elif len(active) > 1:
                active.pop()
            continue
        if not all(active):
            continue

        # Skip assertions, properties and sequences
        if in_block:
            in_block = None if re.search(rf"\bend{in_block}\b", stripped) else in_block
            continue
        block = re.match(r"^(property|sequence)\b", stripped)
        if block:
            in_block = block.group(1)
            continue
        if in_assertion or ASSERTION.search(stripped):
            in_assertion = not stripped.endswith(";")
            continue

        # Skip blank lines, declarations, instances, structure and resets
        stripped = re.sub(r"^end\s+else\b", "else", stripped)
        if not stripped or SKIP_START.match(stripped) or TYPED_DECLARATION.match(stripped):
            continue
        if RESET.search(stripped):
            continue
        if '"' in stripped or "$" in stripped or stripped.endswith("("):
            continue
        if re.fullmatch(r"else(\s+begin(\s*:\s*\w+)?)?|[\w:', ]+:\s*begin(\s*:\s*\w+)?", stripped):
            continue

        assignment = ASSIGNMENT.match(code) or CASE_ITEM.match(code)
        target = assignment.group(2) if assignment else ""
        control = bool(CONTROL_WORDS.search(stripped) or CASE_ITEM.match(code) or CONTROL_TARGET.search(target))
        yield number, line, "control" if control else "data"


def depth_map(text):
    """Parenthesis depth before each character, and whether it lies in brackets."""
    depth, square, depths, inside = 0, 0, [], []
    for char in text:
        if char == ")":
            depth -= 1
        if char == "]":
            square -= 1
        depths.append(depth)
        inside.append(square > 0)
        if char == "(":
            depth += 1
        if char == "[":
            square += 1
    return depths, inside


def rhs_start(code):
    match = ASSIGNMENT.match(code) or CASE_ITEM.match(code)
    return match.start(4) if match else 0


def binary_at(code, index):
    before = code[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in ")]'_}")


def op_invert_condition(code, lines, number):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depths, _ = depth_map(code)
    start = match.end() - 1
    for end in range(start + 1, len(code)):
        if code[end] == ")" and depths[end] == depths[start]:
            return code[:start + 1] + "!(" + code[start + 1:end] + ")" + code[end:]
    return None


def op_swap_equality(code, lines, number):
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        return code[:match.start()] + ("!=" if match.group(1) == "==" else "==") + code[match.end():]
    return None


def op_swap_logical(code, lines, number):
    match = re.search(r"&&|\|\|", code)
    if not match:
        return None
    return code[:match.start()] + ("||" if match.group() == "&&" else "&&") + code[match.end():]


def op_swap_add_sub(code, lines, number):
    _, inside = depth_map(code)
    for match in re.finditer(r"(?<![+\-])([+\-])(?![+\-:=])", code):
        index = match.start()
        if index >= rhs_start(code) and not inside[index] and binary_at(code, index):
            return code[:index] + ("-" if match.group() == "+" else "+") + code[index + 1:]
    return None


def op_off_by_one(code, lines, number):
    _, inside = depth_map(code)
    start = rhs_start(code)
    for match in re.finditer(r"\b(\d+)'([dDhHbB])([0-9a-fA-F_]+)\b|(?<!['\w])(\d+)(?![\w'])", code):
        if match.start() < start or inside[match.start()]:
            continue
        if match.group(1):
            width, base, digits = int(match.group(1)), match.group(2).lower(), match.group(3).replace("_", "")
            radix = {"d": 10, "h": 16, "b": 2}[base]
            value = int(digits, radix)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            text = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
            return code[:match.start()] + f"{width}'{base}{text}" + code[match.end():]
        return code[:match.start()] + str(int(match.group(4)) + 1) + code[match.end():]
    return None


def op_stuck_enable(code, lines, number):
    match = ASSIGNMENT.match(code)
    if not match or not ENABLE_TARGET.search(match.group(2)):
        return None
    constant = match.group(4).strip() in ("'0", "1'b0", "0", "'b0")
    return code[:match.start(4)] + ("'1" if constant else "'0") + code[match.end(4):]


def op_swap_case_target(code, lines, number):
    """Give the line the value that another item of the same case writes to its target."""
    match = CASE_ITEM.match(code) or ASSIGNMENT.match(code)
    if not match:
        return None
    target, value = match.group(2), match.group(4).strip()
    first = number
    while first > 1 and not re.search(r"\bcase[zx]?\s*\(", lines[first - 1]):
        first -= 1
    last = number
    while last < len(lines) and not re.search(r"\bendcase\b", lines[last - 1]):
        last += 1
    if not re.search(r"\bcase[zx]?\s*\(", lines[first - 1]) or not re.search(r"\bendcase\b", lines[last - 1]):
        return None
    for other in lines[first:last - 1]:
        other_code = split_comment(other)[0]
        item = CASE_ITEM.match(other_code) or ASSIGNMENT.match(other_code)
        if item and item.group(2) == target and item.group(4).strip() != value:
            return code[:match.start(4)] + item.group(4).strip() + code[match.end(4):]
    return None


def op_drop_or_term(code, lines, number):
    depths, _ = depth_map(code)
    for match in re.finditer(r"\|\||(?<![|])\|(?![|=])", code):
        index = match.start()
        if index < rhs_start(code) or not binary_at(code, index):
            continue
        stops = r"\|\||\?|:|;|,|\)" if match.group() == "||" else r"\|\||\||&&|\?|:|;|,|\)"
        end = len(code)
        for stop in re.finditer(stops, code[match.end():]):
            position = match.end() + stop.start()
            if depths[position] <= depths[index]:
                end = position
                break
        return code[:index].rstrip() + (" " if end < len(code) and code[end] not in ");," else "") + code[end:]
    return None


def op_swap_bitwise(code, lines, number):
    for match in re.finditer(r"(?<![&|])([&|])(?![&|=])", code):
        if match.start() >= rhs_start(code) and binary_at(code, match.start()):
            return code[:match.start()] + ("|" if match.group() == "&" else "&") + code[match.end():]
    return None


def op_drop_negation(code, lines, number):
    match = re.search(r"(!|~)(?![=&|^])", code)
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


def op_swap_relational(code, lines, number):
    depths, _ = depth_map(code)
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for match in re.finditer(r"(?<![<>=\-])(<=|>=|<|>)(?![<>=])", code):
        if depths[match.start()] > 0:
            return code[:match.start()] + swap[match.group()] + code[match.end():]
    return None


def op_invert_value(code, lines, number):
    match = ASSIGNMENT.match(code) or CASE_ITEM.match(code)
    if not match:
        return None
    return code[:match.start(4)] + "~(" + match.group(4).strip() + ")" + code[match.end(4):]


OPERATORS = [
    ("invert_condition", op_invert_condition),
    ("swap_equality", op_swap_equality),
    ("swap_logical", op_swap_logical),
    ("swap_add_sub", op_swap_add_sub),
    ("off_by_one", op_off_by_one),
    ("stuck_enable", op_stuck_enable),
    ("swap_case_target", op_swap_case_target),
    ("drop_or_term", op_drop_or_term),
    ("swap_bitwise", op_swap_bitwise),
    ("drop_negation", op_drop_negation),
    ("swap_relational", op_swap_relational),
    ("invert_value", op_invert_value),
]


def faults(path, number, line):
    """Operators that change the line, each with the new line."""
    lines = path.read_text().split("\n")
    code, comment = split_comment(line)
    found = []
    for name, operator in OPERATORS:
        new_code = operator(code, lines, number)
        if new_code is not None and new_code != code:
            found.append((name, new_code + comment))
    return found


def random_source(path, seed, size):
    """A fixed byte stream for shuf, from the seed."""
    with path.open("wb") as handle:
        for block in range(size // 32 + 1):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffled(entries, source):
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(entries) + "\n",
                            capture_output=True, text=True, check=True)
    return [entry for entry in result.stdout.split("\n") if entry]


def main():
    parser = argparse.ArgumentParser(description="Draw RTL lines with shuf and append one fault each to the table.")
    parser.add_argument("files", nargs="+", type=Path, help="unit files, as rtl/psc_NAME.sv")
    parser.add_argument("--count", type=int, required=True, help="rows to add, half of them in control logic")
    parser.add_argument("--seed", default="pescara", help="seed of the random source")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST",
                        help="test that should catch faults of a unit (default: the unit name)")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants" / "draw")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--unit", help="unit name of every file given (default: each file's own name)")
    args = parser.parse_args()

    tests = dict(entry.split("=", 1) for entry in args.test)
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)

    # Collect candidate lines per class
    pools = {"control": [], "data": []}
    for path in args.files:
        relative = path.resolve().relative_to(ROOT).as_posix()
        for number, line, kind in candidate_lines(ROOT / relative):
            if (relative, number) not in taken and faults(ROOT / relative, number, line):
                pools[kind].append(f"{relative}:{number}")
    wanted = {"control": (args.count + 1) // 2, "data": args.count // 2}
    print(f"draw: {len(pools['control'])} control and {len(pools['data'])} data lines in {len(args.files)} files",
          flush=True)

    # Check that every test builds unchanged
    args.work.mkdir(parents=True, exist_ok=True)
    units = {args.unit or Path(p).stem.removeprefix("psc_") for p in map(str, args.files)}
    for unit in sorted(units):
        test = tests.get(unit, unit)
        if run_make(make_copy(args.work / "baseline"), f"mutant-check-{test}", args.timeout) != 0:
            raise SystemExit(f"draw: test {test} of unit {unit} does not build unchanged")

    # Draw lines once per class and keep the first fault of each that builds
    source = args.work / "random-source.bin"
    random_source(source, args.seed, 1 << 20)
    new_rows = []
    for kind in ("control", "data"):
        for entry in shuffled(pools[kind], source):
            if sum(row["class"] == kind for row in new_rows) == wanted[kind]:
                break
            file, number = entry.rsplit(":", 1)
            number = int(number)
            line = (ROOT / file).read_text().split("\n")[number - 1]
            unit = args.unit or Path(file).stem.removeprefix("psc_")
            # Pick an operator from the seed; inverting the whole value is the last resort
            options = faults(ROOT / file, number, line)
            primary = [option for option in options if option[0] != "invert_value"]
            fallback = [option for option in options if option[0] == "invert_value"]
            first = int(hashlib.sha256(f"{args.seed}:{entry}".encode()).hexdigest(), 16) % max(len(primary), 1)
            for name, new_line in primary[first:] + primary[:first] + fallback:
                row = {"id": f"M{next_id:03d}", "unit": unit, "file": file, "line": number, "old": line,
                       "new": new_line, "class": kind, "operator": name, "test": tests.get(unit, unit)}
                folder = make_copy(args.work / row["id"])
                if apply_change(folder, row) is None and \
                        run_make(folder, f"mutant-check-{row['test']}", args.timeout) == 0:
                    print(f"{row['id']} {file}:{number} {kind} {name}", flush=True)
                    new_rows.append(row)
                    next_id += 1
                    break
                print(f"draw: {file}:{number} {name} does not build, trying the next fault", flush=True)
        if sum(row["class"] == kind for row in new_rows) < wanted[kind]:
            raise SystemExit(f"draw: too few {kind} lines build with a fault, no row was written")

    # Append the rows
    fresh = not args.table.exists()
    with args.table.open("a") as handle:
        if fresh:
            handle.write(HEADER + "\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(escape(str(row[column])) for column in COLUMNS) + "\n")
    print(f"draw: {len(new_rows)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
