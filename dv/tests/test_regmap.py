import re
import shutil
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "btn_regs.h"
PACKAGE = ROOT / "rtl" / "btn_pkg.sv"
STREAMS = range(2)
STEPS = range(4)
CORES = range(8)


def lanes(struct, member, count, width="BYTE_LANE_W"):
    """Packs the reset elements of a struct member one lane apart, as the register holds them."""
    return (f"for (int i = 0; i < {count}; i++) "
            f"value |= 64'({struct}.{member}[i]) << ({width} * i);")


def mcs(**members):
    """An MCS entry with the given members set, read as a register word."""
    sets = " ".join(f"entry.{name} = {value};" for name, value in members.items())
    return f"entry = '0; {sets} value = 64'(entry);"


def mcs_lsb(member):
    return f"entry = '0; entry.{member} = 1; value = $clog2(entry);"


# Each pair is a C expression over the header and the SystemVerilog expression
# or statements (setting value) over the package that must give the same number.
ADDRESSES = re.findall(r"^#define BTN_REG_(\w+) ", HEADER.read_text(), re.M)
PAIRS = [(f"BTN_REG_{name}", f"REG_{name}") for name in ADDRESSES]
PAIRS += [(f"BTN_REG_{name}({s})", f"REG_{name}{s}")
          for name in ("GOV_THR", "GOV_LIM", "WIN_MEAN") for s in STREAMS]
PAIRS += [(f"BTN_REG_CODE_{word}({n})", f"REG_CODE_BASE + {n} * REG_CODE_STRIDE + REG_CODE_{word}")
          for word in ("CFG", "ORDER_LO", "ORDER_HI") for n in (1, 7)]
PAIRS += [(f"BTN_REG_MCS_{kind}({s}, {e})",
           f"REG_MCS_{kind}_BASE + {s} * REG_MCS_STREAM_STRIDE + {e} * REG_MCS_ENTRY_STRIDE")
          for kind in ("SHADOW", "ACTIVE") for s, e in ((1, 0), (0, 1), (1, 15))]
PAIRS += [(f"BTN_REG_STAT({s}, {e}, {k})",
           f"REG_STAT_BASE + {s} * REG_STAT_STREAM_STRIDE + {e} * REG_STAT_ENTRY_STRIDE"
           f" + {k} * REG_STAT_COUNTER_STRIDE")
          for s, e, k in ((1, 0, 0), (0, 1, 0), (0, 0, 1), (1, 15, 12), (0, 15, 15))]
PAIRS += [(f"BTN_REG_CT_DATA({n}, {r}, {c})",
           f"REG_CT_DATA_BASE + {n} * REG_CT_DATA_CODE_STRIDE + {r} * REG_CT_DATA_ROW_STRIDE"
           f" + {c} * REG_CT_DATA_COL_STRIDE")
          for n, r, c in ((1, 0, 0), (0, 1, 0), (0, 0, 1), (7, 9, 39))]

# SIZES AND CODES
PAIRS += [
    ("BTN_NUM_STREAMS", "NUM_STREAMS"),
    ("BTN_MCS_ENTRIES", "MCS_ENTRIES"),
    ("BTN_NUM_BANKS", "NUM_BANKS"),
    ("BTN_NUM_COLS", "NUM_COLS"),
    ("BTN_MIN_ROWS", "MIN_ROWS"),
    ("BTN_MAX_ROWS", "MAX_ROWS"),
    ("BTN_MAX_ROW_BLOCKS", "MAX_ROW_BLOCKS"),
    ("BTN_MAX_ITER", "MAX_ITER"),
    ("BTN_BUF_SLOTS", "BUF_SLOTS"),
    ("BTN_HARQ_PROCS", "HARQ_PROCS"),
    ("BTN_ID_MAGIC", "ID_MAGIC"),
    ("BTN_VERSION_MAJOR", "VERSION_MAJOR"),
    ("BTN_VERSION_MINOR", "VERSION_MINOR"),
    ("BTN_ID_BUILD_TRX", "BUILD_TRX"),
    ("BTN_ID_BUILD_RX2", "BUILD_RX2"),
    ("BTN_ID_BUILD_FH", "BUILD_FH"),
    ("BTN_CT_WSEL_BANK0", "WSEL_BANK0"),
    ("BTN_CT_WSEL_BANK1", "WSEL_BANK1"),
    ("BTN_CT_WSEL_NONE", "WSEL_NONE"),
    ("BTN_STAT_FRAMES", "STAT_FRAMES"),
    ("BTN_STAT_PARITY_FAIL", "STAT_PARITY_FAIL"),
    ("BTN_STAT_CORRECTED", "STAT_CORRECTED"),
    ("BTN_STAT_GOV_CUT", "STAT_GOV_CUT"),
    ("BTN_STAT_BACKPRESSURE", "STAT_BACKPRESSURE"),
    ("BTN_STAT_COUNTERS", "STAT_COUNTERS"),
    ("BTN_STAT_COMBINED", "STAT_COMBINED"),
    ("BTN_STAT_COMBINED_FAIL", "STAT_COMBINED_FAIL"),
    ("BTN_STAT_MISS", "STAT_MISS"),
    ("BTN_STAT_FH_COUNTERS", "STAT_FH_COUNTERS"),
    ("BTN_CODE_LAYER_BITS", "LAYER_W"),
    ("BTN_CODE_ORDER_LO_LAYERS", "32 / LAYER_W"),
    ("BTN_CT_DATA_NO_BLOCK", "SHIFT_NONE"),
]
PAIRS += [(f"BTN_STAT_ITER({n})", f"STAT_ITER_BASE + {n - 1}") for n in (1, 8)]

