import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = "# SystemC::Coverage"
PRAGMA_OFF = "// verilator coverage_off"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
OPS = {
    ">": lambda a, b: a > b,
    ">=": lambda a, b: a >= b,
    "==": lambda a, b: a == b,
}


# DATA FILES

def read_runs(path):
    words = Path(path).read_text().split()
    if len(words) % 2:
        raise SystemExit(f"coverage: FAIL, odd word count in {path}")
    return [(Path(words[i]), Path(words[i + 1])) for i in range(0, len(words), 2)]


def check_files(runs):
    """Every data file exists, is newer than its simulator and starts like coverage data."""
    problems = []
    for data, binary in runs:
        if not data.is_file():
            problems.append(f"missing {data}")
            continue
        if binary.is_file() and data.stat().st_mtime < binary.stat().st_mtime:
            problems.append(f"older than its simulator {data}")
            continue
        with open(data, errors="replace") as handle:
            head = [handle.readline() for _ in range(2)]
        if not head[0].startswith(HEADER) or not RECORD.match(head[1].rstrip("\n")):
            problems.append(f"not coverage data {data}")
    return problems


def parse_record(text):
    fields = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields


def source_name(name):
    path = Path(name)
    if not path.is_absolute():
        path = ROOT / path
    try:
        return os.path.relpath(os.path.realpath(path), ROOT)
    except ValueError:
        return name


def read_points(merged):
    """Points keyed by source position, type and comment, summed over instances and builds."""
    points = defaultdict(int)
    with open(merged, errors="replace") as handle:
        first = handle.readline()
        if not first.startswith(HEADER):
            raise SystemExit(f"coverage: FAIL, {merged} is not coverage data")
        for number, line in enumerate(handle, 2):
            line = line.rstrip("\n")
            if not line:
                continue
            match = RECORD.match(line)
            if not match:
                raise SystemExit(f"coverage: FAIL, {merged}:{number} cannot be parsed")
            fields = parse_record(match.group(1))
            key = (source_name(fields.get("f", "")), int(fields.get("l", 0)),
                   int(fields.get("n", 0)), fields.get("t", ""), fields.get("o", ""))
            points[key] += int(match.group(2))
    return points


# EXCLUSIONS

def read_exclusions(path):
    """file | first line | line count or last line | reason.

    Lines are found by their text, so edits elsewhere in a file never move an
    exclusion. A single file must hold the first line exactly once, and a
    pattern of files takes every occurrence.
    """
    entries = []
    problems = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        where = f"{path}:{number}"
        if len(parts) != 4 or not all(parts):
            problems.append(f"{where} needs file | first line | count or last line | reason")
            continue
        pattern, first, last, reason = parts
        sources = sorted(ROOT.glob(pattern))
        if not sources:
            problems.append(f"{where} no file {pattern}")
            continue
        found_any = False
        for source in sources:
            lines = [src.strip() for src in source.read_text().splitlines()]
            starts = [i for i, src in enumerate(lines) if src == first]
            if len(starts) != 1 and "*" not in pattern:
                problems.append(f"{where} first line found {len(starts)} times in {pattern}")
                break
            for start in starts:
                if last.isdigit():
                    end = start + int(last) - 1
                else:
                    ends = [i for i in range(start, len(lines)) if lines[i] == last]
                    if not ends:
                        problems.append(f"{where} no last line after line {start + 1}")
                        continue
                    end = ends[0]
                found_any = True
                entries.append({"file": os.path.relpath(source, ROOT), "first": start + 1,
                                "last": end + 1, "reason": reason, "where": where,
                                "points": 0})
        if not found_any and not any(p.startswith(where) for p in problems):
            problems.append(f"{where} matches no line")

    # Every coverage_off pragma in the RTL needs an entry with its reason
    for source in sorted((ROOT / "rtl").rglob("*.sv")):
        name = os.path.relpath(source, ROOT)
        for number, text in enumerate(source.read_text().splitlines(), 1):
            if text.strip() == PRAGMA_OFF and not any(
                    e["file"] == name and e["first"] == number for e in entries):
                problems.append(f"{name}:{number} coverage_off has no entry in {path}")
    return entries, problems


