#!/usr/bin/env python3
import argparse
import collections
import csv
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "ci", "waiver"]
NOTE = ("# Deliberate test bugs. Each row is one RTL fault that mutate.py applies to a copy "
        "of the tree, never to the design itself.")
MAX_WAIVERS = 2

# FILES
# Packages, RAM wrappers and the thin build tops hold no unit logic.
SKIPPED_FILES = re.compile(r"btn_(\w+_)?pkg\.sv$|btn_ram_\w+\.sv$|btn_(trx|rx2)\.sv$")

# OPERATORS
# Tried in this order on a drawn line. The first one that matches outside a
# range select is applied to its first match.
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>=-])>(?![>=])", ">="),
    ("ge_to_gt", r"(?<![>])>=", ">"),
    ("add_to_sub", r"(?<![+])\+(?![+:=])", "-"),
    ("sub_to_add", r"(?<![-])-(?![-:>=])", "+"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~(?![&|^])", ""),
    ("bitand_to_or", r"(?<![&~])&(?![&=])", "|"),
    ("bitor_to_and", r"(?<![|~])\|(?![|=-])", "&"),
    ("xor_to_xnor", r"(?<![~])\^(?!~)", "~^"),
    ("one_to_zero", r"\b1'b1\b", "1'b0"),
    ("zero_to_one", r"\b1'b0\b", "1'b1"),
]

# CLASSIFICATION
# A statement is control logic when it is an if or case condition, or when
# the signal or port it assigns (any signal, for a statement that assigns
# none) has one of these words in its name. Every other statement is
# datapath, and each line takes the kind of its statement.
CONTROL_WORDS = {
    "state", "valid", "tvalid", "ready", "tready", "last", "tlast", "first", "start",
    "done", "busy", "free", "full", "empty", "pending", "req", "ack", "grant", "en",
    "enable", "we", "count", "cnt", "ptr", "head", "tail", "err", "error", "abort",
    "park", "commit", "stall", "hold", "held", "take", "pop", "push", "open", "active",
    "ref", "pick", "decide", "fire", "accept", "land", "landed", "beat", "psel",
    "penable", "pready", "pslverr", "wait", "skid", "issue", "occupancy", "occ",
    "clean", "complete", "live", "cut", "limit", "iter",
}
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(if|unique\s+case|unique0\s+case|priority\s+case|case[xz]?)\s*\(")
DECLARATION = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|typedef|"
    r"import|module|endmodule|function|endfunction|task|endtask|genvar|struct|enum|"
    r"package|endpackage|`)\b")
CONTINUED = re.compile(r"(&&|\|\||[-+*&|^?(=:~!])$")
CONTINUING = re.compile(r"^(&&|\|\||[-+*&|^?:)])")
LOOP_HEADER = re.compile(r"^for\s*\(")
TIE_OFF = re.compile(r"^assign\s+[^=]+=\s*(\d*'[bdh][0-9a-fA-F_]+|'[01]|\d+)\s*;$")
RESET_TEST = re.compile(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*i_rst_n\s*\)")
ASSIGN_TARGET = re.compile(
    r"^(?:assign\s+)?([A-Za-z_][\w.]*(?:\[[^\]]*\])*(?:\.[\w]+(?:\[[^\]]*\])*)*)\s*(?:<=|=)(?!=)")
IDENTIFIER = re.compile(r"(?<![\w$'`.])[A-Za-z_]\w*")
KEYWORDS = {
    "assign", "if", "else", "begin", "end", "case", "endcase", "unique", "unique0",
    "priority", "default", "for", "always_ff", "always_comb", "always_latch", "posedge",
    "negedge", "or", "and", "not", "return", "automatic", "inside", "int", "logic",
}

# TESTS
# The quick subset that a row is run against, by unit. A test is
# suite:config:names, where names are joined by + and "all" is the suite's
# own default list. The statistics suite takes all only, and its config
# lists the builds (trx_rx2).
SUITES = ("core", "top", "stat")
PROOFS = ("eqy", "miter")
HELPERS = ROOT / "dv" / "mutants" / "proofs"
UNIT_TESTS = {
    "core": "core:z16_s4:all",
    "cnu": "core:z16_s4:all",
    "stat": "stat:trx_rx2:all",
}
TOP_TESTS = {
    "csr": "top:trx_z16_c2:regs",
    "ctab": "top:trx_z16_c2:regs",
    "ing": "top:trx_z16_c2:len_err",
    "enc": "top:trx_z16_c2:enc_rates+enc_bp",
}
TOP_TEST = "top:trx_z16_c2:rates"


def unit_of(path):
    return Path(path).stem[len("btn_"):].split("_")[0]


def test_of(unit):
    return UNIT_TESTS.get(unit) or TOP_TESTS.get(unit, TOP_TEST)


