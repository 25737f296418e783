#!/usr/bin/env python3
import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
PROOFS = ROOT / "dv" / "mutants" / "proofs"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "ci", "waiver"]
NOTE = ("# Deliberate test bugs. Each row is one RTL fault that mutate.py applies to a copy "
        "of the tree, never to the design itself.")
MAX_WAIVERS = 2

# CANDIDATE LINES
SKIPPED_FILES = re.compile(r"btn_(\w+_)?pkg\.sv$|btn_ram_\w+\.sv$|btn_(trx|rx2)\.sv$")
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
SKIPPED_LINE = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|typedef|"
    r"import|module|endmodule|function|endfunction|task|endtask|genvar|struct|enum|"
    r"package|endpackage|`)\b|^for\s*\(|^(end\s+)?(else\s+)?if\s*\(\s*!\s*i_rst_n\s*\)"
    r"|^assign\s+[^=]+=\s*(\d*'[bdh][0-9a-fA-F_]+|'[01]|\d+)\s*;$|^[a-z_]\w*_t\b")
CONTINUED = re.compile(r"(&&|\|\||[-+*&|^?(=:~!])$")
CONTINUING = re.compile(r"^(&&|\|\||[-+*&|^?:)])")
ASSIGN_TARGET = re.compile(
    r"^(?:assign\s+)?([A-Za-z_][\w.]*(?:\[[^\]]*\])*(?:\.[\w]+(?:\[[^\]]*\])*)*)\s*(?:<=|=)(?!=)")
IDENTIFIER = re.compile(r"(?<![\w$'`.])[A-Za-z_]\w*")
KEYWORDS = {
    "assign", "if", "else", "begin", "end", "case", "endcase", "unique", "unique0",
    "priority", "default", "for", "always_ff", "always_comb", "always_latch", "posedge",
    "negedge", "or", "and", "not", "return", "automatic", "inside", "int", "logic",
}

# QUICK TESTS
# suite:config:names, with names joined by +
UNIT_TESTS = {
    "core": "core:z16_s4:all",
    "cnu": "core:z16_s4:all",
    "stat": "stat:trx_rx2:all",
    "csr": "top:trx_z16_c2:regs",
    "ctab": "top:trx_z16_c2:regs",
    "ing": "top:trx_z16_c2:len_err",
    "enc": "top:trx_z16_c2:enc_rates+enc_bp",
    "gov": "top:trx_z16_c2:gov_overload+gov_hyst",
}

# Vector folders of the suites that read them, made once before the builds
VECTORS = {"core": ("vectors", "coretb"), "enc": ("enc_vectors", "enctb")}


def unit_of(path):
    return Path(path).stem[len("btn_"):].split("_")[0]


def read_table(path):
    with path.open(newline="") as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def write_table(path, rows):
    with path.open("w", newline="") as handle:
        handle.write(NOTE + "\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def group_at(code, index):
    """The innermost bracketed group around a position, or the whole line."""
    ends = []
    for step, opening, closing in ((-1, "([{", ")]}"), (1, ")]}", "([{")):
        depth, position = 0, index + min(step, 0)
        while 0 <= position < len(code) and not (code[position] in opening and depth == 0):
            depth += (code[position] in closing) - (code[position] in opening)
            position += step
        ends.append(position)
    return code[ends[0] + 1:ends[1]]


def reads_signal(code, loops):
    return any(name not in KEYWORDS and name not in loops and not name[0].isupper()
               for name in IDENTIFIER.findall(code))


def mutate(code, loops):
    """The first operator match outside a range select that reads a signal."""
    body, sep, comment = code.partition("//")
    visible = body
    while (select := re.search(r"\[[^\[\]]*:[^\[\]]*\]", visible)):
        visible = visible[:select.start()] + " " * len(select.group()) + visible[select.end():]
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, visible):
            if reads_signal(group_at(visible, match.start()), loops):
                new = body[:match.start()] + replacement + body[match.end():]
                return name, (new.rstrip() + ("  " + sep + comment if sep else "")).strip()
    return None, None


def name_words(name):
    return set(re.split(r"[_.\[\]]+", name.lower()))


def classify(code):
    code = re.sub(r"^[A-Z][A-Z0-9_]*\s*:(?!:)\s*", "", code)
    if CONDITION.match(code):
        return "control"
    target = ASSIGN_TARGET.match(code) or re.match(r"^\.(\w+)\s*\(", code)
    if target:
        words = name_words(re.sub(r"\[[^\]]*\]", "", target.group(1)).split(".")[-1])
    else:
        words = set().union(*(name_words(name) for name in IDENTIFIER.findall(code)))
    return "control" if words & CONTROL_WORDS else "data"


