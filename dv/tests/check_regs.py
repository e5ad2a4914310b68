#!/usr/bin/env python3
"""Register header check against the interface specification and the package."""

import os
import re
import subprocess
import sys
import tempfile
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "psc_regs.h"
DOC = ROOT / "doc" / "interface.rst"
PACKAGE = ROOT / "rtl" / "psc_pkg.sv"

# Enums: package type, C prefix, package prefix, document table
ENUMS = [
    ("opcode_e", "PSC_OP_", "OP_", "Opcodes"),
    ("result_kind_e", "PSC_RESULT_", "RES_", "Result kinds"),
    ("error_e", "PSC_ERR_", "ERR_", "Error codes"),
    ("fault_kind_e", "PSC_FAULT_", "FAULT_", "Fault kinds"),
    ("counter_e", "PSC_CNT_", "CNT_", "Counters"),
    ("packet_kind_e", "PSC_PKT_", "PKT_", "Packet kinds"),
    ("basis_e", "PSC_BASIS_", "BASIS_", "Basis values"),
]

# Word layouts: package struct, C prefix, document table, field renames, bit offset in the word
WORDS = [
    ("cmd_word_t", "PSC_CMD_", "Command word", {}, 0),
    ("result_word_t", "PSC_RES_", "Result word", {}, 0),
    ("packet_header_t", "PSC_PKT_HDR_", "Packet header", {}, 0),
    ("replay_req_t", "PSC_REPLAY_", "Replay request word", {}, 0),
    ("outcome_info_t", "PSC_RES_OUTCOME_", "Outcome info", {}, "info"),
    ("frame_info_t", "PSC_RES_FRAME_", "Frame info", {"frame_x": "X", "frame_z": "Z"}, "info"),
    ("error_info_t", "PSC_RES_ERROR_", "Error info", {}, "info"),
    ("layer_tag_t", None, "Layer tag", {}, 0),
]

# Sizes and packet constants: C name and package expression
CONSTANTS = {
    "PSC_NUM_TILES": "NUM_TILES",
    "PSC_MIN_DISTANCE": "MIN_DISTANCE",
    "PSC_MAX_DISTANCE": "MAX_DISTANCE",
    "PSC_ROUND_W": "ROUND_W",
    "PSC_PKT_ROUND_W": "PKT_ROUND_W",
    "PSC_NUM_COUNTERS": "NUM_COUNTERS",
    "PSC_PKT_BEATS": "PKT_BEATS",
    "PSC_PKT_BEAT_BITS": "SYN_DATA_W",
    "PSC_PKT_BITS": "PKT_BITS",
    "PSC_PKT_PAYLOAD_LSB": "PKT_HEADER_W",
    "PSC_PKT_PAYLOAD_BITS": "PKT_PAYLOAD_W",
    "PSC_PKT_CRC_LSB": "PKT_CRC_LSB",
    "PSC_PKT_CRC_BYTES": "PKT_CRC_LSB / 8",
    "PSC_PAY_STAB_STRIDE": "PKT_STAB_STRIDE",
    "PSC_PAY_QUBIT_STRIDE": "MAX_DISTANCE",
    "PSC_PAY_STAB_Z_LSB": "PAY_STAB_Z_LSB",
    "PSC_PAY_STAB_X_LSB": "PAY_STAB_X_LSB",
    "PSC_PAY_ERASURE_LSB": "PAY_ERASURE_LSB",
    "PSC_PAY_SEAM_LSB": "PAY_SEAM_LSB",
    "PSC_PAY_SEAM_ERASURE_LSB": "PAY_SEAM_ERASURE_LSB",
    "PSC_PAY_SYNDROME_USED": "PAY_SYNDROME_USED",
    "PSC_PAY_READOUT_LSB": "PAY_READOUT_LSB",
    "PSC_PAY_READOUT_ERASURE_LSB": "PAY_READOUT_ERASURE_LSB",
    "PSC_PAY_READOUT_USED": "PAY_READOUT_USED",
    "PSC_CRC32_POLY_REFLECTED": "CRC32_POLY_REFLECTED",
    "PSC_CRC32_INIT": "CRC32_INIT",
    "PSC_CRC32_XOROUT": "CRC32_XOROUT",
    "PSC_CSR_COUNTER_STRIDE": "4",
}

