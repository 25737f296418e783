#!/usr/bin/env python3

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from btn_model import codes, fixed  # noqa: E402

NUM_COLS = 40
MAX_ROWS = 10
MCS_ENTRIES = 16
NO_BLOCK = 127
RATE_NAMES = ("34", "45", "78", "910")

# Bank 0 holds family a in slots 0 to 3 and family b in 4 to 7. Bank 1 holds
# family b in 0 to 3 and family a at rates 3/4 to 7/8 in 4 to 6. Slot 7 of
# bank 1 stays unconfigured for the bad-header frames.
TABLE = {(0, n): ("a", r) for n, r in enumerate(RATE_NAMES)}
TABLE.update({(0, 4 + n): ("b", r) for n, r in enumerate(RATE_NAMES)})
TABLE.update({(1, n): ("b", r) for n, r in enumerate(RATE_NAMES)})
TABLE.update({(1, 4 + n): ("a", r) for n, r in enumerate(RATE_NAMES[:3])})
UNCONFIGURED = (1, 7)

# Frame kinds
NORMAL, ABORT, ABORT_NO_WARN, RESET_MID, RESET_BEFORE = range(5)

# Knobs: input gap and output stall probabilities in percent (a stall lasts up
# to stall_len cycles), paced source, strict throughput checks. Frame counts
# are (Z = 16, Z = 64).
SETS = {
    "rates": dict(frames=(240, 60), gap=15, stall=20, pace=0, strict=0,
                  match=False, errors=0.0, resets=0, table="a"),
    "match": dict(frames=(400, 100), gap=10, stall=15, pace=0, strict=0,
                  match=True, errors=0.0, resets=0, table="ab"),
    "errors": dict(frames=(400, 100), gap=10, stall=15, pace=0, strict=0,
                   match=True, errors=0.45, resets=0, table="ab"),
    "reset": dict(frames=(200, 60), gap=5, stall=10, pace=0, strict=0,
                  match=True, errors=0.1, resets=12, table="ab"),
    "stall": dict(frames=(300, 80), gap=0, stall=3, pace=0, strict=0, stall_len=150,
                  match=True, errors=0.0, resets=0, table="ab"),
    "full": dict(frames=(400, 100), gap=0, stall=0, pace=0, strict=1,
                 match=True, errors=0.0, resets=0, table="ab"),
    "paced": dict(frames=(2000, 400), gap=0, stall=0, pace=1, strict=1,
                  match=False, errors=0.0, resets=0, table="910"),
}


