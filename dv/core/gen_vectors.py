#!/usr/bin/env python3

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from btn_model import codes, fixed, channel  # noqa: E402

NUM_COLS = 40
COLS_PER_BEAT = 16
LLR_W = 5
SHIFT_W = 6
LAYER_W = 4
BEATS = 3
RATE_NAMES = ("34", "45", "78", "910")

# Eb/N0 in dB near the middle of each rate's waterfall, so that the number
# of iterations varies from frame to frame
MID_EBN0 = {"34": 3.0, "45": 3.3, "78": 3.9, "910": 4.2}

ALL_CODES = [(family, rate) for family in ("a", "b") for rate in RATE_NAMES]
ALL_CODES += [("w3", "910"), ("sparse", "34")]

# Frame counts are (Z = 16, Z = 64)
SETS = {
    "rates": dict(
        frames=(320, 100), codes=[("a", r) for r in RATE_NAMES], cycle=True,
        kinds={"awgn": 0.85, "clean": 0.15}, early_term=0.75,
        max_iter=(8, 8), shorten=0.0, punct=0.0,
        unload_delay=0, load_gap=0, limit_mode=0, junk_order=0, resets=0),
    "match": dict(
        frames=(400, 100), codes=ALL_CODES[:8], cycle=False,
        kinds={"awgn": 0.7, "clean": 0.3}, early_term=0.6,
        max_iter=(1, 8), shorten=0.6, punct=0.5,
        unload_delay=12, load_gap=2, limit_mode=0, junk_order=0, resets=0),
    "limit": dict(
        frames=(320, 80), codes=ALL_CODES[:8], cycle=False,
        kinds={"awgn": 0.9, "clean": 0.1}, early_term=0.5,
        max_iter=(3, 8), shorten=0.3, punct=0.3, ebn0_shift=-0.4,
        unload_delay=6, load_gap=1, limit_mode=1, junk_order=0, resets=0),
    "corner": dict(
        frames=(128, 48), codes=ALL_CODES, cycle=False,
        kinds={"erasure": 0.35, "saturated": 0.35, "awgn": 0.3},
        early_term=0.5, max_iter=(1, 8), shorten=0.3, punct=0.3,
        unload_delay=4, load_gap=0, limit_mode=0, junk_order=0, resets=0),
    "special": dict(
        frames=(240, 80), codes=[("w3", "910"), ("sparse", "34")], cycle=True,
        kinds={"awgn": 0.7, "clean": 0.3}, early_term=0.6,
        max_iter=(4, 8), shorten=0.3, punct=0.3,
        unload_delay=3, load_gap=0, limit_mode=0, junk_order=0, resets=0),
    "reset": dict(
        frames=(240, 60), codes=ALL_CODES[:8], cycle=False,
        kinds={"awgn": 0.8, "clean": 0.2}, early_term=0.5,
        max_iter=(2, 8), shorten=0.3, punct=0.3,
        unload_delay=8, load_gap=0, limit_mode=0, junk_order=0, resets=4),
    "random": dict(
        frames=(600, 120), codes=ALL_CODES, cycle=False,
        kinds={"awgn": 0.75, "clean": 0.15, "erasure": 0.05, "saturated": 0.05},
        early_term=0.6, max_iter=(1, 8), shorten=0.4, punct=0.4,
        unload_delay=30, load_gap=6, limit_mode=2, junk_order=1, resets=0),
    "clamp": dict(
        frames=(40, 20), codes=ALL_CODES, cycle=True,
        kinds={"ones": 0.8, "clean": 0.2}, early_term=0.0,
        max_iter=(8, 8), shorten=0.0, punct=0.3,
        unload_delay=0, load_gap=0, limit_mode=0, junk_order=0, resets=0),
    # Back-to-back frames of two codes, where the last layer of each shares
    # columns with the first layer of the other at other shifts. The bench
    # changes the limit in the P4 cycle of last layers (limit mode 3).
    "turn": dict(
        frames=(240, 60), codes=None, cycle=True,
        kinds={"awgn": 0.8, "clean": 0.2}, early_term=1.0,
        max_iter=(3, 8), shorten=0.2, punct=0.2,
        unload_delay=0, load_gap=0, limit_mode=3, junk_order=0, resets=0),
    # Groups that run 8, 7, 6 and 5 iterations, placed by the bench so that
    # they stop in consecutive owned cycles, with every unload held back.
    "queue": dict(
        frames=(16, 8), codes=[("a", "910")], cycle=True,
        kinds={"awgn": 0.7, "clean": 0.3}, early_term=0.0,
        max_iter=(8, 8), iter_pattern=(8, 7, 6, 5), shorten=0.0, punct=0.0,
        unload_delay=12, load_gap=0, limit_mode=0, junk_order=0, resets=0),
}


