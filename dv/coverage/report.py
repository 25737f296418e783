import argparse
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = "# SystemC::Coverage"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)")
PRAGMA_OFF = "// verilator coverage_off"
OPS = {">": lambda a, b: a > b, ">=": lambda a, b: a >= b, "==": lambda a, b: a == b}


def fail(message):
    print(f"coverage: FAIL, {message}")
    sys.exit(1)


def tool(*args):
    result = subprocess.run(["verilator_coverage", *map(str, args)], cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode:
        print(result.stdout[-2000:] + result.stderr[-2000:])
        fail("verilator_coverage " + " ".join(map(str, args[:2])))
    return result.stdout


# DATA FILES

def data_files(path):
    words = Path(path).read_text().split()
    if not words or len(words) % 2:
        fail(f"{path} needs pairs of data file and simulator (was COVERAGE= set?)")
    files = []
    for data, binary in zip(map(Path, words[::2]), map(Path, words[1::2])):
        if not data.is_file():
            fail(f"missing {data}")
        if binary.is_file() and data.stat().st_mtime < binary.stat().st_mtime:
            fail(f"{data} is older than its simulator")
        files.append(data)
    return files


# EXCLUSIONS

def read_exclusions(path):
    """Ranges of file | first line | line count or last line | reason, found by text."""
    entries = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        where = f"{path}:{number}"
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 4 or not all(parts):
            fail(f"{where} needs file | first line | count or last line | reason")
        pattern, first, last, _ = parts
        sources = sorted(ROOT.glob(pattern))
        found = 0
        for source in sources:
            lines = [text.strip() for text in source.read_text().splitlines()]
            starts = [i for i, text in enumerate(lines) if text == first]
            if len(starts) != 1 and "*" not in pattern:
                fail(f"{where} first line found {len(starts)} times in {pattern}")
            for start in starts:
                if last.isdigit():
                    end = start + int(last) - 1
                else:
                    end = next((i for i in range(start, len(lines)) if lines[i] == last), None)
                    if end is None:
                        fail(f"{where} no last line after {source.name}:{start + 1}")
                entries.append({"file": str(source.relative_to(ROOT)), "first": start + 1,
                                "last": end + 1, "where": where})
                found += 1
        if not found:
            fail(f"{where} matches no line")

    # Every coverage_off pragma needs its own entry
    for source in sorted((ROOT / "rtl").rglob("*.sv")):
        name = str(source.relative_to(ROOT))
        for number, text in enumerate(source.read_text().splitlines(), 1):
            if text.strip() == PRAGMA_OFF and not any(
                    e["file"] == name and e["first"] == number for e in entries):
                fail(f"{name}:{number} coverage_off has no entry in {path}")
    return entries


# RTL POINTS

def split_rtl_points(merged, entries, out):
    """Writes the RTL's line and branch points outside the exclusions, and counts user points.

    The page and hierarchy fields are set to the module name without its
    parameter suffix, so verilator_coverage adds up a point over every
    instance, parameter set and testbench instead of counting it per path.
    """
    user = defaultdict(int)
    excluded = defaultdict(int)
    kept = 0
    lines = Path(merged).read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith(HEADER):
        fail(f"{merged} is not coverage data")
    with open(out, "w") as handle:
        handle.write(lines[0] + "\n")
        for number, line in enumerate(lines[1:], 2):
            match = RECORD.match(line)
            if not match:
                fail(f"{merged}:{number} cannot be parsed")
            try:
                fields = dict(item.split("\x02", 1) for item in match[1].split("\x01") if item)
                line_number = int(fields.get("l", ""))
            except ValueError:
                fail(f"{merged}:{number} cannot be parsed")
            if fields.get("t") == "user":
                user[fields.get("o")] += int(match[2])
            name = os.path.relpath(os.path.realpath(ROOT / fields.get("f", "")), ROOT)
            if fields.get("t") not in ("line", "branch") or not name.startswith("rtl/"):
                continue
            entry = next((e for e in entries if e["file"] == name and
                          e["first"] <= line_number <= e["last"]), None)
            if entry:
                excluded[entry["where"]] += 1
                continue
            module = fields.get("page", "").partition("/")[2].split("__")[0] or name
            fields.update(f=name, page=f"v_{fields['t']}/{module}", h=module)
            record = "".join(f"\x01{key}\x02{value}" for key, value in fields.items())
            handle.write(f"C '{record}' {match[2]}\n")
            kept += 1
    if not kept:
        fail("no line or branch point in rtl/")
    return user, excluded


# COVER POINTS

def read_cover_points(path):
    table = {}
    for line in Path(path).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, check = line.split(None, 1)
            table.setdefault(name, []).append(check.split())
    return table


def check(words, folders, user):
    """pass TEST..., figure TEST NAME OP VALUE or cover LABEL"""
    if words[0] == "cover":
        hits = user.get(words[1], 0)
        return hits > 0, f"{words[1]} hit {hits} times"
    tests = words[1:] if words[0] == "pass" else words[1:2]
    for test in tests:
        log = folders[test] / "sim.log" if test in folders else None
        if log is None or not log.is_file():
            return False, f"no log of {test}"
        if "TEST PASSED" not in log.read_text(errors="replace"):
            return False, f"{test} did not pass"
    if words[0] == "pass":
        return True, "passed: " + " ".join(tests)
    test, name, op, want = words[1:5]
    seen = None
    for line in (folders[test] / "sim.log").read_text(errors="replace").splitlines():
        parts = line.split(None, 2)
        if len(parts) == 3 and parts[:2] == ["FIGURE", name]:
            seen = parts[2].strip()
    if seen is None:
        return False, f"{test} printed no {name}"
    if op == "~":
        return re.search(want, seen) is not None, f"{test} {name} {seen}"
    return OPS[op](int(seen, 0), int(want, 0)), f"{test} {name} {seen}"


# REPORT

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True, help="file of data file and simulator pairs")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    files = data_files(args.runs)
    entries = read_exclusions(args.exclusions)
    tool("--write", out / "merged.dat", *files)
    user, excluded = split_rtl_points(out / "merged.dat", entries, out / "rtl_points.dat")
    tool("--write", out / "rtl.dat", "--write-info", out / "rtl.info", out / "rtl_points.dat")
    summary = tool("--report", "summary,hier", out / "rtl.dat")
    shutil.rmtree(out / "annotated", ignore_errors=True)
    annotation = tool("--annotate", out / "annotated", "--annotate-min", 1, out / "rtl.dat")

    # The tool prints the hierarchy and the design units alike, so one is kept
    total, _, units = summary.partition("Hierarchy Coverage Summary:")
    summary = total + units[units.find("Design Unit"):]
    totals = {}
    for line in total.splitlines():
        match = SUMMARY.match(line)
        if match:
            totals[match[1]] = (float(match[2]), int(match[3]), int(match[4]))
    if set(totals) != {"line", "branch"}:
        fail("verilator_coverage printed no line and branch totals")

    report = [summary.rstrip(), annotation.rstrip(), ""]
    report.append(f"{len(files)} data files, {sum(excluded.values())} points excluded")
    where = sorted({e["where"] for e in entries}, key=lambda w: int(w.rsplit(":", 1)[1]))
    report += [f"  {w}: {excluded[w]} points" for w in where]

    report += ["", "Cover points"]
    folders = {f"{d.parent.parent.parent.name}/{d.parent.name}": d.parent
               for d in files if d.name == "coverage.dat" and d.parent.parent.name == "tests"}
    missed = 0
    for name, checks in read_cover_points(args.cover_points).items():
        results = [check(words, folders, user) for words in checks]
        hit = all(ok for ok, _ in results)
        missed += not hit
        report.append(f"  {'hit ' if hit else 'MISS'} {name:24} "
                      + ", ".join(text for _, text in results))

    # The counts decide, because the printed percentage is rounded
    below = [kind for kind, (_, hit, count) in totals.items()
             if not count or hit * 100 < args.target * count]
    report.append("")
    report.append(f"coverage: lines {totals['line'][0]:.1f}% ({totals['line'][1]} of "
                  f"{totals['line'][2]}), branches {totals['branch'][0]:.1f}% "
                  f"({totals['branch'][1]} of {totals['branch'][2]}), "
                  f"{missed} cover points missed")
    verdict = "PASS" if not below and not missed else "FAIL"
    report.append(f"coverage: {verdict}, target {args.target:g}% of lines and of branches "
                  f"and every cover point, unhit points are marked % in {out / 'annotated'}")
    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return verdict == "FAIL"


if __name__ == "__main__":
    sys.exit(main())