def first_line(entry):
    return (ROOT / entry["file"]).read_text().splitlines()[entry["first"] - 1].strip()


def excluded(entries, key):
    for entry in entries:
        if key[0] == entry["file"] and entry["first"] <= key[1] <= entry["last"]:
            entry["points"] += 1
            return True
    return False


# COVER POINTS

def read_cover_points(path):
    """Checks per cover point, in file order."""
    table = {}
    for line in Path(path).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, check = line.split(None, 1)
            table.setdefault(name, []).append(check.split())
    return table


def run_folders(runs):
    """Top-level test folders by config/test, from the data file paths."""
    folders = {}
    for data, _ in runs:
        if data.name == "coverage.dat" and data.parent.parent.name == "tests":
            folders[f"{data.parent.parent.parent.name}/{data.parent.name}"] = data.parent
    return folders


def figures(log):
    values = {}
    for line in log.read_text(errors="replace").splitlines():
        if line.startswith("FIGURE "):
            parts = line.split(None, 2)
            if len(parts) == 3:
                values[parts[1]] = parts[2].strip()
    return values


def check_cover_point(words, folders, user):
    """One check: pass TEST..., figure TEST NAME OP VALUE, or cover LABEL."""
    kind = words[0]
    if kind == "cover":
        hits = user.get(words[1])
        if hits is None:
            return False, f"no cover property {words[1]}"
        return hits > 0, f"{words[1]} hit {hits} times"
    tests = words[1:] if kind == "pass" else [words[1]]
    for test in tests:
        folder = folders.get(test)
        log = folder / "sim.log" if folder else None
        if log is None or not log.is_file():
            return False, f"no log of {test}"
        if "TEST PASSED" not in log.read_text(errors="replace"):
            return False, f"{test} did not pass"
    if kind == "pass":
        return True, "passed: " + " ".join(tests)
    name, op, want = words[2], words[3], words[4]
    seen = figures(folders[words[1]] / "sim.log").get(name)
    if seen is None:
        return False, f"{words[1]} printed no {name}"
    if op == "~":
        return re.search(want, seen) is not None, f"{words[1]} {name} {seen}"
    return OPS[op](int(seen, 0), int(want, 0)), f"{words[1]} {name} {seen}"


# REPORT

UNIT_OF = {"cnu": "core", "trx": "top", "rx2": "top", "macro": "ram", "fakeregfile": "ram",
           "fakeram7": "ram"}


def unit_name(name):
    """rtl/btn_core_map.sv and rtl/btn_cnu.sv belong to core, the macro models to ram."""
    stem = Path(name).stem
    word = stem.split("_")[1] if stem.startswith("btn_") else stem.split("_")[0]
    return UNIT_OF.get(word, word)