# TABLE
def read_table(path):
    if not path.exists():
        return []
    with path.open(newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    rows = list(csv.DictReader(lines))
    for row in rows:
        missing = [field for field in FIELDS if row.get(field) is None]
        if missing:
            raise SystemExit(f"{path}: row {row.get('id')} has no {', '.join(missing)}")
    return rows


def write_table(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("w", newline="") as handle:
        handle.write(NOTE + "\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows({field: row.get(field, "") for field in FIELDS} for row in rows)


# LINE SCAN
def masked(code):
    """Blank out range selects, which hold widths rather than logic."""
    out = list(code)
    stack = []
    for index, char in enumerate(code):
        if char == "[":
            stack.append(index)
        elif char == "]" and stack:
            start = stack.pop()
            if ":" in code[start:index + 1]:
                out[start:index + 1] = " " * (index + 1 - start)
    return "".join(out)


def enclosing_group(code, index):
    """The innermost bracketed group around a position, or the whole line."""
    depth = 0
    start = 0
    for position in range(index - 1, -1, -1):
        if code[position] in ")]}":
            depth += 1
        elif code[position] in "([{":
            if depth == 0:
                start = position + 1
                break
            depth -= 1
    depth = 0
    end = len(code)
    for position in range(index, len(code)):
        if code[position] in "([{":
            depth += 1
        elif code[position] in ")]}":
            if depth == 0:
                end = position
                break
            depth -= 1
    return code[start:end]


def mutate(code, loops=frozenset()):
    """Apply the first operator that matches, returning its name and the new line.

    A match inside a group of constants only (parameters, loop variables and
    numbers) is passed over, because it changes elaboration rather than logic.
    """
    body, sep, comment = code.partition("//")
    visible = masked(body)
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, visible):
            if not reads_signal(enclosing_group(visible, match.start()), loops):
                continue
            new = body[:match.start()] + replacement + body[match.end():]
            return name, (new.rstrip() + ("  " + sep + comment if sep else "")).strip()
    return None, None


def loop_variables(text):
    return set(re.findall(r"\bfor\s*\(\s*(?:int|genvar|integer)?\s*(\w+)\s*=", text)) | \
        set(re.findall(r"\bgenvar\s+(\w+)", text))


def reads_signal(code, loops):
    for name in IDENTIFIER.findall(code):
        if name in KEYWORDS or name in loops or name.isupper() or name[0].isupper():
            continue
        return True
    return False


def name_words(name):
    return set(re.split(r"[_.\[\]]+", name.lower()))


def classify(code):
    code = re.sub(r"^[A-Z][A-Z0-9_]*\s*:(?!:)\s*", "", code)
    if CONDITION.match(code):
        return "control"
    target = ASSIGN_TARGET.match(code) or re.match(r"^\.(\w+)\s*\(", code)
    if target:
        field = re.sub(r"\[[^\]]*\]", "", target.group(1)).split(".")[-1]
        return "control" if name_words(field) & CONTROL_WORDS else "data"
    names = set()
    for name in IDENTIFIER.findall(code):
        names |= name_words(name)
    return "control" if names & CONTROL_WORDS else "data"


def candidates(path):
    text = path.read_text()
    loops = loop_variables(text)
    out = []
    in_block_comment = False
    head = previous = ""
    for number, line in enumerate(text.splitlines(), 1):
        code = line.strip()
        if in_block_comment:
            in_block_comment = "*/" not in code
            continue
        if code.startswith("/*"):
            in_block_comment = "*/" not in code
            continue
        if code.startswith("// ASSERTIONS") or code.startswith("`ifndef SYNTHESIS"):
            break
        body = code.split("//")[0].strip()
        if not body:
            continue

        # A continuation line takes the kind of the statement it belongs to
        if not (CONTINUED.search(previous) or CONTINUING.match(body)):
            head = body
        previous = body
        if (DECLARATION.match(body) or LOOP_HEADER.match(body) or RESET_TEST.match(body)
                or TIE_OFF.match(body)):
            continue
        if re.match(r"^[a-z_]\w*_t\b", body):
            continue
        if not reads_signal(masked(body), loops):
            continue
        operator, new = mutate(code, loops)
        if operator:
            out.append((number, code, classify(head), operator, new))
    return out


def rtl_files(root):
    return sorted(path for path in (root / "rtl").glob("btn_*.sv") if not SKIPPED_FILES.search(path.name))


# DRAW
def seeded_stream(seed, size=1 << 20):
    """A fixed byte stream for shuf --random-source, so a seed gives one draw."""
    handle = tempfile.NamedTemporaryFile(prefix="mutants_seed_", delete=False)
    block = 0
    while block * 32 < size:
        handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
        block += 1
    handle.close()
    return handle.name


def shuf(items, count, seed):
    source = seeded_stream(seed)
    try:
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                                input="".join(item + "\n" for item in items),
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(source)
    return result.stdout.split()


def draw(args):
    table = Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], row["old"]) for row in rows}
    ci_units = set(filter(None, args.ci.split(",")))
    only_units = set(filter(None, args.units.split(",")))
    pools = {"control": [], "data": []}
    found = {}
    for path in rtl_files(ROOT):
        rel = path.relative_to(ROOT).as_posix()
        if only_units and unit_of(rel) not in only_units:
            continue
        for number, code, kind, operator, new in candidates(path):
            if (rel, code) in taken:
                continue
            key = f"{rel}:{number}"
            pools[kind].append(key)
            found[key] = (rel, number, code, kind, operator, new)
    print(f"candidates: {len(pools['control'])} control, {len(pools['data'])} data lines")

    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    control = args.count // 2
    split = (("control", control), ("data", args.count - control))
    if args.kind:
        split = ((args.kind, args.count),)
    for kind, want in split:
        if len(pools[kind]) < want:
            raise SystemExit(f"only {len(pools[kind])} {kind} lines left to draw from")
        for key in shuf(pools[kind], want, f"{args.seed}:{kind}"):
            rel, number, code, kind, operator, new = found[key]
            unit = unit_of(rel)
            rows.append({
                "id": str(next_id), "unit": unit, "file": rel, "line": str(number),
                "kind": kind, "operator": operator, "old": code, "new": new,
                "test": test_of(unit), "ci": "yes" if unit in ci_units else "no", "waiver": "",
            })
            print(f"{next_id:>4} {unit:<6} {rel}:{number} {kind:<7} {operator}")
            next_id += 1
    write_table(table, rows)
    print(f"{args.count} rows added to {table}")
    return 0


