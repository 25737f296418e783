#!/usr/bin/env python3

import argparse
import sys
from pathlib import Path

import numpy as np

COLS = 40
LANES = 32
CHOICES = 9
MAX_ROW = 32
MIN_BLOCKS = 18
FULL_Z = 16
SEED = 5505
ROWS = (4, 10, 5, 9, 4, 8, 6, 7, 4, 7, 10, 5, 4, 6, 8, 9)
OFFSETS = (0, 3, 1, 2, 3, 0, 2, 1, 1, 2, 0, 3, 2, 1, 3, 0)
FOLDER = Path(__file__).resolve().parent


# COVERAGE

def lanes_of(columns):
    """Lane of each block of a row, the k-th block in column c on lane max(k, c - 8)."""
    return [max(k, int(c) - (CHOICES - 1)) for k, c in enumerate(columns)]


def row_pairs(present_row):
    columns = np.flatnonzero(present_row)
    return {(lane, int(c) - lane) for lane, c in zip(lanes_of(columns), columns)}


def column_steps(shifts, order, z):
    """Rotation steps of every column: the first read from a record of 0, then
    from one layer to the next in layer order, wrapping into the next
    iteration."""
    steps = set()
    for c in range(COLS):
        seq = [int(shifts[r, c]) for r in order if shifts[r, c] >= 0]
        if not seq:
            continue
        steps.add((c, seq[0]))
        for before, after in zip(seq, seq[1:] + seq[:1]):
            steps.add((c, (after - before) % z))
    return steps


def lane_rotations(shifts, order, z):
    """Rotation steps of every lane. Each lane has its own rotator, so a step
    reached in a column is not reached on every lane that can read it."""
    present = shifts >= 0
    lane = {}
    for r in range(shifts.shape[0]):
        columns = np.flatnonzero(present[r])
        for k, c in zip(lanes_of(columns), columns):
            lane[r, int(c)] = k
    rotations = set()
    for c in range(COLS):
        layers = [r for r in order if present[r, c]]
        if not layers:
            continue
        rotations.add((lane[layers[0], c], int(shifts[layers[0], c])))
        for before, after in zip(layers[-1:] + layers[:-1], layers):
            rotations.add((lane[after, c], int(shifts[after, c] - shifts[before, c]) % z))
    return rotations


def last_records(shifts, order, info_cols):
    """Shift of the last layer that reads each information column."""
    records = set()
    for c in range(info_cols):
        seq = [int(shifts[r, c]) for r in order if shifts[r, c] >= 0]
        if seq:
            records.add((c, seq[-1]))
    return records


def coverage(codes):
    """Lane choices, shifts, rotation steps and last records of a list of codes."""
    z = codes[0].z
    lanes, shifts, steps, records, weights = set(), set(), set(), set(), set()
    rotations = set()
    for code in codes:
        present = code.shifts >= 0
        for r in range(code.rows):
            lanes |= row_pairs(present[r])
            weights.add(int(present[r].sum()))
            for c in np.flatnonzero(present[r]):
                shifts.add((int(c), int(code.shifts[r, c])))
        steps |= column_steps(code.shifts, code.order, z)
        rotations |= lane_rotations(code.shifts, code.order, z)
        records |= last_records(code.shifts, code.order, code.info_cols)
    return {
        "lane_choices": (len(lanes), LANES * CHOICES),
        "column_shifts": (len(shifts), COLS * z),
        "rotation_steps": (len(steps), COLS * z),
        "lane_rotations": (len(rotations), LANES * z),
        "last_records": (len(records), (COLS - 4) * z),
        "row_weights": weights,
    }


# ROWS