def row(label, line, branch):
    return (f"{label:32} {line[0]:5}/{line[1]:<5} {percent(*line):5.1f}% "
            f"{branch[0]:5}/{branch[1]:<5} {percent(*branch):5.1f}%")


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True, help="file of data file and simulator pairs")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--worst", type=int, default=8)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    runs = read_runs(args.runs)
    if not runs:
        print("coverage: FAIL, no data files listed (was make test run with COVERAGE=1?)")
        return 1
    problems = check_files(runs)
    entries, bad_entries = read_exclusions(args.exclusions)
    problems += bad_entries
    if problems:
        for problem in problems[:20]:
            print(f"coverage: {problem}")
        print(f"coverage: FAIL, {len(problems)} problems with the data or the exclusions")
        return 1

    # Merge and annotate with the tool, then count from the merged file
    merged = out / "merged.dat"
    listing = out / "inputs.txt"
    listing.write_text("".join(f"{data}\n" for data, _ in runs))
    command = ["verilator_coverage", "--write", str(merged), "--annotate", str(out / "annotated"),
               "--annotate-min", "1"] + [str(data) for data, _ in runs]
    tool = subprocess.run(command, capture_output=True, text=True)
    if tool.returncode != 0 or not merged.is_file():
        print(tool.stdout[-2000:] + tool.stderr[-2000:])
        print("coverage: FAIL, verilator_coverage could not merge the data")
        return 1
    subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info"), str(merged)],
                   capture_output=True, text=True, check=False)
    points = read_points(merged)

    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    user = defaultdict(int)
    missed = []
    dropped = 0
    for key, count in sorted(points.items()):
        name, line, _, kind, comment = key
        if kind == "user":
            user[comment] += count
            continue
        if kind not in ("line", "branch") or not name.startswith("rtl/"):
            continue
        if excluded(entries, key):
            dropped += 1
            continue
        files[name][kind][1] += 1
        if count:
            files[name][kind][0] += 1
        else:
            missed.append(f"{name}:{line} {kind} {comment}")

    total = {kind: [sum(f[kind][i] for f in files.values()) for i in (0, 1)]
             for kind in ("line", "branch")}
    if total["line"][1] == 0:
        print("coverage: FAIL, no line points in the RTL")
        return 1

    units = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for name, counts in files.items():
        for kind in ("line", "branch"):
            for i in (0, 1):
                units[unit_name(name)][kind][i] += counts[kind][i]

    report = []
    report.append(f"{'File':32} {'Lines':>18} {'Branches':>18}")
    for name in sorted(files):
        report.append(row(name, files[name]["line"], files[name]["branch"]))
    report.append("")
    report.append(f"{'Unit':32} {'Lines':>18} {'Branches':>18}")
    for name in sorted(units):
        report.append(row(name, units[name]["line"], units[name]["branch"]))
    line, branch = total["line"], total["branch"]
    report.append(row("Total", line, branch))
    by_line = defaultdict(int)
    for entry in entries:
        by_line[entry["where"]] += entry["points"]
    report.append(f"{len(runs)} data files, {dropped} points excluded by "
                  f"{len(by_line)} entries")
    pragmas = {e["where"] for e in entries if first_line(e) == PRAGMA_OFF}
    for where, count in by_line.items():
        if count == 0 and where not in pragmas:
            report.append(f"exclusion {where} matches no point")

    report.append("")
    report.append("Cover points")
    folders = run_folders(runs)
    cover_points = read_cover_points(args.cover_points)
    cover_missed = 0
    for name, checks in cover_points.items():
        results = [check_cover_point(words, folders, user) for words in checks]
        ok = all(result[0] for result in results)
        cover_missed += not ok
        report.append(f"  {'hit ' if ok else 'MISS'} {name:24} "
                      + ", ".join(result[1] for result in results))

    below = [kind for kind in ("line", "branch") if percent(*total[kind]) < args.target]
    report.append("")
    if below:
        names = {"line": "lines", "branch": "branches"}
        report.append(f"coverage: MISSED the target of {args.target:g}% on "
                      + " and ".join(f"{names[kind]} ({percent(*total[kind]):.1f}%)"
                                     for kind in below))
        worst = sorted(files, key=lambda n: percent(*files[n]["line"]) + percent(*files[n]["branch"]))
        report.append("worst files: " + ", ".join(
            f"{n} ({percent(*files[n]['line']):.0f}% lines, {percent(*files[n]['branch']):.0f}% "
            "branches)" for n in worst[:args.worst]))
    else:
        report.append(f"coverage: target of {args.target:g}% met")
    report.append(f"coverage: lines {percent(*line):.1f}%, branches {percent(*branch):.1f}%, "
                  f"cover points {len(cover_points) - cover_missed} hit, "
                  f"{cover_missed} missed")

    (out / "missed.txt").write_text("".join(f"{m}\n" for m in missed))
    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"Unhit points are listed in {out / 'missed.txt'}, annotated sources in "
          f"{out / 'annotated'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