def join_ci(args):
    table = Path(args.table)
    rows = read_table(table)
    units = set(args.units)
    changed = 0
    for row in rows:
        if row["unit"] in units and row["ci"] != "yes":
            row["ci"] = "yes"
            changed += 1
    write_table(table, rows)
    print(f"{changed} rows of {', '.join(sorted(units))} now run in CI")
    return 0


def list_candidates(args):
    for path in rtl_files(ROOT):
        rel = path.relative_to(ROOT).as_posix()
        for number, code, kind, operator, new in candidates(path):
            print(f"{rel}:{number} {kind:<7} {operator:<13} {code}  =>  {new}")
    return 0


# COPIES
def copy_tree(destination):
    def ignore(folder, names):
        skipped = {name for name in names if name in ("__pycache__", ".pytest_cache")}
        if Path(folder).resolve() == ROOT:
            skipped |= {name for name in names if name in (".git", "build")}
        return skipped

    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, ignore=ignore, symlinks=True)


def apply_row(tree, row):
    """Write the fault into the copy. A line that moved is found by its text."""
    path = tree / row["file"]
    if not path.exists():
        return None, "file is gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return None, f"old text found on {len(matches)} lines"
        number = matches[0]
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return number, ""


# SUITES
class Job:
    def __init__(self, name, suite, config, names, row=None):
        self.name = name
        self.suite = suite
        self.config = config
        self.names = names
        self.row = row
        self.verdict = None
        self.detail = ""
        self.failed = []
        self.build_time = 0.0
        self.run_time = 0.0
        self.base = None  # baseline job whose objects the build reuses
        self.built = threading.Event()
        self.build_ok = False


def parse_test(text):
    parts = text.split(":")
    if len(parts) == 2 and parts[0] in PROOFS:
        return parts[0], parts[1], []
    if len(parts) != 3 or parts[0] not in SUITES or not parts[1] or not parts[2]:
        return None
    if parts[0] == "stat" and (parts[2] != "all" or not set(stat_builds(parts[1])) <= {"trx", "rx2"}):
        return None
    return parts[0], parts[1], sorted(set(parts[2].split("+")))


def clean_env():
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "CORE_BUILD", "TOPTB_BUILD"):
        env.pop(name, None)
    env.setdefault("TMPDIR", "/tmp")
    return env


def run_logged(command, cwd, log, limit, stop):
    """Run in its own process group, so a time-out ends every child."""
    with log.open("a") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        proc = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                env=clean_env(), start_new_session=True)
        deadline = time.time() + limit
        while proc.poll() is None:
            if time.time() > deadline or stop.is_set():
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                return None
            time.sleep(0.5)
        return proc.returncode


def verilator_command(job, args):
    jobs = args.build_jobs
    command = (f"{args.verilator} --build-jobs {jobs} --verilate-jobs {jobs}"
               f" --output-groups 0")
    base = job.base
    if base is None or args.full_builds or not base.build_ok:
        return f"VERILATOR={command}"
    out = Path(args.build) / job.name
    return (f"VERILATOR={args.python} {Path(__file__).resolve()} verilate --out {out}"
            f" --base {Path(args.build) / base.name} -- {command}")


def core_split(config):
    match = re.fullmatch(r"z(\d+)_s(\d+)", config)
    return match.groups() if match else (None, None)


def stat_builds(config):
    return config.split("_")