def row_candidate(rows, r, rng, cap=MAX_ROW):
    """One row of a code with M rows: its diagonal block, the sub-diagonal block
    at random, and information blocks drawn by one of several patterns."""
    info = COLS - rows
    present = np.zeros(COLS, bool)
    present[info + r] = True
    if r > 0 and rng.random() < 0.7:
        present[info + r - 1] = True
    room = cap - int(present.sum())
    kind = rng.integers(0, 4)
    if kind == 0:
        # Contiguous run from a chosen start
        start = int(rng.integers(0, CHOICES + 1))
        width = int(rng.integers(1, room + 1))
        present[start:min(info, start + width)] = True
    elif kind == 1:
        # Dense row with a few holes
        count = min(room, info)
        cols = np.sort(rng.choice(info, count, replace=False))
        present[cols] = True
    elif kind == 2:
        # Run with a gap of up to eight columns inside it
        start = int(rng.integers(0, 4))
        gap_at = int(rng.integers(start, info))
        gap = int(rng.integers(1, CHOICES))
        cols = [c for c in range(start, info) if not gap_at <= c < gap_at + gap]
        present[cols[:room]] = True
    else:
        count = int(rng.integers(0, room + 1))
        present[rng.choice(info, min(count, info), replace=False)] = True
    if present.sum() > cap:
        return None
    return present


def build_patterns(rng, tries=3000):
    """Block patterns of every code, each row chosen greedily for the lane
    choices seen least so far."""
    seen = {}
    patterns = []
    for n, rows in enumerate(ROWS):
        present = np.zeros((rows, COLS), bool)
        for r in range(rows):
            # Half the codes have rows of any weight, to vary the lane gaps
            cap = MAX_ROW if n % 2 == 0 else int(rng.integers(3, MAX_ROW + 1))
            best, gain = None, -1
            for _ in range(tries):
                cand = row_candidate(rows, r, rng, cap)
                if cand is None:
                    continue
                new = sum(1.0 / (1 + seen.get(pair, 0)) for pair in row_pairs(cand))
                if new > gain:
                    best, gain = cand, new
            present[r] = best
            for pair in row_pairs(best):
                seen[pair] = seen.get(pair, 0) + 1
        patterns.append(present)

    # Rows replaced until every lane choice is seen and every column has
    # enough blocks for each shift
    target = {(lane, d) for lane in range(LANES) for d in range(CHOICES)}
    for _ in range(50000):
        missing = target - set(seen)
        weights = sum(p.sum(axis=0) for p in patterns)
        short = set(np.flatnonzero(weights < MIN_BLOCKS).tolist())
        if not missing and not short:
            break
        n = int(rng.integers(0, len(patterns)))
        r = int(rng.integers(0, patterns[n].shape[0]))
        cand = row_candidate(patterns[n].shape[0], r, rng)
        if cand is None:
            continue
        old = row_pairs(patterns[n][r])
        if any(seen[pair] == 1 for pair in old - row_pairs(cand)):
            continue
        added = set(np.flatnonzero(cand & ~patterns[n][r]).tolist())
        removed = set(np.flatnonzero(patterns[n][r] & ~cand).tolist())
        if not row_pairs(cand) & missing and not (added & short and not removed & short):
            continue
        if missing and not row_pairs(cand) & missing and removed & short:
            continue
        for pair in old:
            seen[pair] -= 1
        for pair in row_pairs(cand):
            seen[pair] = seen.get(pair, 0) + 1
        seen = {pair: count for pair, count in seen.items() if count}
        patterns[n][r] = cand

    # One row of a single block and one of two blocks at the lane ends
    patterns[0][1] = False
    patterns[0][1, COLS - ROWS[0] + 1] = True
    last = ROWS[2] - 1
    patterns[2][last] = False
    patterns[2][last, [0, COLS - 1]] = True
    return patterns


# SHIFTS

def choose_shifts(patterns, orders, z, rng, tries=300):
    """Shifts column by column, each try scored on new column shifts, rotation
    steps and last records."""
    seen_shift, seen_step, seen_record = set(), set(), set()
    tables = []
    for present, order in zip(patterns, orders):
        rows = present.shape[0]
        table = np.full((rows, COLS), -1, np.int64)
        for c in range(COLS):
            layers = [r for r in order if present[r, c]]
            if not layers:
                continue
            best, score = None, -1
            for _ in range(tries):
                values = rng.integers(0, z, len(layers))
                shifts = {(c, int(v)) for v in values}
                steps = {(c, int(values[0]))}
                for a, b in zip(values, np.roll(values, -1)):
                    steps.add((c, int(b - a) % z))
                record = {(c, int(values[-1]))} if c < COLS - rows else set()
                s = (2 * len(shifts - seen_shift) + len(steps - seen_step)
                     + len(record - seen_record))
                if s > score:
                    best, score = (values, shifts, steps, record), s
            values, shifts, steps, record = best
            for r, v in zip(layers, values):
                table[r, c] = int(v)
            seen_shift |= shifts
            seen_step |= steps
            seen_record |= record
        tables.append(table)

    # Sixteen codes carry too few blocks for every shift at Z = 64
    if z > FULL_Z:
        return tables
    tables = repair_shifts(tables, orders, z, rng)
    return repair_lanes(tables, orders, z, rng)


