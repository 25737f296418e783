import functools
import re
import shutil
import subprocess
import sys
from pathlib import Path

import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[2]
DOC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "btn_regs.h"
PACKAGE = ROOT / "rtl" / "btn_pkg.sv"
BENCH = ROOT / "dv" / "top"

NUM_STREAMS = 2
NUM_CORES = 8


class ParseError(AssertionError):
    pass


def mask_of(lsb, width):
    return ((1 << width) - 1) << lsb


def field_span(mask):
    """Lowest bit and width of a contiguous mask."""
    assert mask > 0, "empty mask"
    lsb = (mask & -mask).bit_length() - 1
    width = (mask >> lsb).bit_length()
    assert mask == mask_of(lsb, width), f"mask {mask:#x} is not contiguous"
    return lsb, width


# DOCUMENT TABLES

def simple_tables(path):
    """Every reStructuredText simple table as (header, rows, line numbers, errors)."""
    lines = path.read_text().split("\n")
    border = re.compile(r"^=+( +=+)+ *$")
    tables = []
    index = 0
    while index < len(lines):
        if not border.match(lines[index]) or index + 2 >= len(lines) or \
                lines[index + 2] != lines[index]:
            index += 1
            continue
        spans = [m.span() for m in re.finditer(r"=+", lines[index])]
        errors = []
        header = split_row(lines[index + 1], spans, f"{path.name}:{index + 2}", errors)
        rows = []
        numbers = []
        index += 3
        while index < len(lines) and not border.match(lines[index]):
            where = f"{path.name}:{index + 1}"
            cells = split_row(lines[index], spans, where, errors)
            if cells[0]:
                rows.append(cells)
                numbers.append(index + 1)
            elif rows and any(cells):
                rows[-1] = [" ".join(filter(None, pair)) for pair in zip(rows[-1], cells)]
            else:
                errors.append(f"{where}: line not understood")
            index += 1
        if index == len(lines):
            errors.append(f"{path.name}: table not closed")
        tables.append((header, rows, numbers, errors))
        index += 1
    return tables


def split_row(line, spans, where, errors):
    cells = []
    for column, (start, end) in enumerate(spans):
        last = column == len(spans) - 1
        if not last and line[end:spans[column + 1][0]].strip():
            errors.append(f"{where}: text between columns: {line!r}")
        cells.append(line[start:None if last else end].strip())
    return cells


def find_table(tables, header):
    found = [table for table in tables if table[0] == header]
    if len(found) != 1:
        raise ParseError(f"{len(found)} tables with the header {header}")
    _, rows, numbers, errors = found[0]
    if errors:
        raise ParseError("\n".join(errors))
    return rows, numbers