def build_job(job, tree, out, args, stop):
    log = out / "build.log"
    verilator = verilator_command(job, args)
    if job.suite == "core":
        z, slots = core_split(job.config)
        command = ["make", "-f", "dv/core/core.mk", "core-build", f"CORE_ZS={z}",
                   f"CORE_SLOTS={slots}", f"CORE_BUILD={out / 'coretb'}", verilator]
        vectors = out / "coretb" / "vec"
        vectors.parent.mkdir(parents=True, exist_ok=True)
        if not vectors.exists():
            vectors.symlink_to(Path(args.build).resolve() / "vectors" / "vec")
    elif job.suite == "stat":
        binaries = [str(out / "stat" / build / "obj" / "btn_stat_tb")
                    for build in stat_builds(job.config)]
        command = ["make", "-f", "dv/stat/stat.mk"] + binaries + [
            f"STAT_BUILD={out / 'stat'}", f"STAT_JOBS={args.build_jobs}", verilator]
    else:
        binary = out / "toptb" / job.config / "obj" / "btn_top_tb"
        command = ["make", "-f", "dv/top/top.mk", str(binary), f"TOPTB_BUILD={out / 'toptb'}",
                   f"TOPTB_JOBS={args.build_jobs}", verilator]
    return run_logged(command, tree, log, args.build_timeout, stop)


def test_job(job, tree, out, args, stop):
    log = out / "test.log"
    if job.suite == "core":
        z, slots = core_split(job.config)
        command = ["make", "-f", "dv/core/core.mk", "core-test", f"CORE_ZS={z}",
                   f"CORE_SLOTS={slots}", f"CORE_BUILD={out / 'coretb'}",
                   verilator_command(job, args)]
        if "all" not in job.names:
            command.append("CORE_SETS=" + " ".join(job.names))
        code = run_logged(command, tree, log, args.run_timeout, stop)
        if code is None:
            return None
        failed = []
        for set_log in sorted((out / "coretb" / job.config).glob("*.log")):
            if set_log.name == "build.log":
                continue
            text = set_log.read_text(errors="replace")
            if not (re.search(r"^RESULT PASS", text, re.M) and re.search(r"^exit 0$", text, re.M)):
                failed.append(set_log.stem)
        if code != 0 and not failed:
            failed.append("core-test")
        return failed

    # The statistics runner takes its own seed list and names each run build_seedN
    if job.suite == "stat":
        command = [args.python, "dv/stat/stat_test.py", "--build-dir", str(out / "stat" / "runs")]
        for build in stat_builds(job.config):
            command += ["--sim", f"{build}={out / 'stat' / build / 'obj' / 'btn_stat_tb'}"]
        code = run_logged(command, tree, log, args.run_timeout, stop)
        if code is None:
            return None
        text = log.read_text(errors="replace")
        failed = re.findall(r"^FAIL (\S+)", text, re.M)
        summary = re.search(r"^stat: (\d+) passed, (\d+) failed", text, re.M)
        if (code != 0 or not summary or summary.group(1) == "0") and not failed:
            failed.append("stat_test")
        return failed

    command = [args.python, "top_tests.py", "--build-dir", str(out / "toptb"), "--run",
               job.config] + job.names
    code = run_logged(command, tree / "dv" / "top", log, args.run_timeout, stop)
    if code is None:
        return None
    text = log.read_text(errors="replace")
    failed = [name for name in job.names
              if not re.search(rf"^PASS {re.escape(job.config)} {re.escape(name)} ", text, re.M)]
    if code != 0 and not failed:
        failed.append("top_tests")
    return failed


def build_files(tree):
    """Every RTL file of both builds in read order, without the thin tops."""
    names = []
    for listing in ("btn_trx.f", "btn_rx2.f"):
        for name in (tree / "rtl" / listing).read_text().split():
            if name not in names and not re.fullmatch(r"btn_(trx|rx2)\.sv", name):
                names.append(name)
    return [tree / "rtl" / name for name in names]


def netlist_blocks(path):
    """The gold and gate modules of an eqy partition as multisets of blocks.

    A block is one wire, connection or cell with its attributes, and a cell's
    own name is left out, because nothing in RTLIL refers to it. Two modules
    with the same multiset are the same netlist.
    """
    modules = {}
    current = None
    pending = []
    block = None
    for raw in path.read_text().splitlines():
        line = raw.strip()
        match = re.match(r"module \\(gold|gate)\.", line)
        if match:
            current = match.group(1)
            modules[current] = collections.Counter()
            continue
        if current is None:
            continue
        if block is not None:
            block.append(line)
            if line == "end":
                modules[current][tuple(block)] += 1
                block = None
            continue
        if line == "end":
            current = None
        elif line.startswith("attribute "):
            pending.append(line)
        elif line.startswith(("cell ", "process ", "memory ")):
            if line.startswith("cell "):
                line = " ".join(line.split()[:2])
            block = pending + [line]
            pending = []
        else:
            modules[current][tuple(pending + [line])] += 1
            pending = []
    return modules


def partition_names(work):
    """The partitions of an eqy work folder, from the second word of each line."""
    listing = work / "partition.list"
    if not listing.exists():
        return None
    return [line.split()[1] for line in listing.read_text().splitlines() if line.strip()]