# FIELDS
PAIRS += [
    ("BTN_ID_MAGIC_SHIFT", "ID_MAGIC_LSB"),
    ("BTN_ID_MAGIC_MASK", "field(ID_MAGIC_LSB, $bits(ID_MAGIC))"),
    ("BTN_VERSION_MAJOR_SHIFT", "VERSION_MAJOR_LSB"),
    ("BTN_VERSION_MAJOR_MASK", "field(VERSION_MAJOR_LSB, $bits(VERSION_MAJOR))"),
    ("BTN_VERSION_MINOR_SHIFT", "VERSION_MINOR_LSB"),
    ("BTN_VERSION_MINOR_MASK", "field(VERSION_MINOR_LSB, $bits(VERSION_MINOR))"),
    ("BTN_CTRL_ET_EN", "field(CTRL_ET_EN_BIT, 1)"),
    ("BTN_CT_WSEL_MASK", "field(0, $bits(WSEL_NONE))"),
    ("BTN_COMMIT_STREAM(0) | BTN_COMMIT_STREAM(1)", "field(0, NUM_STREAMS)"),
    ("BTN_COMMIT_STS_PENDING(0) | BTN_COMMIT_STS_PENDING(1)", "field(0, NUM_STREAMS)"),
    ("BTN_ING_ABORT_STREAM(0) | BTN_ING_ABORT_STREAM(1)", "field(0, NUM_STREAMS)"),
    ("BTN_IRQ_ALL", "field(0, IRQ_W)"),
    ("BTN_IRQ_ALL_FH", "field(0, IRQ_FH_W)"),
    ("BTN_IRQ_HARQ_MISS", "field(IRQ_HARQ_MISS, 1)"),
    ("BTN_HARQ_MASK", "field(0, HARQ_PROCS)"),
    (" | ".join(f"BTN_HARQ_PROCESS({p})" for p in range(16)), "field(0, HARQ_PROCS)"),
    ("BTN_LBUF_OCC_STREAM0_SHIFT", "0"),
    ("BTN_LBUF_OCC_STREAM1_SHIFT", "BYTE_LANE_W"),
    ("BTN_LBUF_OCC_PEAK_SHIFT", "LBUF_OCC_PEAK_LSB"),
    ("BTN_LBUF_OCC_FIELD_MASK", "field(0, BUF_OCC_W)"),
    ("BTN_ROB_OCC_USED_SHIFT", "ROB_OCC_USED_LSB"),
    ("BTN_ROB_OCC_PEAK_SHIFT", "ROB_OCC_PEAK_LSB"),
    ("BTN_ROB_OCC_FIELD_MASK", "field(0, BYTE_LANE_W)"),
    ("BTN_GOV_STEPS", "GOV_STEPS"),
    ("BTN_GOV_THR_FIELD_MASK", "field(0, BUF_OCC_W)"),
    ("BTN_GOV_THR_MAX", "BUF_SLOTS"),
    ("BTN_GOV_THR_RESET", lanes("GOV_CFG_RESET", "threshold", 4)),
    ("BTN_GOV_LIM_FIELD_MASK", "field(0, ITER_W)"),
    ("BTN_GOV_LIM_MAX", "MAX_ITER"),
    ("BTN_GOV_LIM_HYST_SHIFT", "GOV_LIM_HYST_LSB"),
    ("BTN_GOV_LIM_HYST_MASK", "field(GOV_LIM_HYST_LSB, HYST_W)"),
    ("BTN_GOV_LIM_RESET", lanes("GOV_CFG_RESET", "limit", 4, "GOV_LIM_LANE_W")
     + " value |= 64'(GOV_CFG_RESET.hyst) << GOV_LIM_HYST_LSB;"),
    ("BTN_GOV_STS_FIELD_MASK", "field(0, ITER_W)"),
    ("BTN_GOV_STS_RESET", "MAX_ITER | MAX_ITER << BYTE_LANE_W"),
    ("BTN_DISP_WEIGHT_MASK", "field(0, WEIGHT_W)"),
    ("BTN_DISP_WEIGHT_MIN", "1"),
    ("BTN_DISP_WEIGHT_RESET", lanes("DISP_CFG_RESET", "weight", 2)),
    ("BTN_RSV_LBUF_MASK", "field(0, BUF_OCC_W)"),
    ("BTN_RSV_LBUF_MAX", "BUF_SLOTS / 2"),
    ("BTN_RSV_LBUF_RESET", lanes("DISP_CFG_RESET", "rsv_lbuf", 2)),
    ("BTN_RSV_CORE_MASK", "field(0, RSV_CORE_W)"),
    ("BTN_RSV_CORE_MAX(8, 4)", "8 * 4 / 2"),
    ("BTN_RSV_CORE_RESET", lanes("DISP_CFG_RESET", "rsv_core", 2)),
    ("BTN_RSV_ROB_MASK", "field(0, RSV_ROB_W)"),
    ("BTN_RSV_ROB_MAX(72)", "72 / 2"),
    ("BTN_RSV_ROB_RESET", lanes("DISP_CFG_RESET", "rsv_rob", 2)),
    ("BTN_STAT_SNAP_TAKE", "field(STAT_SNAP_TAKE_BIT, 1)"),
    ("BTN_WIN_CFG_FIELD_MASK", "field(0, WIN_LOG2_W)"),
    ("BTN_WIN_LOG2N_MAX", "WIN_LOG2_MAX"),
    ("BTN_WIN_CFG_RESET", "WIN_LOG2_RESET | WIN_LOG2_RESET << BYTE_LANE_W"),
    ("BTN_WIN_MEAN_MASK", "field(WIN_MEAN_LSB, WIN_MEAN_W)"),
    ("BTN_WIN_MEAN_FRACTION_BITS", "WIN_MEAN_W - ITER_W"),
    ("BTN_WIN_MEAN_WINDOWS_SHIFT", "WIN_MEAN_WINDOWS_LSB"),
    ("BTN_WIN_MEAN_WINDOWS_MASK", "field(WIN_MEAN_WINDOWS_LSB, WIN_COUNT_W)"),
    ("BTN_CODE_ROWS_MASK >> BTN_CODE_ROWS_SHIFT", "field(0, ROWS_W)"),
    ("BTN_CODE_OFFSET_MASK >> BTN_CODE_OFFSET_SHIFT", "field(0, OFFSET_W)"),
    ("BTN_CODE_VALID", "field(CODE_CFG_VALID_BIT, 1)"),
    ("BTN_CT_DATA_SHIFT_MASK", "field(0, $bits(SHIFT_NONE))"),
]
for name, lsb, width in (("BUILD", "ID_BUILD_LSB", "ID_BUILD_W"), ("Z", "ID_Z_LSB", "ID_Z_W"),
                         ("CORES", "ID_CORES_LSB", "ID_CORES_W"),
                         ("SLOTS", "ID_SLOTS_LSB", "ID_SLOTS_W")):
    PAIRS += [(f"BTN_ID_{name}_SHIFT", lsb), (f"BTN_ID_{name}_MASK", f"field({lsb}, {width})")]