# Payload tables: field, package offset of its first bit, package width
PAYLOADS = {
    "SYNDROME payload": [
        ("STAB_Z", "PAY_STAB_Z_LSB", "STAB_BITS"),
        ("STAB_X", "PAY_STAB_X_LSB", "STAB_BITS"),
        ("ERASURE", "PAY_ERASURE_LSB", "DATA_QUBITS"),
        ("SEAM", "PAY_SEAM_LSB", "SEAM_STAB_BITS"),
        ("SEAM_ERASURE", "PAY_SEAM_ERASURE_LSB", "SEAM_QUBITS"),
        ("RESERVED", "PAY_SYNDROME_USED", "PKT_PAYLOAD_W - PAY_SYNDROME_USED"),
    ],
    "READOUT payload": [
        ("READOUT", "PAY_READOUT_LSB", "DATA_QUBITS"),
        ("READOUT_ERASURE", "PAY_READOUT_ERASURE_LSB", "DATA_QUBITS"),
        ("RESERVED", "PAY_READOUT_USED", "PKT_PAYLOAD_W - PAY_READOUT_USED"),
    ],
}

# Register fields that the package sizes: (register, field) to package width expression
PACKAGE_FIELD_WIDTHS = {
    ("CURRENT_ROUND", "CURRENT_ROUND"): "ROUND_W",
    ("ENGINE_CYCLES_MAX", "ENGINE_CYCLES_MAX"): "CYCLE_W",
    ("UNTRUSTED", "UNTRUSTED"): "NUM_TILES",
    ("CSR", "DATA"): "CSR_DATA_W",
}

ACCESS_TYPES = {"RO", "RW", "W1S", "W1C", "WO", "POP"}


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.failures = []

    def check(self, condition, what):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            self.failures.append(what)
            print(f"  FAIL {what}")

    def equal(self, what, values):
        """values: source name to value, None where a source lacks it"""
        present = {source: value for source, value in values.items() if value is not None}
        missing = [source for source, value in values.items() if value is None]
        if missing:
            shown = ", ".join(f"{s}={fmt(v)}" for s, v in present.items())
            self.check(False, f"{what}: missing in {', '.join(missing)} ({shown})")
            return
        distinct = set(present.values())
        shown = ", ".join(f"{s}={fmt(v)}" for s, v in present.items())
        self.check(len(distinct) == 1, f"{what}: {shown}")


def fmt(value):
    if isinstance(value, int):
        return hex(value) if value > 9 else str(value)
    return str(value)


# Package parsing

def sv_literal(text):
    def convert(match):
        base = match.group(2).lower()
        digits = match.group(3).replace("_", "")
        radix = {"h": 16, "d": 10, "b": 2, "o": 8}[base]
        return str(int(digits, radix))

    return re.sub(r"(\d+)?'([hdbo])([0-9a-fA-F_]+)", convert, text)


def clog2(value):
    return max(int(value) - 1, 0).bit_length()