def parse_int(text):
    if re.fullmatch(r"0x[0-9A-F]+", text):
        return int(text, 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ParseError(f"not a number: {text!r}")


ID_PARAMETERS = {"build": "BUILD", "Z": "Z", "cores": "NUM_CORES", "slots": "SLOTS"}
ARRAY_INDEX = {"code": "n", "stream": "s", "entry": "e", "counter": "k", "row": "r",
               "column": "c"}


class Doc:
    """The register, array and field tables of the interface specification."""

    def __init__(self, path):
        tables = simple_tables(path)

        # PARAMETERS
        rows, numbers = find_table(tables, ["Parameter", "Default", "Meaning"])
        self.parameters = {}
        for (name, default, _), number in zip(rows, numbers):
            self.parameters[name] = self.check(number, lambda: parse_int(default))

        # REGISTERS
        rows, numbers = find_table(tables, ["Address", "Register", "Access", "Function"])
        self.registers = {}
        for (address, name, access, _), number in zip(rows, numbers):
            if not re.fullmatch(r"0x[0-9A-F]{4}", address) or \
                    not re.fullmatch(r"[A-Z][A-Z0-9_]*(\[n\])?", name) or \
                    access not in ("RO", "RW", "WO", "W1C") or name in self.registers:
                raise ParseError(f"{path.name}:{number}: register row not understood")
            self.registers[name] = {"address": int(address, 16), "access": access}

        # ARRAYS
        rows, numbers = find_table(tables, ["Register", "Index", "Stride", "Count"])
        self.arrays = {}
        for (name, index, stride, count), number in zip(rows, numbers):
            match = re.fullmatch(r"([a-z]+) ([a-z])", index)
            if name not in self.registers or not match or \
                    ARRAY_INDEX.get(match[1]) != match[2]:
                raise ParseError(f"{path.name}:{number}: array row not understood")
            count = self.parameters[count] if count in self.parameters else \
                self.check(number, lambda: parse_int(count))
            self.arrays.setdefault(name, []).append(
                (match[1], self.check(number, lambda: parse_int(stride)), count))

        # FIELDS
        rows, numbers = find_table(tables, ["Register", "Bits", "Field", "Reset", "Meaning"])
        self.fields = []
        for (register, bits, name, reset, meaning), number in zip(rows, numbers):
            field = self.check(number, lambda: self.field(register, bits, name, reset))
            field["range"] = self.check(number, lambda: self.value_range(meaning))
            self.fields.append(field)

    @staticmethod
    def check(number, parse):
        try:
            return parse()
        except (ParseError, KeyError, ValueError) as error:
            raise ParseError(f"{DOC.name}:{number}: {error}") from None

    def field(self, register, bits, name, reset):
        match = re.fullmatch(r"([A-Z][A-Z0-9_]*?)(0/1)?", register)
        word = re.fullmatch(r"(CODE\[n\]) \+([048])", register)
        if word:
            targets = [(word[1], int(word[2]))]
        elif register == "MCS_*":
            targets = [("MCS_SHADOW", 0), ("MCS_ACTIVE", 0)]
        elif match and match[2]:
            targets = [(match[1] + "0", 0), (match[1] + "1", 0)]
        elif match:
            targets = [(register, 0)]
        else:
            raise ParseError(f"register {register!r} not understood")
        for target, _ in targets:
            if target not in self.registers:
                raise ParseError(f"field of an unlisted register {target}")
        if not re.fullmatch(r"[A-Z][A-Z0-9_]*", name):
            raise ParseError(f"field name {name!r} not understood")
        bits = bits.replace("N-1", str(self.parameters["NUM_CORES"] - 1))
        span = re.fullmatch(r"(\d+)(?::(\d+))?", bits)
        if not span:
            raise ParseError(f"bits {bits!r} not understood")
        msb = int(span[1])
        lsb = int(span[2]) if span[2] else msb
        if not lsb <= msb <= 31:
            raise ParseError(f"bits {bits!r} out of the word")
        if reset == "--":
            value = None
        elif register == "ID" and reset in ID_PARAMETERS:
            value = ID_PARAMETERS[reset]
        else:
            value = parse_int(reset)
            if value >> (msb - lsb + 1):
                raise ParseError(f"reset {reset} does not fit {bits}")
        return {"row": register, "name": name, "targets": targets, "lsb": lsb,
                "width": msb - lsb + 1, "reset": value}

    def value_range(self, meaning):
        """Legal values given as (low to high) in the meaning, None where there are none."""
        match = re.search(r"\((\d+) to ([^)]+)\)", meaning)
        if not match:
            return None
        high = match[2].replace(" x ", " * ").replace(" / ", " // ")
        if not re.fullmatch(r"[\w */]+", high):
            raise ParseError(f"range {match[0]!r} not understood")
        return int(match[1]), eval(high, {"__builtins__": {}}, dict(self.parameters))

    def register_fields(self, register, offset=0):
        return [f for f in self.fields if (register, offset) in f["targets"]]

    def reset(self, register, offset=0, build="trx"):
        """Reset word of a register, None where it has none."""
        value = 0
        for field in self.register_fields(register, offset):
            reset = field["reset"]
            if reset is None:
                return None
            if isinstance(reset, str):
                parameters = dict(self.parameters, BUILD=1 if build == "rx2" else 0)
                reset = parameters[reset]
            value |= reset << field["lsb"]
        return value


@functools.cache
def doc():
    return Doc(DOC)


# C HEADER

HEADER_GUARD = "BTN_REGS_H"


def header_macros(path):
    """Name, parameters and body of every #define, and a failure for any other line."""
    macros = {}
    lines = path.read_text().split("\n")
    index = 0
    while index < len(lines):
        line = lines[index]
        number = index + 1
        index += 1
        if not line.strip() or re.fullmatch(r"/\*[^*]*(\*[^/][^*]*)*\*/", line.strip()):
            continue
        if line in (f"#ifndef {HEADER_GUARD}", f"#define {HEADER_GUARD}", "#endif"):
            continue
        match = re.fullmatch(r"#define (BTN_[A-Z0-9_]+)(\(([a-z_, ]*)\))?(?: +(.*))?", line)
        if not match:
            raise ParseError(f"{path.name}:{number}: line not understood: {line!r}")
        body = match[4] or ""
        while body.endswith("\\"):
            if index == len(lines) or not lines[index].startswith("  "):
                raise ParseError(f"{path.name}:{number}: continuation not understood")
            body = body[:-1].rstrip() + " " + lines[index].strip()
            index += 1
        body = re.sub(r"/\*.*?\*/", "", body).strip()
        if not body or match[1] in macros:
            raise ParseError(f"{path.name}:{number}: empty or repeated macro {match[1]}")
        parameters = [p.strip() for p in match[3].split(",")] if match[2] else None
        macros[match[1]] = {"parameters": parameters, "body": body}
    return macros


def c_program(expressions):
    lines = ["#include <stdio.h>", f'#include "{HEADER}"', "", "int main(void) {"]
    for number, expression in enumerate(expressions):
        lines.append(f'  printf("%d %llu\\n", {number}, (unsigned long long)({expression}));')
    lines += ["  return 0;", "}", ""]
    return "\n".join(lines)


def compiler(name):
    path = shutil.which(name)
    if path is None:
        pytest.fail(f"{name} is not installed, so the register header cannot be checked")
    return path


class HeaderValues:
    """Values of C expressions over the header, computed by the C compiler."""

    def __init__(self, expressions, directory):
        self.expressions = sorted(set(expressions))
        source = directory / "regmap_values.c"
        source.write_text(c_program(self.expressions))
        program = directory / "regmap_values"
        build = subprocess.run([compiler("gcc"), "-std=c99", "-Wall", "-Wextra", "-Werror",
                                "-o", str(program), str(source)],
                               capture_output=True, text=True)
        assert build.returncode == 0, build.stderr
        run = subprocess.run([str(program)], capture_output=True, text=True, check=True)
        self.values = {}
        for line in run.stdout.splitlines():
            number, value = line.split()
            self.values[self.expressions[int(number)]] = int(value)

    def __getitem__(self, expression):
        return self.values[expression]


def bit_list(macro, indices):
    return " | ".join(f"{macro}({i})" for i in indices)


STREAMS = range(NUM_STREAMS)
STEPS = range(4)
WHOLE_WORD = None

# Positioned mask of each field in the header, by field row of the document
HEADER_FIELDS = {
    ("ID", "MAGIC"): "BTN_ID_MAGIC_MASK",
    ("ID", "BUILD"): "BTN_ID_BUILD_MASK",
    ("ID", "Z"): "BTN_ID_Z_MASK",
    ("ID", "CORES"): "BTN_ID_CORES_MASK",
    ("ID", "SLOTS"): "BTN_ID_SLOTS_MASK",
    ("CTRL", "ET_EN"): "BTN_CTRL_ET_EN",
    ("CT_WSEL", "BANK"): "BTN_CT_WSEL_MASK",
    ("COMMIT", "STREAM"): bit_list("BTN_COMMIT_STREAM", STREAMS),
    ("COMMIT_STS", "PENDING"): bit_list("BTN_COMMIT_STS_PENDING", STREAMS),
    ("COMMIT_STS", "OPEN"): bit_list("BTN_COMMIT_STS_OPEN", range(2)),
    ("COMMIT_STS", "ACTIVE"): bit_list("BTN_COMMIT_STS_ACTIVE", range(2)),
    ("COMMIT_STS", "REFERENCED"): bit_list("BTN_COMMIT_STS_REFERENCED", range(2)),
    ("ING_ABORT", "STREAM"): bit_list("BTN_ING_ABORT_STREAM", STREAMS),
    ("IRQ_STATUS", "HDR_ERR"): bit_list("BTN_IRQ_HDR_ERR", STREAMS),
    ("IRQ_STATUS", "LEN_ERR"): bit_list("BTN_IRQ_LEN_ERR", STREAMS),
    ("IRQ_STATUS", "COMMIT"): bit_list("BTN_IRQ_COMMIT", STREAMS),
    ("IRQ_STATUS", "WIN"): bit_list("BTN_IRQ_WIN", STREAMS),
    ("IRQ_ENABLE", "ENABLE"): "BTN_IRQ_ALL",
    ("HDR_DROP0/1", "COUNT"): WHOLE_WORD,
    ("LEN_ERR0/1", "COUNT"): WHOLE_WORD,
    ("CORE_PARK", "PARK"): bit_list("BTN_CORE_PARK", range(NUM_CORES)),
    ("CORE_STS", "PARKED"): bit_list("BTN_CORE_STS_PARKED", range(NUM_CORES)),
    ("CORE_STS", "BUSY"): bit_list("BTN_CORE_STS_BUSY", range(NUM_CORES)),
    ("LBUF_OCC", "STREAM0"): "BTN_LBUF_OCC_FIELD_MASK << BTN_LBUF_OCC_STREAM0_SHIFT",
    ("LBUF_OCC", "STREAM1"): "BTN_LBUF_OCC_FIELD_MASK << BTN_LBUF_OCC_STREAM1_SHIFT",
    ("LBUF_OCC", "PEAK"): "BTN_LBUF_OCC_FIELD_MASK << BTN_LBUF_OCC_PEAK_SHIFT",
    ("ROB_OCC", "USED"): "BTN_ROB_OCC_FIELD_MASK << BTN_ROB_OCC_USED_SHIFT",
    ("ROB_OCC", "PEAK"): "BTN_ROB_OCC_FIELD_MASK << BTN_ROB_OCC_PEAK_SHIFT",
    **{("GOV_THR0/1", f"T_{i}"): f"BTN_GOV_THR_FIELD_MASK << BTN_GOV_THR_SHIFT({i})"
       for i in STEPS},
    **{("GOV_LIM0/1", f"L_{i}"): f"BTN_GOV_LIM_FIELD_MASK << BTN_GOV_LIM_SHIFT({i})"
       for i in STEPS},
    ("GOV_LIM0/1", "HYST"): "BTN_GOV_LIM_HYST_MASK",
    **{("GOV_STS", f"LIMIT{s}"): f"BTN_GOV_STS_FIELD_MASK << BTN_GOV_STS_SHIFT({s})"
       for s in STREAMS},
    **{("DISP_WEIGHT", f"W_{s}"): f"BTN_DISP_WEIGHT_MASK << BTN_STREAM_FIELD_SHIFT({s})"
       for s in STREAMS},
    **{(register, f"STREAM{s}"): f"BTN_{register}_MASK << BTN_STREAM_FIELD_SHIFT({s})"
       for register in ("RSV_LBUF", "RSV_CORE", "RSV_ROB") for s in STREAMS},
    ("STAT_SNAP", "TAKE"): "BTN_STAT_SNAP_TAKE",
    **{("WIN_CFG", f"LOG2N{s}"): f"BTN_WIN_CFG_FIELD_MASK << BTN_WIN_CFG_SHIFT({s})"
       for s in STREAMS},
    ("WIN_MEAN0/1", "MEAN"): "BTN_WIN_MEAN_MASK",
    ("WIN_MEAN0/1", "WINDOWS"): "BTN_WIN_MEAN_WINDOWS_MASK",
    ("STAT", "COUNT"): WHOLE_WORD,
    ("CODE[n] +0", "ROWS"): "BTN_CODE_ROWS_MASK",
    ("CODE[n] +0", "OFFSET"): "BTN_CODE_OFFSET_MASK",
    ("CODE[n] +0", "VALID"): "BTN_CODE_VALID",
    ("CODE[n] +4", "ORDER_LO"):
        "(1ull << (BTN_CODE_LAYER_BITS * BTN_CODE_ORDER_LO_LAYERS)) - 1u",
    ("CODE[n] +8", "ORDER_HI"):
        "(1ull << (BTN_CODE_LAYER_BITS * (BTN_MAX_ROWS - BTN_CODE_ORDER_LO_LAYERS))) - 1u",
    ("MCS_*", "VALID"): "BTN_MCS_VALID",
    ("MCS_*", "BANK"): "BTN_MCS_BANK_MASK",
    ("MCS_*", "CODE"): "BTN_MCS_CODE_MASK",
    ("MCS_*", "PUNCT"): "BTN_MCS_PUNCT",
    ("MCS_*", "MAX_ITER"): "BTN_MCS_MAX_ITER_MASK",
    ("MCS_*", "SHORTEN"): "BTN_MCS_SHORTEN_MASK",
    ("CT_DATA", "SHIFT"): "BTN_CT_DATA_SHIFT_MASK",
}

# Reset word in the header, by register row of the document
HEADER_RESETS = {
    "CT_WSEL": "BTN_CT_WSEL_NONE",
    "GOV_THR0/1": "BTN_GOV_THR_RESET",
    "GOV_LIM0/1": "BTN_GOV_LIM_RESET",
    "GOV_STS": "BTN_GOV_STS_RESET",
    "DISP_WEIGHT": "BTN_DISP_WEIGHT_RESET",
    "RSV_LBUF": "BTN_RSV_LBUF_RESET",
    "RSV_CORE": "BTN_RSV_CORE_RESET",
    "RSV_ROB": "BTN_RSV_ROB_RESET",
    "WIN_CFG": "BTN_WIN_CFG_RESET",
}

# Address of a register element in the header, by the document's array name
HEADER_ARRAYS = {
    "CODE[n]": ("BTN_REG_CODE_CFG", "BTN_REG_CODE_BASE"),
    "MCS_SHADOW": ("BTN_REG_MCS_SHADOW", "BTN_REG_MCS_SHADOW_BASE"),
    "MCS_ACTIVE": ("BTN_REG_MCS_ACTIVE", "BTN_REG_MCS_ACTIVE_BASE"),
    "STAT": ("BTN_REG_STAT", "BTN_REG_STAT_BASE"),
    "CT_DATA": ("BTN_REG_CT_DATA", "BTN_REG_CT_DATA_BASE"),
}
HEADER_CODE_WORDS = {0: "BTN_REG_CODE_CFG", 4: "BTN_REG_CODE_ORDER_LO",
                     8: "BTN_REG_CODE_ORDER_HI"}
HEADER_STREAM_REGISTERS = {"GOV_THR": "BTN_REG_GOV_THR", "GOV_LIM": "BTN_REG_GOV_LIM",
                           "WIN_MEAN": "BTN_REG_WIN_MEAN"}

# Header constants against package constants
HEADER_PACKAGE_VALUES = {
    "BTN_NUM_STREAMS": "NUM_STREAMS",
    "BTN_MCS_ENTRIES": "MCS_ENTRIES",
    "BTN_NUM_BANKS": "NUM_BANKS",
    "BTN_NUM_COLS": "NUM_COLS",
    "BTN_MIN_ROWS": "MIN_ROWS",
    "BTN_MAX_ROWS": "MAX_ROWS",
    "BTN_MAX_ROW_BLOCKS": "MAX_ROW_BLOCKS",
    "BTN_MAX_ITER": "MAX_ITER",
    "BTN_BUF_SLOTS": "BUF_SLOTS",
    "BTN_ID_MAGIC": "ID_MAGIC",
    "BTN_ID_BUILD_TRX": "BUILD_TRX",
    "BTN_ID_BUILD_RX2": "BUILD_RX2",
    "BTN_CT_WSEL_BANK0": "WSEL_BANK0",
    "BTN_CT_WSEL_BANK1": "WSEL_BANK1",
    "BTN_CT_WSEL_NONE": "WSEL_NONE",
    "BTN_GOV_STEPS": "GOV_STEPS",
    "BTN_GOV_LIM_MAX": "MAX_ITER",
    "BTN_WIN_LOG2N_MAX": "WIN_LOG2_MAX",
    "BTN_WIN_MEAN_FRACTION_BITS": "WIN_MEAN_W - ITER_W",
    "BTN_STAT_FRAMES": "STAT_FRAMES",
    "BTN_STAT_PARITY_FAIL": "STAT_PARITY_FAIL",
    "BTN_STAT_CORRECTED": "STAT_CORRECTED",
    "BTN_STAT_GOV_CUT": "STAT_GOV_CUT",
    "BTN_STAT_BACKPRESSURE": "STAT_BACKPRESSURE",
    "BTN_STAT_ITER(1)": "STAT_ITER_BASE",
    "BTN_STAT_ITER(8)": "STAT_ITER_BASE + MAX_ITER - 1",
    "BTN_STAT_COUNTERS": "STAT_COUNTERS",
    "BTN_CODE_LAYER_BITS": "LAYER_W",
    "BTN_CT_DATA_NO_BLOCK": "SHIFT_NONE",
    "BTN_GOV_STS_RESET": "MAX_ITER | MAX_ITER << 8",
}

# Lowest and highest legal value in the header, by field row of the document
HEADER_LIMITS = {
    ("GOV_THR0/1", "T_0"): ("0", "BTN_GOV_THR_MAX"),
    ("GOV_LIM0/1", "L_0"): ("0", "BTN_GOV_LIM_MAX"),
    ("DISP_WEIGHT", "W_0"): ("BTN_DISP_WEIGHT_MIN", "BTN_DISP_WEIGHT_MASK"),
    ("DISP_WEIGHT", "W_1"): ("BTN_DISP_WEIGHT_MIN", "BTN_DISP_WEIGHT_MASK"),
    ("RSV_LBUF", "STREAM0"): ("0", "BTN_RSV_LBUF_MAX"),
    ("RSV_CORE", "STREAM0"): ("0", f"BTN_RSV_CORE_MAX({NUM_CORES}, 4)"),
    ("RSV_ROB", "STREAM0"): ("0", "BTN_RSV_ROB_MAX(72)"),
    ("WIN_CFG", "LOG2N0"): ("0", "BTN_WIN_LOG2N_MAX"),
    ("WIN_CFG", "LOG2N1"): ("0", "BTN_WIN_LOG2N_MAX"),
    ("CODE[n] +0", "ROWS"): ("BTN_MIN_ROWS", "BTN_MAX_ROWS"),
    ("MCS_*", "MAX_ITER"): ("1", "BTN_MAX_ITER"),
}


def header_expressions():
    doc_data = doc()
    expressions = [e for e in HEADER_FIELDS.values() if e] + list(HEADER_RESETS.values())
    expressions += list(HEADER_PACKAGE_VALUES)
    expressions += [limit for limits in HEADER_LIMITS.values() for limit in limits]
    for register in doc_data.registers:
        expressions.append(header_address(register))
    for name, (function, base) in HEADER_ARRAYS.items():
        expressions.append(base)
        for indices in array_samples(name):
            expressions.append(f"{function}({', '.join(map(str, indices))})")
    for offset, function in HEADER_CODE_WORDS.items():
        expressions += [f"{function}({n})" for n in range(doc_data.parameters["NUM_CODES"])]
    for prefix, function in HEADER_STREAM_REGISTERS.items():
        expressions += [f"{function}({s})" for s in STREAMS]
    expressions += [f"BTN_STAT_ITER({n})" for n in range(1, 9)]
    expressions += ["BTN_REG_CODE_STRIDE"] + [mcs_entry_call(v) for v in MCS_SAMPLES]
    expressions += [f"BTN_ID_{name}_{part}" for name in ("MAGIC", "BUILD", "Z", "CORES", "SLOTS")
                    for part in ("SHIFT", "MASK")]
    expressions += shift_mask_pairs()
    return expressions


def shift_mask_pairs():
    macros = header_macros(HEADER)
    pairs = []
    for name in macros:
        mask = name[:-len("_SHIFT")] + "_MASK"
        if name.endswith("_SHIFT") and macros[name]["parameters"] is None and mask in macros:
            pairs += [name, mask]
    return pairs


def header_address(register):
    if register in HEADER_ARRAYS:
        return HEADER_ARRAYS[register][1]
    return f"BTN_REG_{register}"


def array_samples(name):
    """Index tuples of an array: every corner and a few inside."""
    dimensions = doc().arrays[name]
    counts = [count for _, _, count in dimensions]
    samples = {tuple(0 for _ in counts), tuple(c - 1 for c in counts)}
    for axis, count in enumerate(counts):
        for index in (1, count - 1):
            samples.add(tuple(index if a == axis else 0 for a in range(len(counts))))
    return sorted(samples)


MCS_SAMPLES = [
    {"VALID": 1, "BANK": 1, "CODE": 5, "PUNCT": 0, "MAX_ITER": 8, "SHORTEN": 64},
    {"VALID": 0, "BANK": 0, "CODE": 7, "PUNCT": 1, "MAX_ITER": 1, "SHORTEN": 1024},
    {"VALID": 1, "BANK": 1, "CODE": 7, "PUNCT": 1, "MAX_ITER": 15, "SHORTEN": 2047},
]


def mcs_entry_call(values):
    order = ("VALID", "BANK", "CODE", "PUNCT", "MAX_ITER", "SHORTEN")
    return f"BTN_MCS_ENTRY({', '.join(str(values[k]) for k in order)})"


@pytest.fixture(scope="module")
def header(tmp_path_factory):
    return HeaderValues(header_expressions(), tmp_path_factory.mktemp("regmap"))


# PACKAGE

def sv_number(text):
    match = re.fullmatch(r"(\d+)'([hdb])([0-9A-Fa-f_]+)", text)
    if not match:
        return None
    base = {"h": 16, "d": 10, "b": 2}[match[2]]
    return int(match[3].replace("_", ""), base), int(match[1])


class Package:
    """Constants and packed types of the shared package."""

    def __init__(self, path):
        self.values = {}
        self.widths = {}
        self.types = {}
        self.structs = {}
        lines = path.read_text().split("\n")
        index = 0
        while index < len(lines):
            number = index + 1
            line = lines[index].strip()
            index += 1
            code = line.partition("//")[0].strip()
            if not code or code in ("endpackage", "endfunction") or \
                    re.fullmatch(r"package \w+;", code):
                continue
            if code.startswith("function automatic"):
                while lines[index].strip() != "endfunction":
                    index += 1
                continue
            if code == "typedef struct packed {":
                members = []
                while not lines[index].strip().startswith("}"):
                    member = lines[index].split("//")[0].strip()
                    members.append(self.declaration(member, path, index + 1))
                    index += 1
                name = re.fullmatch(r"\} (\w+);", lines[index].strip())
                if not name:
                    raise ParseError(f"{path.name}:{index + 1}: struct end not understood")
                self.struct(name[1], members)
                index += 1
                continue
            match = re.fullmatch(r"typedef (.+) (\w+);", code)
            if match:
                self.types[match[2]] = {"width": self.type_width(match[1], path, number)}
                continue
            match = re.fullmatch(r"localparam (\w+(?: \[[^\]]+\])?) (\w+) = (.*)", code)
            if not match:
                raise ParseError(f"{path.name}:{number}: line not understood: {line!r}")
            text = match[3]
            while not text.endswith(";"):
                text += " " + lines[index].split("//")[0].strip()
                index += 1
            name = match[2]
            kind = match[1]
            if kind in self.types and self.types[kind].get("fields"):
                self.structs[name] = self.struct_literal(text[:-1], path, number)
                continue
            self.values[name] = self.evaluate(text[:-1], path, number)
            literal = sv_number(text[:-1])
            self.widths[name] = 32 if kind == "int" else self.type_width(kind, path, number)
            if literal and literal[1] != self.widths[name]:
                raise ParseError(f"{path.name}:{number}: literal width differs from the type")

    def evaluate(self, text, path=PACKAGE, number=0):
        expression = re.sub(r"\b(\d+)'([hdb])([0-9A-Fa-f_]+)",
                            lambda m: str(sv_number(m[0])[0]), text)
        expression = re.sub(r"\$bits\((\w+)\)", lambda m: str(self.types[m[1]]["width"]),
                            expression)
        expression = re.sub(r"\b(\w+)'\(([^()]+)\)", r"(\2)", expression)
        if not re.fullmatch(r"[\w\s+\-*()|<>]+", expression):
            raise ParseError(f"{path.name}:{number}: expression not understood: {text!r}")
        try:
            return eval(expression, {"__builtins__": {}}, dict(self.values))
        except (NameError, SyntaxError) as error:
            raise ParseError(f"{path.name}:{number}: {error}") from None

    def type_width(self, kind, path, number):
        if kind in self.types:
            return self.types[kind]["width"]
        match = re.fullmatch(r"(logic|\w+)((?: ?\[[^\]]+\])*)", kind.strip())
        if not match or (match[1] != "logic" and match[1] not in self.types):
            raise ParseError(f"{path.name}:{number}: type not understood: {kind!r}")
        width = 1 if match[1] == "logic" else self.types[match[1]]["width"]
        for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", match[2]):
            width *= self.evaluate(high, path, number) - self.evaluate(low, path, number) + 1
        return width

    def declaration(self, text, path, number):
        match = re.fullmatch(r"(\w+(?:\s*\[[^\]]+\])*)\s+(\w+);", text)
        if not match:
            raise ParseError(f"{path.name}:{number}: member not understood: {text!r}")
        element = re.fullmatch(r"\w+\s*\[[^\]]+\]\s*(\[[^\]]+\])", match[1])
        return {"name": match[2], "width": self.type_width(re.sub(r"\s+\[", " [", match[1]),
                                                           path, number),
                "element": self.type_width("logic " + element[1], path, number)
                if element else None}

    def struct(self, name, members):
        lsb = sum(m["width"] for m in members)
        fields = {}
        for member in members:
            lsb -= member["width"]
            fields[member["name"]] = dict(member, lsb=lsb)
        self.types[name] = {"width": sum(m["width"] for m in members), "fields": fields}

    def struct_literal(self, text, path, number):
        body = re.fullmatch(r"'\{(.*)\}", text.strip())
        if not body:
            raise ParseError(f"{path.name}:{number}: struct literal not understood")
        values = {}
        for name, value in re.findall(r"(\w+):\s*(\{[^}]*\}|[^,]+)", body[1]):
            if value.startswith("{"):
                parts = [self.evaluate(p, path, number) for p in value[1:-1].split(",")]
                values[name] = list(reversed(parts))
            else:
                values[name] = self.evaluate(value, path, number)
        return values

    def field(self, struct, name):
        return self.types[struct]["fields"][name]


@functools.cache
def package():
    return Package(PACKAGE)


def pkg_width(name):
    return {"width": package().values[name]}


def pkg_field(lsb, width):
    return {"lsb": package().values[lsb], "width": package().values[width]}


def pkg_bit(name):
    return {"lsb": package().values[name], "width": 1}


def pkg_bits(*names):
    mask = 0
    for name in names:
        mask |= 1 << package().values[name]
    lsb, width = field_span(mask)
    return {"lsb": lsb, "width": width}


def pkg_member(struct, name):
    member = package().field(struct, name)
    return {"lsb": member["lsb"], "width": member["width"]}


def pkg_element(struct, name, index, reset, lane="BYTE_LANE_W"):
    member = package().field(struct, name)
    return {"lsb": package().values[lane] * index, "width": member["element"],
            "reset": package().structs[reset][name][index]}


def package_fields():
    """What the package fixes of each field, by field row of the document."""
    values = package().values
    widths = package().widths
    layers = package().types["layer_order_t"]["width"]
    lane = values["BYTE_LANE_W"]
    fields = {
        ("ID", "MAGIC"): {"lsb": values["ID_MAGIC_LSB"], "width": widths["ID_MAGIC"],
                          "reset": values["ID_MAGIC"]},
        ("ID", "BUILD"): pkg_field("ID_BUILD_LSB", "ID_BUILD_W"),
        ("ID", "Z"): pkg_field("ID_Z_LSB", "ID_Z_W"),
        ("ID", "CORES"): pkg_field("ID_CORES_LSB", "ID_CORES_W"),
        ("ID", "SLOTS"): pkg_field("ID_SLOTS_LSB", "ID_SLOTS_W"),
        ("CTRL", "ET_EN"): pkg_bit("CTRL_ET_EN_BIT"),
        ("CT_WSEL", "BANK"): {"width": widths["WSEL_NONE"], "reset": values["WSEL_NONE"]},
        ("COMMIT", "STREAM"): pkg_width("NUM_STREAMS"),
        ("COMMIT_STS", "PENDING"): pkg_width("NUM_STREAMS"),
        ("COMMIT_STS", "OPEN"): pkg_width("NUM_BANKS"),
        ("COMMIT_STS", "ACTIVE"): pkg_width("NUM_BANKS"),
        ("COMMIT_STS", "REFERENCED"): pkg_width("NUM_BANKS"),
        ("ING_ABORT", "STREAM"): pkg_width("NUM_STREAMS"),
        ("IRQ_STATUS", "HDR_ERR"): pkg_bits("IRQ_HDR_ERR0", "IRQ_HDR_ERR1"),
        ("IRQ_STATUS", "LEN_ERR"): pkg_bits("IRQ_LEN_ERR0", "IRQ_LEN_ERR1"),
        ("IRQ_STATUS", "COMMIT"): pkg_bits("IRQ_COMMIT0", "IRQ_COMMIT1"),
        ("IRQ_STATUS", "WIN"): pkg_bits("IRQ_WIN0", "IRQ_WIN1"),
        ("IRQ_ENABLE", "ENABLE"): pkg_width("IRQ_W"),
        ("HDR_DROP0/1", "COUNT"): pkg_width("ERROR_COUNT_W"),
        ("LEN_ERR0/1", "COUNT"): pkg_width("ERROR_COUNT_W"),
        ("CORE_PARK", "PARK"): pkg_field("CORE_PARK_LSB", "BYTE_LANE_W"),
        ("CORE_STS", "PARKED"): pkg_field("CORE_STS_PARKED_LSB", "BYTE_LANE_W"),
        ("CORE_STS", "BUSY"): pkg_field("CORE_STS_BUSY_LSB", "BYTE_LANE_W"),
        **{("LBUF_OCC", f"STREAM{s}"): {"lsb": lane * s, "width": values["BUF_OCC_W"]}
           for s in STREAMS},
        ("LBUF_OCC", "PEAK"): pkg_field("LBUF_OCC_PEAK_LSB", "BUF_OCC_W"),
        ("ROB_OCC", "USED"): pkg_field("ROB_OCC_USED_LSB", "BYTE_LANE_W"),
        ("ROB_OCC", "PEAK"): pkg_field("ROB_OCC_PEAK_LSB", "BYTE_LANE_W"),
        **{("GOV_THR0/1", f"T_{i}"): pkg_element("gov_cfg_t", "threshold", i, "GOV_CFG_RESET")
           for i in STEPS},
        **{("GOV_LIM0/1", f"L_{i}"):
           pkg_element("gov_cfg_t", "limit", i, "GOV_CFG_RESET", "GOV_LIM_LANE_W")
           for i in STEPS},
        ("GOV_LIM0/1", "HYST"): {"lsb": values["GOV_LIM_HYST_LSB"],
                                 "width": package().field("gov_cfg_t", "hyst")["width"],
                                 "reset": package().structs["GOV_CFG_RESET"]["hyst"]},
        **{("GOV_STS", f"LIMIT{s}"): {"lsb": lane * s, "width": values["ITER_W"],
                                      "reset": values["MAX_ITER"]} for s in STREAMS},
        **{("DISP_WEIGHT", f"W_{s}"): pkg_element("disp_cfg_t", "weight", s, "DISP_CFG_RESET")
           for s in STREAMS},
        **{(register, f"STREAM{s}"):
           pkg_element("disp_cfg_t", register.lower(), s, "DISP_CFG_RESET")
           for register in ("RSV_LBUF", "RSV_CORE", "RSV_ROB") for s in STREAMS},
        ("STAT_SNAP", "TAKE"): pkg_bit("STAT_SNAP_TAKE_BIT"),
        **{("WIN_CFG", f"LOG2N{s}"): {"lsb": lane * s, "width": values["WIN_LOG2_W"],
                                      "reset": values["WIN_LOG2_RESET"]} for s in STREAMS},
        ("WIN_MEAN0/1", "MEAN"): pkg_field("WIN_MEAN_LSB", "WIN_MEAN_W"),
        ("WIN_MEAN0/1", "WINDOWS"): pkg_field("WIN_MEAN_WINDOWS_LSB", "WIN_COUNT_W"),
        ("STAT", "COUNT"): pkg_width("STAT_W"),
        ("CODE[n] +0", "ROWS"): pkg_width("ROWS_W"),
        ("CODE[n] +0", "OFFSET"): pkg_width("OFFSET_W"),
        ("CODE[n] +0", "VALID"): pkg_bit("CODE_CFG_VALID_BIT"),
        ("CODE[n] +4", "ORDER_LO"): {"width": min(32, layers)},
        ("CODE[n] +8", "ORDER_HI"): {"width": layers - 32},
        **{("MCS_*", name): pkg_member("mcs_entry_t", name.lower())
           for name in ("VALID", "BANK", "CODE", "PUNCT", "MAX_ITER", "SHORTEN")},
        ("CT_DATA", "SHIFT"): {"width": widths["SHIFT_NONE"]},
    }
    return fields


PACKAGE_ADDRESSES = {"CODE[n]": "REG_CODE_BASE", "MCS_SHADOW": "REG_MCS_SHADOW_BASE",
                     "MCS_ACTIVE": "REG_MCS_ACTIVE_BASE", "STAT": "REG_STAT_BASE",
                     "CT_DATA": "REG_CT_DATA_BASE"}
PACKAGE_CODE_WORDS = {0: "REG_CODE_CFG", 4: "REG_CODE_ORDER_LO", 8: "REG_CODE_ORDER_HI"}

# Stride constants of each array base, in the order of the document's index rows
MCS_STRIDES = ["REG_MCS_STREAM_STRIDE", "REG_MCS_ENTRY_STRIDE"]
PACKAGE_STRIDES = {
    "REG_CODE_BASE": ["REG_CODE_STRIDE"],
    "REG_MCS_SHADOW_BASE": MCS_STRIDES,
    "REG_MCS_ACTIVE_BASE": MCS_STRIDES,
    "REG_STAT_BASE": ["REG_STAT_STREAM_STRIDE", "REG_STAT_ENTRY_STRIDE",
                      "REG_STAT_COUNTER_STRIDE"],
    "REG_CT_DATA_BASE": ["REG_CT_DATA_CODE_STRIDE", "REG_CT_DATA_ROW_STRIDE",
                         "REG_CT_DATA_COL_STRIDE"],
}


# PARSING

def test_doc_tables_parse():
    data = doc()
    assert data.registers and data.arrays and data.fields
    for register in data.registers:
        assert data.register_fields(register), f"{register} has no field row"
    for (register, offset) in {t for f in data.fields for t in f["targets"]}:
        fields = sorted(data.register_fields(register, offset), key=lambda f: f["lsb"])
        for low, high in zip(fields, fields[1:]):
            assert low["lsb"] + low["width"] <= high["lsb"], \
                f"{register} +{offset}: {low['name']} overlaps {high['name']}"


def test_doc_addresses_are_distinct_and_aligned():
    data = doc()
    spans = []
    for name, register in data.registers.items():
        assert register["address"] % 4 == 0, name
        size = 4
        for _, stride, count in data.arrays.get(name, []):
            size = max(size, stride * count)
        if name == "CODE[n]":
            size = 16 * data.parameters["NUM_CODES"]
        spans.append((register["address"], register["address"] + size, name))
    spans.sort()
    for low, high in zip(spans, spans[1:]):
        assert low[1] <= high[0], f"{low[2]} overlaps {high[2]}"


def test_header_lines_parse():
    assert header_macros(HEADER)


def test_package_lines_parse():
    assert package().values["REG_ID"] == 0


# COMPILERS

@pytest.mark.parametrize("name, standard", [("gcc", "-std=c99"), ("g++", "-std=c++11")])
def test_header_compiles(tmp_path, name, standard):
    language = "c" if name == "gcc" else "c++"
    command = [compiler(name), standard, "-Wall", "-Wextra", "-Werror", "-fsyntax-only",
               "-x", language]
    result = subprocess.run(command + [str(HEADER)], capture_output=True, text=True)
    assert result.returncode == 0, result.stderr

    # Macro bodies are only compiled where they are expanded
    source = tmp_path / "regmap.c"
    source.write_text(c_program(header_expressions()))
    result = subprocess.run(command + [str(source)], capture_output=True, text=True)
    assert result.returncode == 0, result.stderr


# DOCUMENT AGAINST HEADER

def test_header_addresses(header):
    data = doc()
    for name, register in data.registers.items():
        assert header[header_address(name)] == register["address"], name
    for name, dimensions in data.arrays.items():
        function, base = HEADER_ARRAYS[name]
        for indices in array_samples(name):
            expected = data.registers[name]["address"] + \
                sum(stride * i for (_, stride, _), i in zip(dimensions, indices))
            call = f"{function}({', '.join(map(str, indices))})"
            assert header[call] == expected, call
    assert header["BTN_REG_CODE_STRIDE"] == data.arrays["CODE[n]"][0][1]
    for offset, function in HEADER_CODE_WORDS.items():
        for n in range(data.parameters["NUM_CODES"]):
            assert header[f"{function}({n})"] == data.registers["CODE[n]"]["address"] + \
                16 * n + offset, function
    for prefix, function in HEADER_STREAM_REGISTERS.items():
        for s in STREAMS:
            assert header[f"{function}({s})"] == data.registers[f"{prefix}{s}"]["address"]


def test_header_fields(header):
    data = doc()
    rows = {(f["row"], f["name"]): f for f in data.fields}
    assert set(HEADER_FIELDS) == set(rows), "field rows differ from the header map"
    for key, field in rows.items():
        expression = HEADER_FIELDS[key]
        if expression is WHOLE_WORD:
            assert (field["lsb"], field["width"]) == (0, 32), key
            continue
        assert field_span(header[expression]) == (field["lsb"], field["width"]), \
            f"{key}: header {header[expression]:#x}"


def test_header_resets(header):
    data = doc()
    rows = {f["row"] for f in data.fields}
    for row in rows:
        field = next(f for f in data.fields if f["row"] == row)
        register, offset = field["targets"][0]
        reset = data.reset(register, offset)
        if row in HEADER_RESETS:
            assert header[HEADER_RESETS[row]] == reset, row
        elif row == "ID":
            magic = next(f for f in data.fields if f["row"] == "ID" and f["name"] == "MAGIC")
            assert header["BTN_ID_MAGIC"] << header["BTN_ID_MAGIC_SHIFT"] == \
                magic["reset"] << magic["lsb"]
        else:
            assert reset in (0, None), f"{row} resets to {reset:#x}, the header has no value"


def test_header_id_decodes(header):
    data = doc()
    for build in ("trx", "rx2"):
        word = data.reset("ID", build=build)
        assert (word & header["BTN_ID_BUILD_MASK"]) >> header["BTN_ID_BUILD_SHIFT"] == \
            header[f"BTN_ID_BUILD_{build.upper()}"]
        for name, parameter in (("Z", "Z"), ("CORES", "NUM_CORES"), ("SLOTS", "SLOTS")):
            assert (word & header[f"BTN_ID_{name}_MASK"]) >> header[f"BTN_ID_{name}_SHIFT"] == \
                data.parameters[parameter]


def test_header_shift_mask_pairs(header):
    pairs = shift_mask_pairs()
    for shift, mask in zip(pairs[::2], pairs[1::2]):
        assert field_span(header[mask])[0] == header[shift], shift


def test_header_mcs_entry(header):
    fields = {f["name"]: f for f in doc().register_fields("MCS_SHADOW")}
    for values in MCS_SAMPLES:
        word = 0
        for name, value in values.items():
            word |= (value & ((1 << fields[name]["width"]) - 1)) << fields[name]["lsb"]
        assert header[mcs_entry_call(values)] == word, values


def test_header_statistics_and_sizes(header):
    data = doc()
    stat = {word: count for word, _, count in data.arrays["STAT"]}
    assert header["BTN_STAT_COUNTERS"] == stat["counter"]
    assert header["BTN_NUM_STREAMS"] == stat["stream"]
    assert header["BTN_MCS_ENTRIES"] == stat["entry"]
    assert [header[f"BTN_STAT_ITER({n})"] for n in range(1, 9)] == \
        list(range(header["BTN_STAT_COUNTERS"] - 8, header["BTN_STAT_COUNTERS"]))
    table = {word: count for word, _, count in data.arrays["CT_DATA"]}
    assert (table["row"], table["column"]) == (header["BTN_MAX_ROWS"], header["BTN_NUM_COLS"])


def test_header_limits(header):
    rows = {(f["row"], f["name"]): f for f in doc().fields}
    assert {key for key, field in rows.items() if field["range"]} == set(HEADER_LIMITS)
    for key, (low, high) in HEADER_LIMITS.items():
        field = rows[key]
        assert (header[low], header[high]) == field["range"], key
        assert field["range"][1] < 1 << field["width"], f"{key}: range exceeds the field"


def test_header_defines_nothing_unchecked():
    used = set()
    for expression in header_expressions():
        used.update(re.findall(r"\bBTN_\w+", expression))
    unchecked = set(header_macros(HEADER)) - used
    assert not unchecked, f"header macros that no check reads: {sorted(unchecked)}"


# DOCUMENT AGAINST PACKAGE

def test_package_addresses():
    data = doc()
    pkg = package()
    used = set()
    for name, register in data.registers.items():
        constant = PACKAGE_ADDRESSES.get(name, f"REG_{name}")
        assert pkg.values.get(constant) == register["address"], name
        used.add(constant)
        if name in data.arrays:
            documented = [(word, stride) for word, stride, _ in data.arrays[name]]
            strides = PACKAGE_STRIDES[constant]
            assert [pkg.values[s] for s in strides] == [stride for _, stride in documented], \
                name
            for stride, (doc_word, _) in zip(strides, documented):
                word = stride.removesuffix("_STRIDE").rsplit("_", 1)[-1].lower()
                assert doc_word.startswith(word[:3]), f"{name}: {stride} against {doc_word}"
            used.update(strides)
    for offset, constant in PACKAGE_CODE_WORDS.items():
        assert pkg.values[constant] == offset
        used.add(constant)
    unused = {n for n in pkg.values if n.startswith("REG_")} - used
    assert not unused, f"package registers not in the document: {sorted(unused)}"


def test_package_fields():
    data = doc()
    pkg_fields = package_fields()
    rows = {(f["row"], f["name"]): f for f in data.fields}
    assert set(pkg_fields) <= set(rows), "package fields not in the document"
    for key, expected in pkg_fields.items():
        field = rows[key]
        assert expected["width"] == field["width"], f"{key}: width"
        if "lsb" in expected:
            assert expected["lsb"] == field["lsb"], f"{key}: position"
        if "reset" in expected:
            assert expected["reset"] == field["reset"], f"{key}: reset"


def test_package_counts():
    data = doc()
    pkg = package()
    for name, dimensions in data.arrays.items():
        counts = {word: count for word, _, count in dimensions}
        expected = {"stream": pkg.values["NUM_STREAMS"], "entry": pkg.values["MCS_ENTRIES"],
                    "counter": pkg.values["STAT_COUNTERS"], "row": pkg.values["MAX_ROWS"],
                    "column": pkg.values["NUM_COLS"], "code": pkg.values["MAX_CODES"]}
        for word, count in counts.items():
            assert count == expected[word], f"{name} {word}"
    assert pkg.values["IRQ_W"] == sum(f["width"] for f in data.register_fields("IRQ_STATUS"))


def test_package_defines_every_field():
    rows = {(f["row"], f["name"]) for f in doc().fields}
    missing = sorted(rows - set(package_fields()))
    assert not missing, f"fields the package does not define: {missing}"


def test_header_package_values(header):
    pkg = package()
    for macro, expression in HEADER_PACKAGE_VALUES.items():
        assert header[macro] == pkg.evaluate(expression), macro


# DOCUMENT AGAINST THE TOP-LEVEL BENCH

class BenchStub:
    build = "trx"
    z = 64
    cores = NUM_CORES

    def __init__(self):
        self.rng = np.random.default_rng(1)


@functools.cache
def bench_modules():
    sys.path.insert(0, str(BENCH))
    import gen_top
    import tests_codec
    import top_tests
    return gen_top, tests_codec, top_tests


def test_bench_addresses():
    data = doc()
    gen_top, _, _ = bench_modules()
    single = {"ID", "CTRL", "CT_WSEL", "COMMIT", "COMMIT_STS", "ING_ABORT", "IRQ_STATUS",
              "IRQ_ENABLE", "CORE_PARK", "CORE_STS", "LBUF_OCC", "ROB_OCC", "GOV_STS",
              "DISP_WEIGHT", "RSV_LBUF", "RSV_CORE", "RSV_ROB", "STAT_SNAP", "WIN_CFG",
              "MCS_SHADOW", "MCS_ACTIVE", "CT_DATA"}
    for name in single:
        assert getattr(gen_top, name) == data.registers[name]["address"], name
    for name in ("HDR_DROP", "LEN_ERR", "GOV_THR", "GOV_LIM", "WIN_MEAN"):
        assert list(getattr(gen_top, name)) == \
            [data.registers[f"{name}{s}"]["address"] for s in STREAMS], name
    assert gen_top.CODE_BASE == data.registers["CODE[n]"]["address"]
    assert gen_top.STAT_BASE == data.registers["STAT"]["address"]
    for name, function in (("STAT", gen_top.stat_addr), ("CT_DATA", gen_top.ct_addr)):
        for indices in array_samples(name):
            expected = data.registers[name]["address"] + \
                sum(stride * i for (_, stride, _), i in zip(data.arrays[name], indices))
            assert function(*indices) == expected, (name, indices)
    for n in range(data.parameters["NUM_CODES"]):
        assert gen_top.code_addr(n, 8) == data.registers["CODE[n]"]["address"] + 16 * n + 8


def test_bench_mcs_word():
    gen_top, _, _ = bench_modules()
    fields = {f["name"]: f for f in doc().register_fields("MCS_SHADOW")}
    for values in MCS_SAMPLES[:2]:
        word = gen_top.mcs_word(values["BANK"], values["CODE"], values["SHORTEN"],
                                bool(values["PUNCT"]), values["MAX_ITER"], bool(values["VALID"]))
        expected = sum(v << fields[k]["lsb"] for k, v in values.items())
        assert word == expected, values
        entry = gen_top.Entry(word)
        assert (entry.bank, entry.code, entry.max_iter, entry.shorten) == \
            (values["BANK"], values["CODE"], values["MAX_ITER"], values["SHORTEN"])


def test_bench_resets_and_access():
    data = doc()
    gen_top, tests_codec, top_tests = bench_modules()
    by_address = {r["address"]: (name, r["access"]) for name, r in data.registers.items()}
    stub = BenchStub()
    for address, reset, _, _ in tests_codec.rw_registers(stub):
        name, access = by_address[address]
        assert access == "RW", f"bench writes {name} as RW, the document has {access}"
        assert reset == data.reset(name), name
    for address, reset in tests_codec.RO_REGISTERS:
        name, access = by_address[address]
        assert access == "RO", f"bench treats {name} as RO, the document has {access}"
        assert reset == data.reset(name), name
    assert gen_top.GOV_THR_RESET == data.reset("GOV_THR0")
    assert gen_top.GOV_LIM_RESET == data.reset("GOV_LIM1")
    for build in ("trx", "rx2"):
        stub.build = build
        assert top_tests.id_value(stub) == data.reset("ID", build=build), build