def eqy_job(job, gold, gate, out, args, stop):
    """Prove the mutated module equal to the original at the row's parameters.

    Registers are matched by name, so the proof holds for the given
    parameters only. Returns 0 when every partition that differs is proved,
    1 when one is not, or None on a time-out.
    """
    source = (gate / job.row["file"]).read_text()
    module = re.search(r"^module\s+(\w+)", source, re.M).group(1)
    params = []
    for item in filter(None, job.config.split(",")):
        name, _, value = item.partition("=")
        if re.search(rf"\bparameter\s+\w+\s+{name}\b", source):
            params.append(f"-G{name}={value}")

    # Every module below the mutated one is the same text in both trees, so
    # it is kept as a black box. eqy then proves the pins of each box equal
    # instead of its contents.
    def read(tree):
        files = " ".join(str(path) for path in build_files(tree))
        return (f"read_slang -D SYNTHESIS {files} --top {module} {' '.join(params)} --keep-hierarchy\n"
                f"hierarchy -top {module}\nblackbox =* ={module} %d\n"
                f"prep -top {module}\nmemory_map\nopt_clean\n")

    # Only the sby strategy proves. The sat strategy passed a register whose
    # reset value was changed (rows 1 and 6, which the tests kill).
    def config(name, changed):
        rules = "".join(f"pin {part}\napply {part}\n" for part in changed) or "noapply *\n"
        text = ("[gold]\n" + read(gold) + "\n[gate]\n" + read(gate) + "\n[collect *]\njoin *\n"
                + f"\n[strategy sby]\nuse sby\ndepth {args.eqy_depth}\nengine smtbmc bitwuzla\n{rules}"
                + "\n[strategy same]\nuse dummy\n")
        path = out / f"{name}.eqy"
        path.write_text(text)
        return str(path)

    # First pass: partition only. A partition whose gold and gate netlists
    # are the same is equal by construction and gets the dummy strategy, and
    # every other partition goes to sby. Proving the same ones cost up to a
    # minute each (a slot's row table) and pushed row 25 past its time limit.
    deadline = time.time() + args.run_timeout
    setup = out / "eqy_setup"
    command = ["eqy", "-f", "-m", "-d", str(setup), config("setup", [])]
    code = run_logged(command, out, out / "test.log", args.run_timeout, stop)
    if code != 0:
        return code
    names = partition_names(setup)
    if names is None:
        return 1
    changed = []
    for name in names:
        halves = netlist_blocks(setup / "partitions" / f"{name}.il")
        if set(halves) != {"gold", "gate"} or halves["gold"] != halves["gate"]:
            changed.append(name)

    work = out / "eqy"
    command = ["eqy", "-f", "-j", str(args.build_jobs), "-d", str(work), config("mutant", changed)]
    limit = deadline - time.time()
    code = run_logged(command, out, out / "test.log", limit, stop) if limit > 0 else None
    if code is None:
        return None
    if partition_names(work) != names:
        note = "the two passes made different partitions"
        code = 1
    else:
        status = [work / "strategies" / name / "sby" / "status" for name in changed]
        proved = [path for path in status if path.exists() and path.read_text().split()[:1] == ["PASS"]]
        note = (f"{len(names)} partitions, {len(names) - len(changed)} the same netlist in both,"
                f" {len(proved)} of {len(changed)} that differ proved by sby")
        code = 0 if len(proved) == len(changed) else 1
    with (out / "test.log").open("a") as handle:
        handle.write(f"eqy: {note}\n")
    return code


def miter_job(job, gold, gate, out, args, stop):
    """Prove the mutated module equal to the original from a shared reset state.

    The config holds one parameter set, or several joined by ";", and every
    set must pass. Returns 0 on a pass, or None on a time-out.
    """
    source = (gate / job.row["file"]).read_text()
    module = re.search(r"^module\s+(\w+)", source, re.M).group(1)
    helpers = HELPERS / f"{job.row['id']}.txt"
    deadline = time.time() + args.run_timeout
    for index, config in enumerate(job.config.split(";")):
        command = [args.python, str(Path(__file__).resolve().parent / "miter.py"), "--gold", str(gold),
                   "--gate", str(gate), "--module", module, "--depth", str(args.miter_depth),
                   "--out", str(out / f"miter{index}")]
        for item in filter(None, config.split(",")):
            command += ["--param", item]
        if helpers.exists():
            command += ["--helpers", str(helpers)]
        limit = deadline - time.time()
        code = run_logged(command, out, out / "test.log", limit, stop) if limit > 0 else None
        if code != 0:
            return code
    return 0


def tidy(out):
    """Drop the simulator objects, keeping sources, logs and results."""
    folders = list(out.glob("coretb/*/")) + list(out.glob("toptb/*/obj")) + list(out.glob("stat/*/obj"))
    for folder in folders:
        if folder.is_symlink() or folder.name == "vec":
            continue
        if folder.name == "obj":
            shutil.rmtree(folder, ignore_errors=True)
            continue
        for item in folder.iterdir():
            if item.suffix != ".log":
                if item.is_dir():
                    shutil.rmtree(item, ignore_errors=True)
                else:
                    item.unlink()