def evaluate(expr, names, macros=None):
    text = expr.strip()
    for macro, value in (macros or {}).items():
        text = text.replace("`" + macro, value)
    text = sv_literal(text).replace("$clog2(", "clog2(")
    text = text.replace("/", "//")
    ternary = re.fullmatch(r"([^?]+)\?([^:]+):(.+)", text)
    if ternary:
        text = f"(({ternary.group(2)}) if ({ternary.group(1)}) else ({ternary.group(3)}))"
    for name in sorted(set(re.findall(r"[A-Za-z_]\w*", text)), key=len, reverse=True):
        if name not in names and name not in ("clog2", "if", "else"):
            raise ValueError(f"unknown name {name} in '{expr}'")
    return int(eval(text, {"__builtins__": {}, "clog2": clog2}, dict(names)))


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def parse_package(path):
    text = strip_comments(path.read_text())
    macros = dict(re.findall(r"^\s*`define\s+(\w+)\s+(.+?)\s*$", text, flags=re.M))
    params = {}
    param_widths = {}
    for match in re.finditer(
        r"localparam\s+(int\s+unsigned|logic(?:\s*\[([^\]]+)\])?)\s+(\w+)\s*=\s*([^;]+);", text
    ):
        kind, range_text, name, expr = match.groups()
        params[name] = evaluate(expr, params, macros)
        if kind.startswith("logic"):
            if range_text:
                high, low = range_text.split(":")
                param_widths[name] = evaluate(high, params) - evaluate(low, params) + 1
            else:
                param_widths[name] = 1

    widths = {"logic": 1}
    enums = {}
    structs = {}

    for match in re.finditer(r"typedef\s+logic\s*((?:\[[^\]]+\]\s*)+)(\w+)\s*;", text):
        width = 1
        for dim in re.findall(r"\[([^\]]+)\]", match.group(1)):
            high, low = dim.split(":")
            width *= evaluate(high, params) - evaluate(low, params) + 1
        widths[match.group(2)] = width

    for match in re.finditer(
        r"typedef\s+enum\s+logic\s*(?:\[([^\]]+)\])?\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S
    ):
        range_text, body, name = match.groups()
        if range_text:
            high, low = range_text.split(":")
            widths[name] = evaluate(high, params) - evaluate(low, params) + 1
        else:
            widths[name] = 1
        values = {}
        for entry in body.split(","):
            entry = entry.strip()
            if entry:
                key, value = entry.split("=")
                values[key.strip()] = evaluate(value, params)
        enums[name] = values

    for match in re.finditer(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S):
        body, name = match.groups()
        fields = []
        for statement in body.split(";"):
            statement = " ".join(statement.split())
            if not statement:
                continue
            field = re.fullmatch(r"(\w+)\s*((?:\[[^\]]+\]\s*)*)(\w+)", statement)
            if not field:
                raise ValueError(f"struct {name}: cannot parse '{statement}'")
            base, dims, field_name = field.groups()
            if base not in widths:
                raise ValueError(f"struct {name}: unknown type {base}")
            width = widths[base]
            for dim in re.findall(r"\[([^\]]+)\]", dims):
                high, low = dim.split(":")
                width *= evaluate(high, params) - evaluate(low, params) + 1
            fields.append((field_name, width))
        layout = {}
        lsb = sum(width for _, width in fields)
        for field_name, width in fields:
            lsb -= width
            layout[field_name] = (lsb, width)
        structs[name] = layout
        widths[name] = sum(width for _, width in fields)

    return params, param_widths, enums, structs


# Document parsing

def parse_tables(path):
    tables = {}
    lines = path.read_text().splitlines()
    index = 0
    while index < len(lines):
        match = re.match(r"\.\. list-table::\s*(.+)$", lines[index])
        if not match:
            index += 1
            continue
        title = match.group(1).strip()
        index += 1
        rows = []
        while index < len(lines):
            line = lines[index]
            if line.strip() == "" or re.match(r"\s+:\w[\w-]*:", line):
                index += 1
                continue
            row_start = re.match(r"\s+\* - ?(.*)$", line)
            cell_start = re.match(r"\s+- ?(.*)$", line)
            if row_start:
                rows.append([row_start.group(1).strip()])
            elif cell_start and rows:
                rows[-1].append(cell_start.group(1).strip())
            elif line.startswith("       ") and rows:
                rows[-1][-1] = (rows[-1][-1] + " " + line.strip()).strip()
            else:
                break
            index += 1
        if title in tables:
            raise ValueError(f"document has two tables titled '{title}'")
        tables[title] = {"header": rows[0], "rows": rows[1:]} if rows else {"header": [], "rows": []}
    return tables


def parse_bits(text):
    text = text.strip()
    match = re.fullmatch(r"(\d+):(\d+)", text)
    if match:
        high, low = int(match.group(1)), int(match.group(2))
        return low, high - low + 1
    if re.fullmatch(r"\d+", text):
        return int(text), 1
    raise ValueError(f"cannot parse bits '{text}'")


def parse_number(text):
    text = text.strip().strip("`")
    if re.fullmatch(r"0x[0-9A-Fa-f_]+", text):
        return int(text.replace("_", ""), 16)
    if re.fullmatch(r"\d[\d,]*", text):
        return int(text.replace(",", ""))
    raise ValueError(f"cannot parse number '{text}'")


def column(table, name):
    header = [cell.lower() for cell in table["header"]]
    if name.lower() not in header:
        raise ValueError(f"table has no column '{name}' (columns {table['header']})")
    return header.index(name.lower())


def table_rows(tables, title, *names):
    if title not in tables:
        raise ValueError(f"document has no table '{title}'")
    table = tables[title]
    indices = [column(table, name) for name in names]
    for row in table["rows"]:
        if len(row) != len(table["header"]):
            raise ValueError(f"table '{title}': row {row} has {len(row)} cells")
        yield [row[i] for i in indices]