def candidates(path):
    """(line, text, kind, operator, new) for every line a draw can pick."""
    text = path.read_text()
    loops = set(re.findall(r"\bfor\s*\(\s*(?:int|genvar|integer)?\s*(\w+)\s*=", text))
    loops |= set(re.findall(r"\bgenvar\s+(\w+)", text))
    out = []
    in_comment = False
    head = previous = ""
    for number, line in enumerate(text.splitlines(), 1):
        code = line.strip()
        if in_comment or code.startswith("/*"):
            in_comment = "*/" not in code
            continue
        if code.startswith(("// ASSERTIONS", "`ifndef SYNTHESIS")):
            break
        body = code.split("//")[0].strip()
        if not body:
            continue

        # A continuation line takes the kind of its statement
        if not (CONTINUED.search(previous) or CONTINUING.match(body)):
            head = body
        previous = body
        if SKIPPED_LINE.match(body):
            continue
        operator, new = mutate(code, loops)
        if operator:
            out.append((number, code, classify(head), operator, new))
    return out


def rtl_files():
    return sorted(path for path in (ROOT / "rtl").glob("btn_*.sv") if not SKIPPED_FILES.search(path.name))


# DRAW
def shuf(items, count, seed):
    """shuf -n with a byte stream made from the seed, so a seed gives one draw."""
    with tempfile.NamedTemporaryFile(prefix="mutants_seed_") as source:
        source.write(b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest()
                              for block in range(1 << 15)))
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="".join(item + "\n" for item in items),
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in rows}
    units = set(filter(None, args.units.split(",")))
    files = set().union(*(ROOT.glob(pattern) for pattern in args.files.split(",") if pattern))
    pools = {"control": [], "data": []}
    found = {}
    for path in rtl_files():
        rel = path.relative_to(ROOT).as_posix()
        if units and unit_of(rel) not in units or files and path not in files:
            continue
        for number, code, kind, operator, new in candidates(path):
            if (rel, code) not in taken:
                pools[kind].append(f"{rel}:{number}")
                found[f"{rel}:{number}"] = (rel, number, code, operator, new)
    print(f"candidates: {len(pools['control'])} control, {len(pools['data'])} data lines")

    next_id = 1 + max(int(row["id"]) for row in rows)
    split = [("control", args.count // 2), ("data", args.count - args.count // 2)]
    for kind, want in [(args.kind, args.count)] if args.kind else split:
        if len(pools[kind]) < want:
            raise SystemExit(f"only {len(pools[kind])} {kind} lines left to draw from")
        for key in shuf(pools[kind], want, f"{args.seed}:{kind}"):
            rel, number, code, operator, new = found[key]
            unit = unit_of(rel)
            rows.append({"id": str(next_id), "unit": unit, "file": rel, "line": str(number),
                         "kind": kind, "operator": operator, "old": code, "new": new,
                         "test": UNIT_TESTS.get(unit, "top:trx_z16_c2:rates"), "ci": "no",
                         "waiver": ""})
            print(f"{next_id:>4} {rel}:{number} {kind:<7} {operator}")
            next_id += 1
    write_table(args.table, rows)
    return 0


def list_lines(args):
    for path in rtl_files():
        for number, code, kind, operator, new in candidates(path):
            print(f"{path.relative_to(ROOT)}:{number} {kind:<7} {operator:<13} {code}  =>  {new}")
    return 0


# APPLY
def copy_tree(destination):
    def ignore(folder, names):
        top = Path(folder).resolve() == ROOT
        return {name for name in names if name == "__pycache__" or top and name in (".git", "build")}

    shutil.rmtree(destination, ignore_errors=True)
    shutil.copytree(ROOT, destination, ignore=ignore, symlinks=True)


def apply_row(tree, row):
    """Write the fault into the copy. A line that moved is found by its text."""
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.exists() else []
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return None
        number = matches[0]
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"] + "\n"
    path.write_text("".join(lines))
    return number


# RUN
def call(command, cwd, log, limit, cache=None):
    """Exit status, or None past the wall-clock limit."""
    env = {key: value for key, value in os.environ.items() if not key.startswith("MAKE")}
    env.setdefault("TMPDIR", "/tmp")

    # Verilator's makefile compiles through ccache when OBJCACHE names it, so a
    # row compiles only the C++ files that its fault changed. A cache that make
    # already names is shared, because it holds the runtime library.
    if cache and shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_DIR=os.environ.get("CCACHE_DIR", str(cache)),
                   CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")
    with log.open("a") as handle:
        handle.write("$ " + " ".join(map(str, command)) + "\n")
        handle.flush()
        proc = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                env=env, start_new_session=True)
        try:
            return proc.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, 9)
            proc.wait()
            return None