def pack(values, width):
    """Little-endian packing of unsigned fields of the given width."""
    values = np.asarray(values, dtype=np.int64) & ((1 << width) - 1)
    bits = ((values[:, None] >> np.arange(width)) & 1).astype(np.uint8).ravel()
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def hex_word(value, bits):
    return format(value, "0{}x".format((bits + 3) // 4))


def row_word(code, row, rng):
    """row_t of one row: {mask[39:0], shift[39:0][5:0]}, junk shifts where absent."""
    shifts = code.shifts[row]
    present = shifts >= 0
    fields = np.where(present, shifts, rng.integers(0, 1 << SHIFT_W, NUM_COLS))
    return (pack(present, 1) << (NUM_COLS * SHIFT_W)) | pack(fields, SHIFT_W)


def order_word(code):
    return sum(int(row) << (LAYER_W * layer) for layer, row in enumerate(code.order))


def beats(values, z, width):
    span = COLS_PER_BEAT * z
    return [pack(values[b * span:(b + 1) * span], width) for b in range(BEATS)]


def channel_llrs(code, kind, shorten, punct, ebn0, rng):
    """Transmitted LLRs of one frame, N = 40Z - S - P of them."""
    count = fixed.tx_positions(code, shorten, punct).size
    if kind == "erasure":
        return np.zeros(count, np.int64)
    if kind == "saturated":
        return np.where(rng.integers(0, 2, count) == 1, -15, 15)
    if kind == "ones":
        tx_bits, _ = fixed.encode(code, np.ones(code.k - shorten, np.uint8), shorten, punct)
        return np.where(tx_bits == 1, -15, 15)
    info = rng.integers(0, 2, code.k - shorten, dtype=np.uint8)
    tx_bits, _ = fixed.encode(code, info, shorten, punct)
    if kind == "clean":
        magnitude = int(rng.choice([3, 8, 15]))
        return np.where(tx_bits == 1, -magnitude, magnitude)
    rate = (code.k - shorten) / count
    return channel.quantize(channel.transmit(tx_bits, ebn0, rate, rng))


def choose(rng, table):
    names = list(table)
    weights = np.array([table[n] for n in names], dtype=float)
    return names[rng.choice(len(names), p=weights / weights.sum())]


def turn_pair(z):
    """Two codes whose last and first layers meet on the most columns at other shifts."""
    loaded = {key: codes.load_code(key[0], key[1], z) for key in ALL_CODES}

    def clashes(first, second):
        last_row = first.shifts[first.order[first.rows - 1]]
        first_row = second.shifts[second.order[0]]
        return int(np.count_nonzero((last_row >= 0) & (first_row >= 0) & (last_row != first_row)))

    pairs = [(min(clashes(loaded[a], loaded[b]), clashes(loaded[b], loaded[a])), a, b)
             for a in ALL_CODES for b in ALL_CODES if a < b]
    best = max(pairs)
    if best[0] == 0:
        raise SystemExit("no code pair shares columns across a frame boundary")
    return [best[1], best[2]]


def make_set(name, spec, z, seed, out_dir):
    rng = np.random.default_rng(seed)
    count = spec["frames"][0 if z <= 16 else 1]
    if spec["codes"] is None:
        spec = dict(spec, codes=turn_pair(z))
    loaded = {key: codes.load_code(key[0], key[1], z) for key in spec["codes"]}
    lines = ["set {} {} {} {} {} {} {}".format(
        name, count, spec["unload_delay"], spec["load_gap"], spec["limit_mode"],
        spec["junk_order"], spec["resets"])]
    iterations = []

    for index in range(count):
        if spec["cycle"]:
            key = spec["codes"][index % len(spec["codes"])]
        else:
            key = spec["codes"][rng.integers(len(spec["codes"]))]
        code = loaded[key]
        kind = choose(rng, spec["kinds"])
        stream = int(rng.integers(2))
        early_term = bool(rng.random() < spec["early_term"])
        low, high = spec["max_iter"]
        max_iter = int(rng.integers(low, high + 1))
        if "iter_pattern" in spec:
            max_iter = spec["iter_pattern"][index % len(spec["iter_pattern"])]
        shorten = 0
        if rng.random() < spec["shorten"]:
            shorten = 16 * z if rng.random() < 0.25 else 8 * int(rng.integers(1, 2 * z + 1))
        punct = bool(rng.random() < spec["punct"])
        if kind == "erasure":
            shorten = 0
        ebn0 = MID_EBN0[key[1]] + spec.get("ebn0_shift", 0.0) + rng.uniform(-0.4, 0.4)

        tx = channel_llrs(code, kind, shorten, punct, ebn0, rng)
        frame = fixed.insert(code, tx, shorten, punct)
        result = fixed.decode(code, frame, max_iter, early_term, shorten, punct)
        if kind in ("erasure", "saturated"):
            if result.iterations != max_iter or result.parity_ok:
                raise SystemExit(f"{name} frame {index}: {kind} frame did not run to its cap")
        iterations.append(result.iterations)

        out_bits = code.k - shorten
        lines.append("frame {} {} {} {} {} {} {} {} {} {} {} {}".format(
            index, ALL_CODES.index(key), stream, code.rows, code.offset,
            hex_word(order_word(code), LAYER_W * 10), max_iter, int(early_term),
            int(punct), shorten, out_bits, len(result.history)))
        for row in range(code.rows):
            lines.append("row " + hex_word(row_word(code, row, rng), NUM_COLS * (SHIFT_W + 1)))
        llr_bits = COLS_PER_BEAT * z * LLR_W
        lines.append("llr " + " ".join(hex_word(v, llr_bits) for v in beats(frame, z, LLR_W)))
        for n, record in enumerate(result.history, start=1):
            words = beats(record.word, z, 1)
            lines.append("iter {} {} {} {}".format(
                n, int(record.clean), record.flips,
                " ".join(hex_word(v, COLS_PER_BEAT * z) for v in words)))

    path = out_dir / f"{name}.vec"
    path.write_text("\n".join(lines) + "\n")
    its = np.array(iterations)
    print(f"{path}: {count} frames, model iterations mean {its.mean():.2f}, "
          f"{np.count_nonzero(its < 8)} below 8")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--z", type=int, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sets", nargs="*", default=list(SETS))
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    for number, name in enumerate(args.sets):
        make_set(name, SETS[name], args.z, args.seed * 1000 + args.z * 10 + number, args.out)


if __name__ == "__main__":
    main()