def name_cell(text):
    return text.strip().strip("`").strip()


def parse_doc(path):
    tables = parse_tables(path)
    registers = {}
    for offset, name, access in table_rows(tables, "Register map", "Offset", "Register", "Access"):
        registers[name_cell(name)] = {"offset": parse_number(offset), "access": access.strip()}

    fields = {}
    for register in registers:
        title = f"Fields of {register}"
        if title not in tables:
            continue
        fields[register] = {}
        for bits, name, access, reset in table_rows(tables, title, "Bits", "Field", "Access", "Reset"):
            lsb, width = parse_bits(bits)
            variant = re.fullmatch(r"A:\s*(\S+),\s*B:\s*(\S+)", reset.strip())
            if variant:
                reset_value = {"A": parse_number(variant.group(1)), "B": parse_number(variant.group(2))}
            else:
                value = parse_number(reset)
                reset_value = {"A": value, "B": value}
            fields[register][name_cell(name)] = {
                "lsb": lsb,
                "width": width,
                "access": access.strip(),
                "reset": reset_value,
            }

    enums = {}
    for _, _, _, title in ENUMS:
        key_column = "Index" if title == "Counters" else "Value"
        name_column = tables[title]["header"][1] if title in tables else "Name"
        values = {}
        for value, name in table_rows(tables, title, key_column, name_column):
            name = name_cell(name)
            number = parse_number(value)
            if name in values and values[name] != number:
                raise ValueError(f"table '{title}': {name} has two values")
            values[name] = number
        enums[title] = values

    words = {}
    for _, _, title, _, _ in WORDS:
        layout = {}
        for bits, name in table_rows(tables, title, "Bits", "Field"):
            layout[name_cell(name)] = parse_bits(bits)
        words[title] = layout

    payloads = {}
    for title in PAYLOADS:
        layout = {}
        for bits, name in table_rows(tables, title, "Payload bits", "Field"):
            layout[name_cell(name)] = parse_bits(bits)
        payloads[title] = layout

    crc = {}
    for parameter, value in table_rows(tables, "CRC-32 parameters", "Parameter", "Value"):
        crc[parameter.strip()] = value.strip()

    text = path.read_text()
    prose = {}
    for key, pattern in [
        ("PSC_RESULT_FIFO_DEPTH", r"result FIFO has (\d+) slots"),
        ("PSC_CMD_QUEUE_DEPTH", r"already holds (\d+) timed commands"),
        ("PSC_FAULT_LOG_DEPTH", r"fault log is a FIFO of (\d+) records"),
        ("PSC_CSR_COUNTER_STRIDE", r"Counter i is a read-only register at 0x040 \+ (\d+) i"),
        ("PSC_NUM_COUNTERS", r"first of (\d+) counters"),
    ]:
        match = re.search(pattern, " ".join(text.split()))
        prose[key] = int(match.group(1)) if match else None

    example = []
    match = re.search(r"has these beats.*?::\n\n((?:   [0-9a-fA-F]{32}\n)+)", text, re.S)
    if match:
        example = [int(line, 16) for line in match.group(1).split()]

    return registers, fields, enums, words, payloads, crc, prose, example


# C header