for name in ("OPEN", "ACTIVE", "REFERENCED"):
    PAIRS.append((f"(BTN_COMMIT_STS_{name}(0) | BTN_COMMIT_STS_{name}(1)) / "
                  f"BTN_COMMIT_STS_{name}(0)", "field(0, NUM_BANKS)"))
for name in ("HDR_ERR", "LEN_ERR", "COMMIT", "WIN"):
    PAIRS += [(f"BTN_IRQ_{name}({s})", f"field(IRQ_{name}{s}, 1)") for s in STREAMS]
for name, lsb in (("CORE_PARK", "CORE_PARK_LSB"), ("CORE_STS_PARKED", "CORE_STS_PARKED_LSB"),
                  ("CORE_STS_BUSY", "CORE_STS_BUSY_LSB")):
    PAIRS.append((" | ".join(f"BTN_{name}({c})" for c in CORES), f"field({lsb}, BYTE_LANE_W)"))
PAIRS += [(f"BTN_GOV_THR_SHIFT({i})", f"BYTE_LANE_W * {i}") for i in STEPS]
PAIRS += [(f"BTN_GOV_LIM_SHIFT({i})", f"GOV_LIM_LANE_W * {i}") for i in STEPS]
PAIRS += [(f"BTN_{name}({s})", f"BYTE_LANE_W * {s}") for s in STREAMS
          for name in ("GOV_STS_SHIFT", "STREAM_FIELD_SHIFT", "WIN_CFG_SHIFT")]

