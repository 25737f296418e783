import argparse
import math
import os
import sys
import time
import zlib
from multiprocessing import Pool

import numpy as np

from . import channel, fixed, floating
from .codes import load_code

TARGET_FER = 1e-2
MAX_GAP_DB = 0.3
CHUNK = 250
SCAN_FRAMES = 400


# Both decoders see the same noise, the fixed-point model on the quantized
# LLRs and the floating decoder on the exact ones.
def run_chunk(task):
    """Frame errors of both decoders for one chunk of frames at one point."""
    family, rate, z, ebn0, seed, count, scale, offset, iterations = task
    code = load_code(family, rate, z)
    words, llrs, quantized = channel.frames(code, count, ebn0, seed, scale)
    info = slice(0, code.k)

    fixed_out = fixed.decode_batch(code, quantized, iterations, True, offset=offset)
    fixed_err = np.any(fixed_out["words"][:, info] != words[:, info], axis=1)
    float_words, _ = floating.decode_batch(code, llrs, iterations, True)
    float_err = np.any(float_words[:, info] != words[:, info], axis=1)
    return (rate, ebn0, int(fixed_err.sum()), int(float_err.sum()),
            int(fixed_out["iterations"].sum()), count)


def measure(pool, args, rate, points, frames):
    """FER of both decoders at every point, frames per point."""
    tasks = []
    for ebn0 in points:
        for start in range(0, frames, CHUNK):
            key = f"{rate} {ebn0:.2f} {start} {args.seed}".encode()
            tasks.append((args.family, rate, args.z, ebn0, zlib.crc32(key),
                          min(CHUNK, frames - start), args.scale, args.offset,
                          args.iterations))
    totals = {p: [0, 0, 0, 0] for p in points}
    for _, ebn0, fe, se, it, n in pool.imap_unordered(run_chunk, tasks):
        t = totals[ebn0]
        t[0] += fe
        t[1] += se
        t[2] += it
        t[3] += n
    return {p: (t[0] / t[3], t[1] / t[3], t[2] / t[3]) for p, t in totals.items()}


def crossing(points, fers):
    """Eb/N0 where the FER falls through the target, interpolated in log FER."""
    for (p0, f0), (p1, f1) in zip(zip(points, fers), zip(points[1:], fers[1:])):
        if f0 > TARGET_FER >= f1:
            if f1 == 0:
                return None
            t = (math.log10(f0) - math.log10(TARGET_FER)) / (math.log10(f0) - math.log10(f1))
            return p0 + t * (p1 - p0)
    return None


def grid(low, high, step):
    count = int(round((high - low) / step))
    return [round(low + i * step, 2) for i in range(count + 1)]


def fine_grid(coarse, fers, step):
    """Grid from the last coarse point above FER 0.1 to the next one below 1e-3."""
    above = [p for p, f in zip(coarse, fers) if f > 0.1]
    below = [p for p, f in zip(coarse, fers) if f < 1e-3]
    low = max(above) if above else coarse[0]
    high = min([p for p in below if p > low], default=coarse[-1])
    return grid(low, high, step)


def curve_parser(module, description):
    """Options shared by the curve runs of make model."""
    parser = argparse.ArgumentParser(prog=f"python3 -m btn_model.{module}",
                                     description=description)
    parser.add_argument("--rates", default="34,910")
    parser.add_argument("--family", default="a")
    parser.add_argument("--z", type=int, default=64)
    parser.add_argument("--frames", type=int, default=5000)
    parser.add_argument("--iterations", type=int, default=8)
    parser.add_argument("--scale", type=float, default=channel.SCALE)
    parser.add_argument("--step", type=float, default=0.1)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--workers", type=int, default=min(8, os.cpu_count() or 1))
    return parser


def main(argv=None):
    parser = curve_parser("accuracy", "Fixed-point model against floating sum-product at FER 1e-2.")
    parser.add_argument("--offset", type=int, default=None,
                        help="min-sum offset instead of the code's own")
    args = parser.parse_args(argv)

    started = time.time()
    results = []
    with Pool(args.workers) as pool:
        for rate in args.rates.split(","):
            # Coarse scan to place the fine grid
            coarse = grid(0.0, 6.0, 0.25)
            scan = measure(pool, args, rate, coarse, SCAN_FRAMES)
            points = fine_grid(coarse, [max(scan[p][:2]) for p in coarse], args.step)
            fine = measure(pool, args, rate, points, args.frames)

            print(f"rate {rate}, {args.frames} frames a point, scale {args.scale}, "
                  f"offset {'code' if args.offset is None else args.offset}")
            print("  Eb/N0 dB   FER fixed   FER float   mean iter fixed")
            for p in points:
                print(f"  {p:8.2f}   {fine[p][0]:9.4f}   {fine[p][1]:9.4f}   {fine[p][2]:6.2f}")
            at_fixed = crossing(points, [fine[p][0] for p in points])
            at_float = crossing(points, [fine[p][1] for p in points])
            results.append((rate, at_fixed, at_float))
            sys.stdout.flush()

    print()
    print("rate   fixed dB   float dB   gap dB   result")
    failed = False
    for rate, at_fixed, at_float in results:
        if at_fixed is None or at_float is None:
            print(f"{rate:5s}  no FER {TARGET_FER} crossing found   FAIL")
            failed = True
            continue
        gap = at_fixed - at_float
        verdict = "PASS" if gap <= MAX_GAP_DB else "FAIL"
        failed |= verdict == "FAIL"
        print(f"{rate:5s}  {at_fixed:8.2f}   {at_float:8.2f}   {gap:6.2f}   {verdict}")
    print(f"run time {time.time() - started:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