def read_header(path, workdir):
    text = path.read_text()
    names = []
    for match in re.finditer(r"^#define\s+(\w+)(?:[ \t]+(.+))?$", text, re.M):
        name, value = match.groups()
        if value is None:
            continue
        if not name.startswith("PSC_"):
            raise ValueError(f"macro {name} lacks the PSC_ prefix")
        names.append(name)
    guard = re.search(r"#ifndef\s+(\w+)\s*\n#define\s+\1\s*\n", text)
    if not guard:
        raise ValueError("header has no include guard")
    if "#include <stdint.h>" not in text:
        raise ValueError("header does not include stdint.h")

    program = Path(workdir) / "print_regs.c"
    lines = ['#include <stdio.h>', f'#include "{path.name}"', "", "int main(void) {"]
    for name in names:
        lines.append(f'  printf("%s %llu\\n", "{name}", (unsigned long long)({name}));')
    lines += ["  return 0;", "}", ""]
    program.write_text("\n".join(lines))
    binary = Path(workdir) / "print_regs"
    compiler = os.environ.get("CC", "gcc")
    command = [compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-O0",
               "-I", str(path.parent), "-o", str(binary), str(program)]
    print("  " + " ".join(command[:7]) + " ...")
    subprocess.run(command, check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    values = {}
    for line in output.splitlines():
        name, value = line.split()
        values[name] = int(value)
    if set(values) != set(names):
        raise ValueError("C program did not print every macro")
    return values


def mask_field(checker, values, prefix, used):
    """lsb and width of a C field from its SHIFT and MASK macros"""
    shift_name, mask_name = prefix + "_SHIFT", prefix + "_MASK"
    if shift_name not in values or mask_name not in values:
        return None
    used.update([shift_name, mask_name])
    shift, mask = values[shift_name], values[mask_name]
    width = bin(mask).count("1")
    checker.check(mask == ((1 << width) - 1) << shift, f"{mask_name} is contiguous from {shift_name}")
    return shift, width


def main():
    checker = Checker()
    print(f"check_regs: header, document and package")

    for path in (HEADER, DOC, PACKAGE):
        if not path.is_file():
            print(f"  FAIL missing {path.relative_to(ROOT)}")
            print("0 passed, 1 failed")
            return 1

    try:
        print("reading the package")
        params, param_widths, pkg_enums, structs = parse_package(PACKAGE)
        print("reading the document tables")
        registers, fields, doc_enums, doc_words, doc_payloads, crc, prose, example = parse_doc(DOC)
        print("compiling and running the header printer")
        with tempfile.TemporaryDirectory() as workdir:
            cvalues = read_header(HEADER, workdir)
    except (ValueError, KeyError, subprocess.CalledProcessError) as error:
        print(f"  FAIL {error}")
        print(f"{checker.passed} passed, {checker.failed + 1} failed")
        return 1

    used = set()

    def cval(name):
        if name in cvalues:
            used.add(name)
            return cvalues[name]
        return None

    def pkg(expr):
        try:
            return evaluate(expr, params)
        except ValueError:
            return None

    # Register offsets
    print("registers")
    pkg_registers = {name[4:]: value for name, value in params.items()
                     if name.startswith("CSR_") and name not in ("CSR_ADDR_W", "CSR_DATA_W", "CSR_ID_VALUE")}
    for register in sorted(set(registers) | set(pkg_registers)):
        checker.equal(f"offset of {register}", {
            "doc": registers.get(register, {}).get("offset"),
            "header": cval(f"PSC_CSR_{register}"),
            "package": pkg_registers.get(register),
        })
    for register, info in registers.items():
        checker.check(info["access"] in ACCESS_TYPES, f"access type of {register} is known: {info['access']}")
        checker.check(info["offset"] % 4 == 0 and info["offset"] < 0x1000, f"offset of {register} is an aligned word")
    offsets = [info["offset"] for info in registers.values()]
    checker.check(len(offsets) == len(set(offsets)), "register offsets are distinct")

    # Counter block
    num_counters = pkg("NUM_COUNTERS")
    counter_end = pkg_registers["COUNTER_BASE"] + 4 * num_counters
    for register, offset in pkg_registers.items():
        checker.check(not (pkg_registers["COUNTER_BASE"] < offset < counter_end),
                      f"{register} lies outside the counter block")

    # Register fields and reset values
    print("register fields")
    for register, register_fields in sorted(fields.items()):
        spans = []
        reset = {"A": 0, "B": 0}
        for field, info in register_fields.items():
            single = field == register
            prefix = f"PSC_{register}" if single else f"PSC_{register}_{field}"
            header_field = mask_field(checker, cvalues, prefix, used)
            checker.equal(f"{register}.{field} position", {
                "doc": (info["lsb"], info["width"]),
                "header": header_field,
            })
            checker.check(info["access"] in ACCESS_TYPES, f"{register}.{field} access type is known")
            register_access = registers[register]["access"]
            if register_access in ("RO", "WO", "POP"):
                checker.check(info["access"] == register_access,
                              f"{register}.{field} access {info['access']} matches register {register_access}")
            for variant in reset:
                value = info["reset"][variant]
                checker.check(value < (1 << info["width"]), f"{register}.{field} reset fits its width")
                reset[variant] |= value << info["lsb"]
            spans.append((info["lsb"], info["lsb"] + info["width"] - 1))

            # Fields that the package sizes or resets
            if field + "_RESET" in params:
                checker.equal(f"{register}.{field} reset", {
                    "doc": info["reset"]["A"],
                    "package": params[field + "_RESET"],
                })
                checker.equal(f"{register}.{field} width", {
                    "doc": info["width"],
                    "package": param_widths[field + "_RESET"],
                })
            if (register, field) in PACKAGE_FIELD_WIDTHS:
                checker.equal(f"{register}.{field} width", {
                    "doc": info["width"],
                    "package": pkg(PACKAGE_FIELD_WIDTHS[(register, field)]),
                })
        spans.sort()
        for (_, high), (low, _) in zip(spans, spans[1:]):
            checker.check(low > high, f"fields of {register} do not overlap")
        checker.check(all(high < 32 for _, high in spans), f"fields of {register} fit 32 bits")
        if register == "CONFIG":
            for variant in reset:
                checker.equal(f"reset of CONFIG, variant {variant}", {
                    "doc": reset[variant],
                    "header": cval(f"PSC_CSR_CONFIG_RESET_{variant}"),
                })
        else:
            checker.equal(f"reset of {register}", {
                "doc": reset["A"],
                "header": cval(f"PSC_CSR_{register}_RESET"),
            })
    for register in registers:
        if register != "COUNTER_BASE":
            checker.check(register in fields, f"document has a field table for {register}")

    # Package facts about fields
    checker.equal("ID value", {
        "doc": fields.get("ID", {}).get("ID", {}).get("reset", {}).get("A"),
        "header": cval("PSC_CSR_ID_RESET"),
        "package": params.get("CSR_ID_VALUE"),
    })
    checker.equal("CONFIG.MAX_DISTANCE reset", {
        "doc": fields.get("CONFIG", {}).get("MAX_DISTANCE", {}).get("reset", {}).get("A"),
        "package": params.get("MAX_DISTANCE"),
    })
    for name, (lsb, width) in structs["fault_record_t"].items():
        doc_field = fields.get("FAULT_DATA", {}).get(name.upper())
        checker.equal(f"FAULT_DATA.{name.upper()} against fault_record_t", {
            "doc": (doc_field["lsb"], doc_field["width"]) if doc_field else None,
            "header": mask_field(checker, cvalues, f"PSC_FAULT_DATA_{name.upper()}", used),
            "package": (lsb, width),
        })

    # Enums
    print("enums")
    for enum_type, c_prefix, pkg_prefix, title in ENUMS:
        pkg_values = {name[len(pkg_prefix):]: value for name, value in pkg_enums[enum_type].items()}
        doc_values = doc_enums[title]
        c_values = {name[len(c_prefix):]: value for name, value in cvalues.items()
                    if name.startswith(c_prefix)}
        for name in sorted(set(pkg_values) | set(doc_values)):
            checker.equal(f"{title} {name}", {
                "doc": doc_values.get(name),
                "header": cval(c_prefix + name),
                "package": pkg_values.get(name),
            })
        if enum_type == "counter_e":
            checker.equal("counter count", {
                "doc": prose["PSC_NUM_COUNTERS"],
                "header": cval("PSC_NUM_COUNTERS"),
                "package": len(pkg_values),
            })

    # Word layouts
    print("word layouts")
    info_lsb = structs["result_word_t"]["info"][0]
    for struct, expr in [("cmd_word_t", "CMD_W"), ("result_word_t", "RESULT_W"),
                         ("packet_header_t", "PKT_HEADER_W"), ("replay_req_t", "REPLAY_W"),
                         ("outcome_info_t", "RESULT_INFO_W"), ("frame_info_t", "RESULT_INFO_W"),
                         ("error_info_t", "RESULT_INFO_W"), ("fault_record_t", "CSR_DATA_W"),
                         ("layer_tag_t", "16")]:
        checker.equal(f"width of {struct}", {
            "package struct": sum(width for _, width in structs[struct].values()),
            "package width": pkg(expr),
        })
    for struct, c_prefix, title, renames, offset in WORDS:
        base = info_lsb if offset == "info" else offset
        pkg_layout = {renames.get(name, name.upper()): (lsb + base, width)
                      for name, (lsb, width) in structs[struct].items()}
        doc_layout = doc_words[title]
        for name in sorted(set(pkg_layout) | set(doc_layout)):
            values = {"doc": doc_layout.get(name), "package": pkg_layout.get(name)}
            if c_prefix:
                values["header"] = mask_field(checker, cvalues, c_prefix + name, used)
            checker.equal(f"{title} {name}", values)

    # Payloads and packet constants
    print("packet layout")
    for title, layout in PAYLOADS.items():
        for name, lsb_expr, width_expr in layout:
            checker.equal(f"{title} {name}", {
                "doc": doc_payloads[title].get(name),
                "package": (pkg(lsb_expr), pkg(width_expr)),
            })
        spans = sorted(doc_payloads[title].values())
        checker.check(spans[0][0] == 0 and sum(w for _, w in spans) == pkg("PKT_PAYLOAD_W")
                      and all(a[0] + a[1] == b[0] for a, b in zip(spans, spans[1:])),
                      f"{title} covers the payload without gaps")
    for name, expr in CONSTANTS.items():
        checker.equal(name, {"header": cval(name), "package": pkg(expr)})
    crc_doc = {
        "PSC_CRC32_POLY_REFLECTED": crc.get("polynomial, reflected", "").split(" ")[0],
        "PSC_CRC32_INIT": crc.get("initial value", ""),
        "PSC_CRC32_XOROUT": crc.get("final XOR", ""),
    }
    for name, text in crc_doc.items():
        try:
            doc_value = parse_number(text)
        except ValueError:
            doc_value = None
        checker.equal(f"{name} in the document", {"doc": doc_value, "header": cval(name)})
    coverage = re.search(r"bytes 0 to (\d+)", crc.get("coverage", ""))
    checker.equal("CRC coverage in bytes", {
        "doc": int(coverage.group(1)) + 1 if coverage else None,
        "header": cval("PSC_PKT_CRC_BYTES"),
    })
    position = re.search(r"bits (\d+):(\d+)", crc.get("position", ""))
    checker.equal("CRC position", {
        "doc": (int(position.group(2)), int(position.group(1)) - int(position.group(2)) + 1) if position else None,
        "package": (pkg("PKT_CRC_LSB"), pkg("PKT_CRC_W")),
    })

    # Example packet against zlib and the package layout
    checker.check(len(example) == pkg("PKT_BEATS"), "document example packet has one line per beat")
    if len(example) == pkg("PKT_BEATS"):
        packet = sum(beat << (pkg("SYN_DATA_W") * index) for index, beat in enumerate(example))
        crc_lsb = pkg("PKT_CRC_LSB")
        covered = (packet & ((1 << crc_lsb) - 1)).to_bytes(crc_lsb // 8, "little")
        checker.equal("CRC of the example packet", {
            "zlib": zlib.crc32(covered),
            "doc": packet >> crc_lsb,
        })
        header = structs["packet_header_t"]
        fields_of = {name: (packet >> lsb) & ((1 << width) - 1) for name, (lsb, width) in header.items()}
        payload = (packet >> pkg("PKT_HEADER_W")) & ((1 << pkg("PKT_PAYLOAD_W")) - 1)
        checker.equal("example header", {
            "doc text": (2, pkg_enums["packet_kind_e"]["PKT_SYNDROME"], 0x0123, 0),
            "example": (fields_of["tile"], fields_of["kind"], fields_of["round"], fields_of["replay"]),
        })
        node_bit = pkg("PAY_STAB_Z_LSB") + pkg("PKT_STAB_STRIDE") * 1 + 0
        checker.equal("example payload", {"doc text": 1 << node_bit, "example": payload})

    # Depths given only in the document
    print("depths")
    for name in ("PSC_RESULT_FIFO_DEPTH", "PSC_CMD_QUEUE_DEPTH", "PSC_FAULT_LOG_DEPTH", "PSC_CSR_COUNTER_STRIDE"):
        checker.equal(name, {"doc": prose[name], "header": cval(name)})
    level = fields.get("FAULT_STATUS", {}).get("LEVEL")
    checker.check(level is not None and (1 << level["width"]) > (prose["PSC_FAULT_LOG_DEPTH"] or 1 << 30),
                  "FAULT_STATUS.LEVEL holds the fault log depth")

    # Every header macro checked
    print("header coverage")
    for name in sorted(set(cvalues) - used):
        checker.check(False, f"header macro {name} is not checked against the document or package")
    checker.check(not (set(cvalues) - used), "every header macro is checked")

    if checker.failures:
        print("differences:")
        for failure in checker.failures:
            print(f"  {failure}")
    print(f"{checker.passed} passed, {checker.failed} failed")
    return 0 if checker.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