# MCS ENTRIES
PAIRS += [("BTN_MCS_VALID", mcs(valid="'1")), ("BTN_MCS_PUNCT", mcs(punct="'1"))]
for name in ("bank", "code", "max_iter", "shorten"):
    PAIRS += [(f"BTN_MCS_{name.upper()}_SHIFT", mcs_lsb(name)),
              (f"BTN_MCS_{name.upper()}_MASK", mcs(**{name: "'1"}))]
for values in ((1, 1, 5, 0, 8, 64), (0, 0, 7, 1, 1, 1024), (1, 1, 7, 1, 15, 2047)):
    members = dict(zip(("valid", "bank", "code", "punct", "max_iter", "shorten"), values))
    PAIRS.append((f"BTN_MCS_ENTRY({', '.join(map(str, values))})", mcs(**members)))


def compiler(name):
    path = shutil.which(name)
    if path is None:
        pytest.fail(f"{name} is not installed, so the register header cannot be checked")
    return path


def c_program():
    lines = ["#include <stdio.h>", f'#include "{HEADER}"', "int main(void) {"]
    lines += [f'  printf("%d %llu\\n", {i}, (unsigned long long)({c}));'
              for i, (c, _) in enumerate(PAIRS)]
    return "\n".join(lines + ["  return 0;", "}", ""])


def sv_program():
    lines = ["module regmap_values;", "  import btn_pkg::*;", "  longint unsigned value;",
             "  mcs_entry_t entry;",
             "  function automatic longint unsigned field(int lsb, int width);",
             "    return ((64'd1 << width) - 1) << lsb;", "  endfunction", "  initial begin"]
    for i, (_, sv) in enumerate(PAIRS):
        body = sv if ";" in sv else f"value = 64'({sv});"
        lines.append(f'    value = 0; {body} $display("%0d %0d", {i}, value);')
    return "\n".join(lines + ["  end", "endmodule", ""])


def values(output):
    return {int(i): int(v) for i, v in re.findall(r"^(\d+) (\d+)$", output, re.M)}


@pytest.mark.parametrize("name, standard", [("gcc", "-std=c99"), ("g++", "-std=c++11")])
def test_header_compiles(tmp_path, name, standard):
    command = [compiler(name), standard, "-Wall", "-Wextra", "-Werror", "-fsyntax-only", "-x",
               "c" if name == "gcc" else "c++"]
    result = subprocess.run(command + [str(HEADER)], capture_output=True, text=True)
    assert result.returncode == 0, result.stderr

    # Macro bodies are compiled only where they are expanded
    source = tmp_path / "regmap.c"
    source.write_text(c_program())
    result = subprocess.run(command + [str(source)], capture_output=True, text=True)
    assert result.returncode == 0, result.stderr


def test_header_equals_package(tmp_path):
    source = tmp_path / "regmap.c"
    source.write_text(c_program())
    subprocess.run([compiler("gcc"), "-std=c99", "-o", str(tmp_path / "c_values"), str(source)],
                   check=True)
    header = values(subprocess.run([str(tmp_path / "c_values")], capture_output=True,
                                   text=True, check=True).stdout)

    (tmp_path / "regmap_values.sv").write_text(sv_program())
    build = subprocess.run([compiler("verilator"), "--binary", "-Wno-fatal", "--Mdir",
                            str(tmp_path / "obj"), "-o", "sv_values", str(PACKAGE),
                            str(tmp_path / "regmap_values.sv")], capture_output=True, text=True)
    assert build.returncode == 0, build.stdout[-3000:] + build.stderr[-3000:]
    run = subprocess.run([str(tmp_path / "obj" / "sv_values")], capture_output=True, text=True,
                         check=True)
    package = values(run.stdout)

    assert len(header) == len(package) == len(PAIRS)
    differ = [f"{c} = {header[i]:#x}, package {package[i]:#x}"
              for i, (c, _) in enumerate(PAIRS) if header[i] != package[i]]
    assert not differ, "\n".join(differ)


def test_every_macro_and_register_is_compared():
    c_names = set(re.findall(r"\bBTN_\w+", " ".join(c for c, _ in PAIRS)))
    macros = set(re.findall(r"^#define (BTN_\w+)", HEADER.read_text(), re.M)) - {"BTN_REGS_H"}
    assert not macros - c_names, f"header macros not compared: {sorted(macros - c_names)}"
    sv_names = set(re.findall(r"\bREG_\w+", " ".join(sv for _, sv in PAIRS)))
    registers = set(re.findall(r"localparam .* (REG_\w+) =", PACKAGE.read_text()))
    missing = sorted(registers - sv_names)
    assert not missing, f"package registers not compared: {missing}"