def hex_bits(bits):
    """Hex of a little-endian bit vector, most significant digit first."""
    bits = np.asarray(bits, dtype=np.uint8)
    value = int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")
    return format(value, "0{}x".format((bits.size + 3) // 4))


def make_map(spec, z, loaded, rng):
    """Sixteen entries of stream 1's map: (valid, bank, code, punct, shorten)."""
    if spec["table"] == "910":
        slots = [(0, 3)]
    elif spec["table"] == "a":
        slots = [(0, n) for n in range(4)]
    else:
        slots = sorted(TABLE)
    entries = []
    for e in range(MCS_ENTRIES - 2):
        bank, code = slots[e % len(slots)]
        shorten, punct = 0, 0
        if spec["match"]:
            pick = rng.integers(6)
            if pick == 1:
                shorten = 16 * z
            elif pick >= 2:
                shorten = 8 * int(rng.integers(1, 2 * z + 1))
            punct = int(rng.integers(2))
        entries.append((1, bank, code, punct, shorten))
    entries.append((1, UNCONFIGURED[0], UNCONFIGURED[1], 0, 0))  # code not configured
    entries.append((0, 0, 0, 0, 0))  # entry not valid
    return entries


def table_lines(z, loaded, rng):
    lines = []
    for bank in range(2):
        for slot in range(8):
            key = TABLE.get((bank, slot))
            if key is None:
                rows = int(rng.integers(4, 11))
                lines.append(f"tab {bank} {slot} 0 {rows}")
                shifts = rng.integers(0, z, size=(MAX_ROWS, NUM_COLS))
            else:
                code = loaded[key]
                rows = code.rows
                lines.append(f"tab {bank} {slot} 1 {rows}")
                # Rows past M carry stale blocks, as after a shorter code replaced a longer one.
                shifts = rng.integers(0, z, size=(MAX_ROWS, NUM_COLS))
                shifts[rng.random((MAX_ROWS, NUM_COLS)) < 0.5] = NO_BLOCK
                shifts[:rows] = np.where(code.shifts >= 0, code.shifts, NO_BLOCK)
            for r in range(MAX_ROWS):
                lines.append(" ".join(str(int(v)) for v in shifts[r]))
    return lines


def in_beats(info, z, keep_bytes, count, last_at, rng):
    """Input beats of 16Z bits: (keep hex, last, data hex)."""
    width = 16 * z
    beats = []
    for b in range(count):
        data = np.zeros(width, np.uint8)
        chunk = info[b * width:(b + 1) * width]
        data[:chunk.size] = chunk
        if chunk.size < width or b >= (info.size + width - 1) // width:
            # Bits past K - S are random, the encoder must ignore them.
            start = chunk.size
            data[start:] = rng.integers(0, 2, width - start)
        keep = keep_bytes[b]
        beats.append((hex_bits(keep), int(b == last_at), hex_bits(data)))
    return beats


def make_frame(index, spec, z, loaded, entries, rng, kind):
    entry = int(rng.integers(MCS_ENTRIES - 2))
    bad = None
    if spec["errors"] and rng.random() < spec["errors"] / 3:
        bad = int(rng.integers(3))
        if bad == 1:
            entry = MCS_ENTRIES - 2
        elif bad == 2:
            entry = MCS_ENTRIES - 1
    valid, bank, slot, punct, shorten = entries[entry]
    stream = 0 if bad == 0 else 1
    tuser = (stream << 4) | entry

    if bad is not None:
        count = int(rng.integers(1, 5))
        beats = []
        for b in range(count):
            keep = np.ones(2 * z, np.uint8)
            data = rng.integers(0, 2, 16 * z)
            beats.append((hex_bits(keep), int(b == count - 1), hex_bits(data)))
        return [f"frame {index} {tuser} {NORMAL} 0 {count} 0 0 0 0"] + \
            [f"in {k} {l} {d}" for k, l, d in beats]

    code = loaded[TABLE[(bank, slot)]]
    info_bits = code.k - shorten
    width = 16 * z
    nbeats = (info_bits + width - 1) // width
    info = rng.integers(0, 2, info_bits).astype(np.uint8)
    keep_bytes = [np.ones(2 * z, np.uint8) for _ in range(nbeats + 3)]
    last_bytes = (info_bits - width * (nbeats - 1) + 7) // 8
    keep_bytes[nbeats - 1][last_bytes:] = 0
    used = info.copy()
    count, last_at, len_err, arg = nbeats, nbeats - 1, 0, 0

    if kind == NORMAL and spec["errors"] and rng.random() < spec["errors"]:
        error = int(rng.integers(4))
        len_err = 1
        if error == 0 and nbeats > 1:
            count = int(rng.integers(1, nbeats))
            last_at = count - 1
            used[count * width:] = 0
        elif error <= 1:
            count = nbeats + int(rng.integers(1, 3))
            last_at = count - 1
        elif error == 2:
            b = int(rng.integers(nbeats))
            kept = last_bytes if b == nbeats - 1 else 2 * z
            drop = rng.random(kept) < 0.3
            drop[int(rng.integers(kept))] = True
            keep_bytes[b][:kept][drop] = 0
            for byte in np.flatnonzero(drop):
                used[b * width + 8 * byte:b * width + 8 * byte + 8] = 0
        elif last_bytes < 2 * z:
            keep_bytes[nbeats - 1][last_bytes:] = 1
        else:
            keep_bytes[nbeats - 1][-1] = 0
            start = (nbeats - 1) * width + 8 * (2 * z - 1)
            used[start:start + 8] = 0
    elif kind in (ABORT, ABORT_NO_WARN):
        if nbeats == 1:
            kind = NORMAL
        else:
            count = int(rng.integers(1, nbeats))
            last_at = -1
            arg = count
            used[count * width:] = 0
            len_err = 1
    elif kind == RESET_MID:
        count = int(rng.integers(1, nbeats + 1))
        last_at = nbeats - 1 if count == nbeats else -1
        arg = count

    beats = in_beats(info, z, keep_bytes, count, last_at, rng)
    if kind == RESET_MID:
        return [f"frame {index} {tuser} {kind} {arg} {count} 0 0 0 {bank}"] + \
            [f"in {k} {l} {d}" for k, l, d in beats]

    tx, _ = fixed.encode(code, used, shorten, bool(punct), check=True)
    out_w = 8 * z
    out_beats = (tx.size + out_w - 1) // out_w
    lines = [f"frame {index} {tuser} {kind} {arg} {count} 1 {len_err} {out_beats} {bank}"]
    lines += [f"in {k} {l} {d}" for k, l, d in beats]
    for b in range(out_beats):
        chunk = np.zeros(out_w, np.uint8)
        part = tx[b * out_w:(b + 1) * out_w]
        chunk[:part.size] = part
        keep = np.zeros(z, np.uint8)
        keep[:(part.size + 7) // 8] = 1
        lines.append(f"cw {hex_bits(keep)} {int(b == out_beats - 1)} {hex_bits(chunk)}")
    return lines


def make_set(name, spec, z, seed, out_dir):
    rng = np.random.default_rng(seed)
    loaded = {key: codes.load_code(key[0], key[1], z) for key in set(TABLE.values())}
    count = spec["frames"][0 if z <= 16 else 1]
    entries = make_map(spec, z, loaded, rng)
    lines = [f"set {name} {count} {spec['gap']} {spec['stall']} {spec.get('stall_len', 1)} "
             f"{spec['pace']} {spec['strict']}"]
    lines += table_lines(z, loaded, rng)
    lines += ["map {} {} {} {} {} {}".format(e, *entries[e]) for e in range(MCS_ENTRIES)]

    reset_at = set()
    if spec["resets"]:
        reset_at = set(int(v) for v in rng.choice(np.arange(2, count), spec["resets"], replace=False))
    for index in range(count):
        kind = NORMAL
        if index in reset_at:
            kind = RESET_MID if rng.random() < 0.6 else RESET_BEFORE
        elif spec["errors"] and rng.random() < spec["errors"] / 4:
            kind = ABORT if rng.random() < 0.5 else ABORT_NO_WARN
        lines += make_frame(index, spec, z, loaded, entries, rng, kind)
    lines.append("end")

    path = out_dir / f"{name}.vec"
    path.write_text("\n".join(lines) + "\n")
    print(f"{path}: {count} frames")


# REGISTERS OF THE DUPLEX RUN
CTRL = 0x0004
CT_WSEL = 0x0008
COMMIT = 0x000C
CODE_BASE = 0x0200
MCS_SHADOW = 0x0400
CT_DATA = 0x8000
LLR_MAX = 15
LLR_W = 5


def make_duplex(z, seed, out_dir, count):
    """TRX at rate 3/4, one code in bank 0 for both directions.

    The LLR frames are the noiseless codewords that the encoder frames must
    give, so both directions carry the same words.
    """
    rng = np.random.default_rng(seed)
    code = codes.load_code("a", "34", z)
    lines = [f"duplex {count}"]
    writes = [(CT_WSEL, 0), (CODE_BASE, code.rows | code.offset << 4)]
    lo = sum(code.order[i] << 4 * i for i in range(min(8, code.rows)))
    hi = sum(code.order[8 + i] << 4 * i for i in range(code.rows - 8))
    writes += [(CODE_BASE + 4, lo), (CODE_BASE + 8, hi)]
    for r in range(code.rows):
        for c in range(NUM_COLS):
            if code.shifts[r, c] >= 0:
                writes.append((CT_DATA + 256 * r + 4 * c, int(code.shifts[r, c])))
    entry = 1 | 0 << 1 | 0 << 2 | 8 << 6
    writes += [(MCS_SHADOW, entry), (MCS_SHADOW + 64, entry), (COMMIT, 3), (CTRL, 1)]
    lines += [f"w {a:x} {d:x}" for a, d in writes]

    info_w = 16 * z
    for index in range(count):
        info = rng.integers(0, 2, code.k).astype(np.uint8)
        tx, word = fixed.encode(code, info, 0, False, check=True)
        llrs = np.where(word == 1, -LLR_MAX, LLR_MAX) & ((1 << LLR_W) - 1)
        bits = ((llrs[:, None] >> np.arange(LLR_W)) & 1).astype(np.uint8).ravel()
        lines.append(f"frame {index}")
        beat_bits = 8 * z * LLR_W
        lines += [f"llr {hex_bits(bits[b * beat_bits:(b + 1) * beat_bits])}" for b in range(5)]
        for b in range((code.k + info_w - 1) // info_w):
            chunk = np.zeros(info_w, np.uint8)
            part = info[b * info_w:(b + 1) * info_w]
            chunk[:part.size] = part
            keep = np.zeros(2 * z, np.uint8)
            keep[:(part.size + 7) // 8] = 1
            lines.append(f"info {hex_bits(keep)} {hex_bits(chunk)}")
        lines += [f"cw {hex_bits(tx[b * 8 * z:(b + 1) * 8 * z])}" for b in range(5)]
    lines.append("end")
    path = out_dir / "duplex.vec"
    path.write_text("\n".join(lines) + "\n")
    print(f"{path}: {count} frames each way")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--z", type=int, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sets", nargs="*", default=list(SETS))
    parser.add_argument("--duplex", type=int, default=0, help="frames of the TRX duplex run")
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    for number, name in enumerate(args.sets):
        make_set(name, SETS[name], args.z, args.seed * 1000 + args.z * 10 + number, args.out)
    if args.duplex:
        make_duplex(args.z, args.seed * 1000 + args.z * 10 + 9, args.out, args.duplex)


if __name__ == "__main__":
    main()