def missing_shifts(tables, orders, z):
    shifts, steps = set(), set()
    for table, order in zip(tables, orders):
        for r, c in zip(*np.nonzero(table >= 0)):
            shifts.add((int(c), int(table[r, c])))
        steps |= column_steps(table, order, z)
    every = {(c, h) for c in range(COLS) for h in range(z)}
    missed = (every - shifts) | (every - steps)
    return len(every - shifts) + len(every - steps), {c for c, _ in missed}


def repair_shifts(tables, orders, z, rng):
    """Each block of a column that still misses a shift or a rotation step is
    given every value in turn, and a value is kept where fewer are missed."""
    left, columns = missing_shifts(tables, orders, z)
    for c in sorted(columns):
        for table in tables:
            for r in np.flatnonzero(table[:, c] >= 0):
                if not left:
                    return tables
                for value in rng.permutation(z):
                    old = table[r, c]
                    table[r, c] = int(value)
                    now = missing_shifts(tables, orders, z)[0]
                    if now < left:
                        left = now
                    else:
                        table[r, c] = old
    return tables


def missing_rotations(tables, orders, z):
    rotations = set()
    for table, order in zip(tables, orders):
        rotations |= lane_rotations(table, order, z)
    return {(lane, step) for lane in range(LANES) for step in range(z)} - rotations


def repair_lanes(tables, orders, z, rng):
    """Blocks on a lane that misses a rotation step are given every value in
    turn, and a value is kept where fewer lane steps are missed and every
    column shift and rotation step is still reached."""
    left = missing_rotations(tables, orders, z)
    for lane in sorted({lane for lane, _ in left}):
        for table, order in zip(tables, orders):
            present = table >= 0
            for r in range(table.shape[0]):
                columns = np.flatnonzero(present[r])
                for k, c in zip(lanes_of(columns), columns):
                    if k != lane or not any(k == lane for k, _ in left):
                        continue
                    for value in rng.permutation(z):
                        old = table[r, c]
                        table[r, c] = int(value)
                        now = missing_rotations(tables, orders, z)
                        if len(now) < len(left) and not missing_shifts(tables, orders, z)[0]:
                            left = now
                        else:
                            table[r, c] = old
    return tables


# FILES

def write(folder, z, tables, orders):
    for n, (table, order) in enumerate(zip(tables, orders)):
        rows = table.shape[0]
        lines = [
            f"# generated by gen_lanes.py (seed {SEED}), code {n}, {rows} rows",
            f"z {z} rows {rows} offset {OFFSETS[n]}",
            "order " + " ".join(str(r) for r in order),
        ]
        lines += [" ".join(f"{v:2d}" for v in row) for row in table]
        (folder / f"lanes_{n}_z{z}.txt").write_text("\n".join(lines) + "\n")


def paths(z, folder=FOLDER):
    return [folder / f"lanes_{n}_z{z}.txt" for n in range(len(ROWS))]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--z", type=int, nargs="+", default=[16, 64])
    parser.add_argument("--out", default=str(FOLDER))
    args = parser.parse_args()
    folder = Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)

    rng = np.random.default_rng(SEED)
    patterns = build_patterns(rng)
    orders = [[int(r) for r in rng.permutation(rows)] for rows in ROWS]
    for z in args.z:
        tables = choose_shifts(patterns, orders, z, np.random.default_rng(SEED + z))
        write(folder, z, tables, orders)

    sys.path.insert(0, str(FOLDER.parents[2] / "model"))
    from btn_model import codes
    for z in args.z:
        loaded = [codes.load(p) for p in paths(z, folder)]
        for name, value in coverage(loaded).items():
            print(f"z {z} {name} {value}")


if __name__ == "__main__":
    main()