def do_job(job, args, stop):
    try:
        return checked_job(job, args, stop)
    finally:
        job.built.set()


def checked_job(job, args, stop):
    out = Path(args.build) / job.name
    tree = out / "tree"
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)
    copy_tree(tree)

    if job.row is not None:
        number, why = apply_row(tree, job.row)
        if number is None:
            job.verdict, job.detail = "gone", why
            return job
        if str(number) != job.row["line"]:
            job.detail = f"found on line {number}"

    if job.suite in PROOFS:
        gold = out / "gold"
        copy_tree(gold)
        start = time.time()
        prove = eqy_job if job.suite == "eqy" else miter_job
        code = prove(job, gold, tree, out, args, stop)
        job.run_time = time.time() - start
        if code is None:
            job.verdict, job.detail = "timeout", f"proof over {args.run_timeout} s"
        elif code == 0:
            job.verdict, job.detail = "equivalent", f"{job.suite} at {job.config}"
        else:
            job.verdict, job.detail = "unproved", f"{job.suite} at {job.config}, see {out / 'test.log'}"
        return job

    if job.base is not None:
        job.base.built.wait()
    start = time.time()
    code = build_job(job, tree, out, args, stop)
    job.build_time = time.time() - start
    job.build_ok = code == 0
    job.built.set()
    if code is None:
        job.verdict, job.detail = "timeout", f"build over {args.build_timeout} s"
        return job
    if code != 0:
        job.verdict, job.detail = "nobuild", f"see {out / 'build.log'}"
        return job

    start = time.time()
    failed = test_job(job, tree, out, args, stop)
    job.run_time = time.time() - start

    # Baseline objects stay until every row of their configuration is built
    if not args.keep and job.row is not None:
        tidy(out)
    if failed is None:
        job.verdict, job.detail = "timeout", f"run over {args.run_timeout} s"
    elif failed:
        job.verdict, job.failed = "killed", failed
        job.detail = "failed: " + " ".join(failed)
    else:
        job.verdict = "survived"
    return job


# OBJECT REUSE
# A row's simulator is verilated in full, but only the C++ files that differ
# from its baseline's are compiled again. Files are compared with each copy's
# own folder name swapped for the baseline's. Verilator writes absolute source
# paths into its messages, so a message from a reused object names the
# baseline's copy of that file.
GENERATED = {".cpp", ".h", ".mk"}
COMPILED = {".o", ".d", ".gch"}


def option_value(command, names):
    for index, word in enumerate(command[:-1]):
        if word in names:
            return command[index + 1]
    return None


def reuse_objects(obj, base_obj, out, base):
    """Back-date the generated files that match the baseline and take its objects."""
    own, other = f"{out}/".encode(), f"{base}/".encode()
    kept = compiled = 0
    for path in obj.iterdir():
        original = base_obj / path.name
        if path.suffix not in GENERATED or not original.is_file():
            continue
        if path.read_bytes().replace(own, other) == original.read_bytes():
            stamp = original.stat()
            os.utime(path, ns=(stamp.st_atime_ns, stamp.st_mtime_ns))
            kept += 1
    for path in base_obj.iterdir():
        if path.suffix in COMPILED and not (obj / path.name).exists():
            shutil.copy2(path, obj / path.name)
            compiled += 1
    return kept, compiled


def verilate(args):
    command = args.tool[1:] if args.tool[:1] == ["--"] else list(args.tool)
    if not command or "--binary" not in command:
        return subprocess.call(command)

    # --binary is --main --exe --build --timing, and the build is run below
    index = command.index("--binary")
    command[index:index + 1] = ["--main", "--exe", "--timing"]
    code = subprocess.call(command)
    if code != 0:
        return code

    obj = Path(option_value(command, ("--Mdir", "-Mdir")) or "obj_dir").resolve()
    listings = sorted(obj.glob("*_classes.mk"))
    if len(listings) != 1:
        print(f"verilate: expected one class listing in {obj}, found {len(listings)}")
        return 1
    prefix = listings[0].name[:-len("_classes.mk")]
    out, base = Path(args.out).resolve(), Path(args.base).resolve()
    base_obj = base / obj.relative_to(out)
    if (base_obj / f"{prefix}.mk").is_file():
        kept, compiled = reuse_objects(obj, base_obj, out, base)
        print(f"verilate: {kept} generated files match {base_obj}, {compiled} objects taken")
    else:
        print(f"verilate: no baseline objects in {base_obj}, building in full")

    jobs = option_value(command, ("--build-jobs",)) or option_value(command, ("-j",)) or "1"
    flags = [command[index + 1] for index, word in enumerate(command[:-1]) if word == "-MAKEFLAGS"]
    make = ["make", "-C", str(obj), "-f", f"{prefix}.mk", "-j", str(int(jobs) or os.cpu_count())]
    sys.stdout.flush()
    return subprocess.call(make + flags)


