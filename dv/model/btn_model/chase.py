import sys
import time
import zlib
from multiprocessing import Pool

import numpy as np

from . import channel, fixed, harq
from .accuracy import CHUNK, SCAN_FRAMES, TARGET_FER, crossing, curve_parser, fine_grid, grid
from .codes import load_code

CURVES = ("one", "two")


# The single-transmission curve decodes the first transmission of the same
# chunk seed, so both curves share that noise at every point.
def run_chunk(task):
    """Frame errors of one curve for one chunk of frames at one point."""
    family, rate, z, ebn0, seed, count, scale, iterations, curve = task
    code = load_code(family, rate, z)
    words, _, first = channel.frames(code, count, ebn0, seed, scale)
    llrs = first
    if curve == "two":
        rng = np.random.default_rng([seed, 1])
        second = channel.transmit(words, ebn0, code.k / code.n, rng)
        llrs = harq.combine(first, channel.quantize(second, scale))

    out = fixed.decode_batch(code, llrs, iterations, True)
    errors = np.any(out["words"][:, :code.k] != words[:, :code.k], axis=1)
    return ebn0, int(errors.sum()), int(out["iterations"].sum()), count


def measure(imap, args, rate, curve, points, frames):
    """FER and mean iteration count of one curve at every point."""
    tasks = []
    for ebn0 in points:
        for start in range(0, frames, CHUNK):
            key = f"{rate} {ebn0:.2f} {start} {args.seed}".encode()
            tasks.append((args.family, rate, args.z, ebn0, zlib.crc32(key),
                          min(CHUNK, frames - start), args.scale, args.iterations,
                          curve))
    totals = {p: [0, 0, 0] for p in points}
    for ebn0, errors, iterations, count in imap(run_chunk, tasks):
        t = totals[ebn0]
        t[0] += errors
        t[1] += iterations
        t[2] += count
    return {p: (t[0] / t[2], t[1] / t[2]) for p, t in totals.items()}


def run(imap, args):
    results = []
    for rate in args.rates.split(","):
        at = {}
        for curve in CURVES:
            coarse = grid(-3.0, 6.0, 0.25)
            scan = measure(imap, args, rate, curve, coarse, SCAN_FRAMES)
            points = fine_grid(coarse, [scan[p][0] for p in coarse], args.step)
            fine = measure(imap, args, rate, curve, points, args.frames)

            print(f"rate {rate}, {curve} transmission{'s' if curve == 'two' else ''}, "
                  f"{args.frames} frames a point, scale {args.scale}")
            print("  Eb/N0 dB   FER         mean iter")
            for p in points:
                print(f"  {p:8.2f}   {fine[p][0]:9.4f}   {fine[p][1]:6.2f}")
            at[curve] = crossing(points, [fine[p][0] for p in points])
            sys.stdout.flush()
        results.append((rate, at["one"], at["two"]))
    return results


def main(argv=None):
    parser = curve_parser("chase", "Chase combining gain of two transmissions at FER 1e-2.")
    args = parser.parse_args(argv)

    started = time.time()
    if args.workers > 1:
        with Pool(args.workers) as pool:
            results = run(pool.imap_unordered, args)
    else:
        results = run(map, args)

    print()
    print("rate   one tx dB   two tx dB   gain dB")
    failed = False
    for rate, one, two in results:
        if one is None or two is None:
            print(f"{rate:5s}  no FER {TARGET_FER} crossing found   FAIL")
            failed = True
            continue
        print(f"{rate:5s}  {one:9.2f}   {two:9.2f}   {one - two:7.2f}")
    print(f"run time {time.time() - started:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