def commands(suite, config, names, out, args):
    """The build command, the test command and the test's folder in the tree."""
    python = sys.executable
    if suite == "core":
        z, slots = re.fullmatch(r"z(\d+)_s(\d+)", config).groups()
        make = ["make", "-f", "dv/core/core.mk", f"CORE_ZS={z}", f"CORE_SLOTS={slots}",
                f"CORE_BUILD={out / 'coretb'}", f"CORE_JOBS={args.build_jobs}"]
        sets = [] if names == ["all"] else ["CORE_SETS=" + " ".join(names)]
        return make + ["core-build"], make + sets + ["core-test"], "."
    if suite == "enc":
        make = ["make", "-f", "dv/enc/enc.mk", f"ENC_ZS={config[1:]}", f"ENC_BUILD={out / 'enctb'}",
                f"ENC_JOBS={args.build_jobs}", "ENC_DUPLEX="]
        sets = [] if names == ["all"] else ["ENC_SETS=" + " ".join(names)]
        return make + ["enc-build"], make + sets + ["enc-test"], "."
    if suite in ("stat", "csr"):
        sims = {build: out / "stat" / build / "obj" / f"btn_{suite}_tb" for build in config.split("_")}
        build = ["make", "-f", "dv/stat/stat.mk", f"STAT_BUILD={out / 'stat'}",
                 f"STAT_JOBS={args.build_jobs}"] + list(map(str, sims.values()))
        test = [python, f"dv/stat/{suite}_test.py", "--build-dir", str(out / "stat" / "runs")]
        return build, test + [f"--sim={b}={sim}" for b, sim in sims.items()], "."
    if suite == "disp":
        make = ["make", "-f", "dv/disp/disp.mk", f"DISP_BUILD={out / 'disptb'}",
                f"DISP_JOBS={args.build_jobs}", f"DISP_RUNS={config}"]
        return make + [str(out / "disptb" / config / "obj" / "btn_disp_tb")], make + ["disp-test"], "."
    build = ["make", "-f", "dv/top/top.mk", f"TOPTB_BUILD={out / 'toptb'}",
             f"TOPTB_JOBS={args.build_jobs}", str(out / "toptb" / config / "obj" / "btn_top_tb")]
    test = [python, "top_tests.py", "--build-dir", str(out / "toptb"), "--run", config] + names
    return build, test, "dv/top"


def run_test(name, test, row, args):
    """Apply the row (none for a baseline) to a copy, build and run its test."""
    out = args.build / name
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    log = out / "run.log"
    suite, config, *rest = test.split(":")
    tree = out / ("gate" if suite == "eqy" else "tree")
    copy_tree(tree)
    if row and apply_row(tree, row) is None:
        return "gone"

    # Equivalent only on eqy's own PASS
    if suite == "eqy":
        copy_tree(out / "gold")
        proof = PROOFS / f"{config}.eqy"
        code = call(["eqy", "-f", "-j", str(args.proof_jobs), "-d", "eqy", str(proof)], out, log,
                    args.proof_timeout)
        summary = out / "eqy" / "logfile.txt"
        passed = code == 0 and summary.exists() and "DONE (PASS, rc=0)" in summary.read_text()
        return "timeout" if code is None else "equivalent" if passed else "unproved"

    if suite in VECTORS:
        vectors = out / VECTORS[suite][1] / "vec"
        vectors.parent.mkdir(parents=True)
        vectors.symlink_to(args.build / VECTORS[suite][0] / "vec")
    build, check, folder = commands(suite, config, rest[0].split("+"), out, args)

    # One C++ file per module, so that a fault leaves most files unchanged
    build.append("VERILATOR=verilator --output-groups 0")
    code = call(build, tree, log, args.build_timeout, args.build / "ccache")
    if code is None or code != 0:
        return "timeout" if code is None else "nobuild"
    code = call(check, tree / folder, log, args.run_timeout)
    if not args.keep:
        for objects in out.glob("*/*/obj"):
            shutil.rmtree(objects)
        for item in [*out.glob("coretb/z*/*"), *out.glob("enctb/z*/*")]:
            if item.suffix not in (".log", ".stamp"):
                item.unlink()
    return "timeout" if code is None else "killed" if code else "survived"


def base_of(row):
    """The suite and configuration whose baseline a row's kill depends on."""
    suite, config, *_ = row["test"].split(":")
    return None if suite == "eqy" else f"{suite}:{config}"


def timed(name, test, row, args):
    start = time.time()
    verdict = run_test(name, test, row, args)
    seconds = time.time() - start
    print(f"  {name} {test} {verdict} ({seconds:.0f} s)", flush=True)
    return verdict, seconds