def make_vectors(configs, args):
    """Generate the core vectors once, for every core job to share."""
    zs = sorted({core_split(config)[0] for suite, config in configs if suite == "core"})
    if not zs:
        return True
    tree = Path(args.build) / "vectors" / "tree"
    copy_tree(tree)
    log = Path(args.build) / "vectors" / "vectors.log"
    log.unlink(missing_ok=True)
    command = ["make", "-f", "dv/core/core.mk", "core-vectors", "CORE_ZS=" + " ".join(zs),
               f"CORE_BUILD={Path(args.build).resolve() / 'vectors'}"]
    code = run_logged(command, tree, log, args.build_timeout, threading.Event())
    if code != 0:
        print(f"core vectors failed, see {log}")
        return False
    return True


# RUN
def report_line(job):
    row = job.row
    where = f"{row['file']}:{row['line']}"
    times = f"build {job.build_time:.0f} s, run {job.run_time:.0f} s"
    waived = job.verdict in ("survived", "unproved") and row["waiver"].strip()
    verdict = job.verdict + (" (waived)" if waived else "")
    detail = f", {job.detail}" if job.detail else ""
    return (f"{row['id']:>4} {row['unit']:<6} {where:<28} {row['kind']:<7} {row['operator']:<13}"
            f" {verdict:<17} {row['test']} ({times}{detail})")


def run(args):
    table = Path(args.table)
    rows = read_table(table)
    if not rows:
        print(f"mutants: FAIL, no rows in {table}")
        return 1
    waived = [row["id"] for row in rows if row["waiver"].strip()]
    problems = []
    if len(waived) > MAX_WAIVERS:
        problems.append(f"{len(waived)} waived rows, at most {MAX_WAIVERS} allowed")
    if args.only:
        rows = [row for row in rows if row["id"] in set(args.only)]
    elif not args.all:
        rows = [row for row in rows if row["ci"] == "yes"]
    if not rows:
        for problem in problems:
            print(f"  {problem}")
        print(f"mutants: {'FAIL' if problems else 'PASS'}, no rows selected")
        return 1 if problems else 0

    Path(args.build).mkdir(parents=True, exist_ok=True)
    jobs = []
    bases = {}
    for row in rows:
        test = parse_test(row["test"])
        if test is None:
            job = Job(f"m{row['id']}", None, None, [], row)
            job.verdict, job.detail = "badtest", f"cannot read test '{row['test']}'"
            jobs.append(job)
            continue
        suite, config, names = test
        if suite not in PROOFS:
            bases.setdefault((suite, config), set()).update(names)
        jobs.append(Job(f"m{row['id']}", suite, config, names, row))
    baselines = [Job(f"base_{suite}_{config}", suite, config, sorted(names))
                 for (suite, config), names in sorted(bases.items())]
    for job in jobs:
        job.base = next((base for base in baselines
                         if (base.suite, base.config) == (job.suite, job.config)), None)

    # A row holds its worker while it waits for its baseline. The top-level
    # baselines take longest and go first, then the others by their row count.
    # The proofs wait for no baseline and queue next, then the rows in the
    # opposite order, so those of the quick baselines run while the top-level
    # ones still build.
    users = {base.name: sum(job.base is base for job in jobs) for base in baselines}
    first = sorted(baselines, key=lambda base: (base.suite != "top", -users[base.name]))
    order = {base.name: index for index, base in enumerate(first)}
    queued = sorted((job for job in jobs if job.verdict is None),
                    key=lambda job: -order[job.base.name] if job.base else -len(first))

    start = time.time()
    if not make_vectors(bases, args):
        problems.append("core vectors could not be generated")
        runnable = []
    else:
        runnable = first + queued
    stop = threading.Event()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(do_job, job, args, stop) for job in runnable]
        try:
            for future in as_completed(futures):
                job = future.result()
                verdict = job.verdict
                if job.row is None:
                    verdict = {"survived": "passed", "killed": "failed"}.get(verdict, verdict)
                print(f"  done {job.name}: {verdict} ({job.build_time:.0f} + {job.run_time:.0f} s)",
                      flush=True)
        except KeyboardInterrupt:
            stop.set()
            raise
    if not args.keep:
        for base in baselines:
            tidy(Path(args.build) / base.name)

    # VERDICTS
    # A kill counts only where the same test passes on the unchanged tree.
    base_failed = {}
    for base in baselines:
        if base.verdict == "survived":
            state = "passed"
            base_failed[(base.suite, base.config)] = set()
        elif base.verdict == "killed":
            state = base.detail
            base_failed[(base.suite, base.config)] = set(base.failed)
        else:
            state = f"{base.verdict} {base.detail}".strip()
            base_failed[(base.suite, base.config)] = None
        print(f"baseline {base.suite}:{base.config}:{'+'.join(base.names)} {state}"
              f" (build {base.build_time:.0f} s, run {base.run_time:.0f} s)")
    for job in jobs:
        if job.suite is None or job.suite in PROOFS or job.verdict in ("gone", "nobuild", "timeout"):
            continue
        broken = base_failed.get((job.suite, job.config))
        if broken is None:
            job.verdict, job.detail = "baseline", "test does not run on the unchanged tree"
        elif "all" in job.names and broken or broken & set(job.names):
            job.verdict, job.detail = "baseline", "test fails on the unchanged tree: " + " ".join(sorted(broken))

    counts = {}
    for job in sorted(jobs, key=lambda job: int(job.row["id"])):
        print(report_line(job))
        key = job.verdict
        if key in ("survived", "unproved") and job.row["waiver"].strip():
            key = "waived"
        counts[key] = counts.get(key, 0) + 1
    write_results(Path(args.build) / "results.csv", jobs)

    not_run = sum(counts.get(key, 0) for key in ("gone", "nobuild", "timeout", "baseline", "badtest"))
    reasons = ", ".join(f"{counts[key]} {key}" for key in ("gone", "nobuild", "timeout", "baseline", "badtest")
                        if counts.get(key))
    for key, text in (("gone", "its line is gone"), ("nobuild", "it does not build")):
        if counts.get(key):
            problems.append(f"{counts[key]} rows must leave the table because {text}")
    if counts.get("survived"):
        problems.append(f"{counts['survived']} survivors need a new test or an equivalence proof")
    if counts.get("unproved"):
        problems.append(f"{counts['unproved']} equivalence proofs failed")
    if counts.get("timeout") or counts.get("baseline") or counts.get("badtest"):
        problems.append("some rows could not be run")
    survived = counts.get("survived", 0) + counts.get("unproved", 0) + counts.get("waived", 0)
    summary = (f"{counts.get('killed', 0)} killed, {counts.get('equivalent', 0)} equivalent, "
               f"{survived} survived"
               f" ({counts.get('waived', 0)} waived), {not_run} not run"
               + (f" ({reasons})" if reasons else "")
               + f", {len(jobs)} rows in {time.time() - start:.0f} s")
    for problem in problems:
        print(f"  {problem}")
    print(f"mutants: {'FAIL' if problems else 'PASS'}, {summary}")
    return 1 if problems else 0