def run(args):
    rows = read_table(args.table)
    waived = [row["id"] for row in rows if row["waiver"].strip()]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    elif not args.all:
        rows = [row for row in rows if row["ci"] == "yes"]
    start = time.time()
    args.build = args.build.resolve()
    args.build.mkdir(parents=True, exist_ok=True)

    # Every quick test also runs once on the unchanged tree, and a failure
    # there turns its rows' kills into baseline failures
    bases = {}
    for row in rows:
        if base_of(row):
            bases.setdefault(base_of(row), set()).update(row["test"].split(":")[2].split("+"))
    bases = {key: f"{key}:{'+'.join(sorted(names))}" for key, names in bases.items()}
    problems = []
    for suite, (folder, _) in VECTORS.items():
        zs = sorted({test.split(":")[1].split("_")[0][1:] for test in bases.values()
                     if test.startswith(suite + ":")})
        if not zs:
            continue
        prefix = suite.upper()
        vectors = ["make", "-f", f"dv/{suite}/{suite}.mk", f"{suite}-vectors",
                   f"{prefix}_ZS=" + " ".join(zs), f"{prefix}_BUILD={args.build / folder}"]
        (args.build / folder).mkdir(exist_ok=True)
        if call(vectors, ROOT, args.build / folder / "run.log", args.build_timeout) != 0:
            problems.append(f"{suite} vectors could not be made")

    # The baselines go first and fill the compiler cache for the rows. A row is
    # queued only when its baseline has finished, because a row built beside
    # its baseline finds nothing in the cache and compiles the whole bench.
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base_jobs = {key: pool.submit(timed, "base_" + key.replace(":", "_"), test, None, args)
                     for key, test in bases.items()}
        row_jobs = {}

        def queue(key):
            for row in rows:
                if base_of(row) == key:
                    row_jobs[row["id"]] = pool.submit(timed, f"m{row['id']}", row["test"], row, args)

        queue(None)
        for job in as_completed(base_jobs.values()):
            queue(next(key for key, other in base_jobs.items() if other is job))
        base = {key: job.result()[0] for key, job in base_jobs.items()}
        results = [(row, *row_jobs[row["id"]].result()) for row in rows]

    for key, verdict in base.items():
        state = {"survived": "passed", "killed": "failed"}.get(verdict, verdict)
        print(f"baseline {bases[key]}: {state}")
    counts = {}
    for row, verdict, seconds in results:
        if verdict == "killed" and base.get(base_of(row)) != "survived":
            verdict = "baseline"
        if verdict in ("survived", "unproved") and row["waiver"].strip():
            verdict = "waived"
        counts[verdict] = counts.get(verdict, 0) + 1
        print(f"{row['id']:>4} {row['unit']:<5} {row['file']}:{row['line']:<5} {row['operator']:<13}"
              f" {verdict:<10} {row['test']} ({seconds:.0f} s)")
    if len(waived) > MAX_WAIVERS:
        problems.append(f"{len(waived)} waived rows, at most {MAX_WAIVERS} allowed")
    for verdict in sorted(set(counts) - {"killed", "equivalent", "waived"}):
        problems.append(f"{counts[verdict]} rows {verdict}")
    summary = ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items()))
    for problem in problems:
        print(f"  {problem}")
    print(f"mutants: {'FAIL' if problems else 'PASS'}, {summary or 'no rows'}, {len(rows)} rows"
          f" in {time.time() - start:.0f} s")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description="One-line RTL faults, each run on its own copy.")
    parser.add_argument("--table", type=Path, default=TABLE)
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw", help="draw rows with shuf and append them to the table")
    p_draw.add_argument("--seed", required=True)
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--units", default="", help="only these units, comma separated")
    p_draw.add_argument("--files", default="", help="only these files, comma separated globs")
    p_draw.add_argument("--kind", choices=("control", "data"), help="only this kind")
    sub.add_parser("lines", help="list every line that a draw can pick")
    p_apply = sub.add_parser("apply", help="write one row into a copy of the tree")
    p_apply.add_argument("id")
    p_apply.add_argument("tree", type=Path)
    p_run = sub.add_parser("run", help="run rows, each on its own copy")
    p_run.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    p_run.add_argument("--all", action="store_true", help="rows outside CI too")
    p_run.add_argument("--only", nargs="+", metavar="ID")
    p_run.add_argument("--keep", action="store_true", help="keep the simulator objects")
    limits = (("jobs", 2), ("build-jobs", 1), ("proof-jobs", 2), ("build-timeout", 1800),
              ("run-timeout", 600), ("proof-timeout", 1500))
    for option, value in limits:
        p_run.add_argument(f"--{option}", type=int, default=value)
    args = parser.parse_args()

    if args.command == "apply":
        copy_tree(args.tree)
        row = next(row for row in read_table(args.table) if row["id"] == args.id)
        return 0 if apply_row(args.tree, row) else 1
    return {"draw": draw, "lines": list_lines, "run": run}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