def write_results(path, jobs):
    with path.open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "verdict", "build_s", "run_s", "detail"])
        for job in sorted(jobs, key=lambda job: int(job.row["id"])):
            writer.writerow([job.row["id"], job.verdict, f"{job.build_time:.1f}",
                             f"{job.run_time:.1f}", job.detail])


def main():
    parser = argparse.ArgumentParser(description="Deliberate one-line RTL faults, run on copies.")
    common = argparse.ArgumentParser(add_help=False)
    common.add_argument("--table", default=str(TABLE))
    sub = parser.add_subparsers(dest="command", required=True)

    p_draw = sub.add_parser("draw", parents=[common], help="draw new rows with shuf and append them")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", required=True)
    p_draw.add_argument("--ci", default="", help="units whose own tests pass, comma separated")
    p_draw.add_argument("--units", default="",
                        help="draw only from these units, comma separated (units added later)")
    p_draw.add_argument("--kind", choices=("control", "data"),
                        help="draw only this kind, to replace a row of that kind")

    p_join = sub.add_parser("join", parents=[common], help="put a unit's rows into CI")
    p_join.add_argument("units", nargs="+")

    sub.add_parser("lines", parents=[common], help="list every line that a draw can pick")

    p_run = sub.add_parser("run", parents=[common], help="run rows, each on its own copy")
    p_run.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    p_run.add_argument("--jobs", type=int, default=4)
    p_run.add_argument("--build-jobs", type=int, default=2)
    p_run.add_argument("--build-timeout", type=int, default=1800)
    p_run.add_argument("--run-timeout", type=int, default=600)
    p_run.add_argument("--eqy-depth", type=int, default=2)
    p_run.add_argument("--miter-depth", type=int, default=4)
    p_run.add_argument("--verilator", default="verilator")
    p_run.add_argument("--python", default=sys.executable)
    p_run.add_argument("--all", action="store_true", help="rows outside CI too")
    p_run.add_argument("--only", nargs="+", metavar="ID")
    p_run.add_argument("--keep", action="store_true", help="keep simulator objects")
    p_run.add_argument("--full-builds", action="store_true",
                       help="compile every row's simulator in full instead of reusing baseline objects")

    p_verilate = sub.add_parser("verilate", help="stand-in for verilator --binary in a row's build")
    p_verilate.add_argument("--out", required=True, help="the row's folder")
    p_verilate.add_argument("--base", required=True, help="the baseline's folder")
    p_verilate.add_argument("tool", nargs=argparse.REMAINDER, help="the verilator command")
    args = parser.parse_args()

    if args.command == "draw":
        return draw(args)
    if args.command == "join":
        return join_ci(args)
    if args.command == "lines":
        return list_candidates(args)
    if args.command == "verilate":
        return verilate(args)
    args.build = str(Path(args.build).resolve())
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
