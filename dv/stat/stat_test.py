"""Statistics unit test: stimulus, reference counts and the check of the simulator log."""

import argparse
import pathlib
import random
import subprocess
import sys

STREAMS = 2
ENTRIES = 16
COUNTERS = 13
FH_COUNTERS = 16  # btn_fh adds COMBINED, COMBINED_FAIL and MISS
FRAMES, PARITY_FAIL, CORRECTED, GOV_CUT, BACKPRESSURE, ITER_BASE = 0, 1, 2, 3, 4, 5
COMBINED, COMBINED_FAIL, MISS = 13, 14, 15
HARQ_STREAM = 0
BUILD_SEEDS = {"trx": 0, "rx2": 1, "fh": 64}  # added to twice the seed
MASK32 = (1 << 32) - 1
MASK16 = (1 << 16) - 1
READ_CYCLES = 4  # request, issue, data, acknowledge and the free cycle, rounded up
DRAIN_CYCLES = 20  # no new beats or frames at the end, so the testbench can stop the sources
WIN_DONE_LATENCY = 1  # o_win_done, counted from the cycle of the last egress beat
WIN_MEAN_LATENCY = 2  # first cycle in which WIN_MEAN shows the window
MAX_READ_WAIT = 4  # cycles from the read request to its acknowledge


def status_word(stream, entry, flips, iterations, parity_ok, gov_cut, len_err, harq=0):
    return (stream | entry << 1 | flips << 5 | iterations << 17 | parity_ok << 21
            | gov_cut << 22 | len_err << 23 | harq << 24)


def harq_word(process, combined, miss, count):
    return process | combined << 4 | miss << 5 | count << 6


def read_counters(fh):
    return FH_COUNTERS if fh else COUNTERS


def reads_per_window(fh):
    return STREAMS * ENTRIES * read_counters(fh)


# STIMULUS

class InputPort:
    """A source and the port's TREADY, following the AXI rules and the abort rule."""

    def __init__(self, rng, entries):
        self.rng = rng
        self.entries = entries
        self.beat = None  # (last, entry) offered and not yet accepted
        self.left = 0  # beats of the source's frame still to send
        self.entry = 0
        self.in_frame = False  # the port's view

    def step(self, mode, abort):
        rng = self.rng
        if self.beat is None and mode != "drain":
            offer = {"burst": True, "stall": True, "flood": True, "flood_stall": True,
                     "random": rng.random() < 0.7}[mode]
            if offer:
                if self.left == 0:
                    lengths = {"random": [1, 1, 2, 3, 5], "flood": [1] * 7 + [2],
                               "flood_stall": [1] * 7 + [2]}.get(mode, [1])
                    self.left = rng.choice(lengths)
                    self.entry = rng.choice(self.entries)
                self.left -= 1
                self.beat = (int(self.left == 0), self.entry)
        valid = self.beat is not None
        ready = {"burst": True, "stall": rng.random() < 0.5, "random": rng.random() < 0.6,
                 "flood": True, "flood_stall": rng.random() < 0.5, "drain": True}[mode]
        closing = abort and self.in_frame
        if closing:
            # The port holds TREADY low in the cycle that closes a frame
            ready = False
            self.in_frame = False
        last, entry = self.beat if valid else (0, self.rng.choice(self.entries))
        if valid and ready:
            self.in_frame = not last
            self.beat = None
        return int(valid), int(ready), last, entry


class Egress:
    """Delivered frames: one beat a cycle in a burst, or frames of up to three beats with stalls."""

    def __init__(self, rng, rx2, entries, fh=False):
        self.rng = rng
        self.rx2 = rx2
        self.fh = fh
        self.entries = entries
        self.left = 0
        self.status = 0
        self.holding = False

    def new_status(self):
        rng = self.rng
        iterations = rng.randint(1, 8)
        parity_ok = int(rng.random() < 0.7)
        gov_cut = int(not parity_ok and iterations < 8 and rng.random() < 0.5)
        flips = rng.choice([0, rng.randint(0, 4095), 4095])
        stream = rng.randint(0, 1) if self.rx2 else 0
        entry = rng.choice(self.entries)
        len_err = int(rng.random() < 0.1)
        harq = 0
        if self.fh:
            # Fresh, combined and missed frames in about equal numbers
            kind = rng.choice(["fresh", "combined", "miss"])
            count = rng.randint(2, 3) if kind == "combined" else 1
            harq = harq_word(rng.randrange(16), int(kind == "combined"), int(kind == "miss"),
                             count)
        return status_word(stream, entry, flips, iterations, parity_ok, gov_cut, len_err, harq)

    def step(self, mode):
        rng = self.rng
        if mode == "drain":
            if self.left == 0:
                return 0, 1, 0, self.status
            mode = "burst"
        if not self.holding:
            if self.left == 0:
                self.left = 1 if mode == "burst" else rng.randint(1, 3)
                self.status = self.new_status()
            valid = mode == "burst" or rng.random() < 0.8
        else:
            valid = True
        ready = mode == "burst" or rng.random() < 0.6
        last = int(self.left == 1)
        if valid and ready:
            self.left -= 1
            self.holding = False
        else:
            self.holding = valid
        return int(valid), int(ready), last, self.status


def make_plan(rng, rx2, fh):
    """Phases, snapshots, window restarts and read windows."""
    phases = []
    cycle = 0
    snapshots = []
    restarts = {0: (2, 3)}
    reads = [5]
    gap = reads_per_window(fh) * READ_CYCLES + 40
    cycle = gap
    for round_index in range(6):
        narrow = round_index % 2 == 0
        burst = 700
        phases.append((cycle, cycle + burst, "burst", narrow))
        mid = cycle + burst // 2
        snapshots.append(mid)
        if round_index in (1, 4):
            # Two snapshots two cycles apart drop the short interval between them
            snapshots.append(mid + 2)
        if round_index == 2:
            restarts[mid - 100] = (0, 0)
        if round_index == 3:
            restarts[mid + 1] = (5, 1)
        if round_index == 5:
            restarts[mid - 3] = (12, 4)
        cycle += burst
        phases.append((cycle, cycle + 400, "random", narrow))
        cycle += 400
        snapshots.append(cycle - 1)
        reads.append(cycle + 1)
        cycle += gap
    for flood_index in range(2):
        # WORST UPDATE LOAD
        # The ports offer a frame every cycle, the egress delivers one every
        # cycle and the encoder ends one every three cycles. A read window
        # starts right after a snapshot in the middle.
        start = cycle
        length = 300 + gap + 400
        phases.append((start, start + length, "flood", flood_index == 0))
        snapshots.append(start + 300)
        reads.append(start + 301)
        later = start + 300 + gap + 60
        snapshots += [later, later + 2]
        restarts[start + 150] = (1, 0) if flood_index == 0 else (0, 3)
        cycle += length
        snapshots.append(cycle - 1)
        reads.append(cycle + 1)
        cycle += gap
    return phases, snapshots, restarts, reads, cycle


def generate(seed, rx2, stim_path, reads_path, fh=False):
    rng = random.Random(seed)
    phases, snapshots, restarts, reads, total = make_plan(rng, rx2, fh)
    narrow_entries = [3, 3, 3, 7]
    all_entries = list(range(ENTRIES))
    lines = []
    events = []
    ports = [InputPort(rng, all_entries), InputPort(rng, all_entries)]
    egress = Egress(rng, rx2, all_entries, fh)
    snapshot_set = set(snapshots)
    log2n = (2, 3)
    last_abort = -10
    next_cw = 0
    for cycle in range(total):
        mode, narrow = "random", False
        for start, end, phase_mode, phase_narrow in phases:
            if start <= cycle < end:
                mode, narrow = phase_mode, phase_narrow
        entries = narrow_entries if narrow else all_entries
        for port in ports:
            port.entries = entries
        egress.entries = entries
        if cycle >= total - DRAIN_CYCLES:
            mode = "drain"
        port_mode = {"burst": "stall", "random": "random", "drain": "drain",
                     "flood": "flood" if cycle % 40 < 30 else "flood_stall"}[mode]
        abort = [0, 0]
        if mode in ("random", "flood") and cycle - last_abort >= 2 and rng.random() < 0.05:
            abort = [int(rng.random() < 0.6), int(rng.random() < 0.6)]
            last_abort = cycle
        row = []
        port_rows = []
        for s, port in enumerate(ports):
            port_rows.append(port.step(port_mode, abort[s]))
        for s in range(STREAMS):
            row += list(port_rows[s]) + [abort[s]]
        if mode == "flood":
            out = egress.step("burst")
        else:
            out = egress.step(mode if mode != "burst" or cycle % 97 < 90 else "random")
        cw, cw_entry = 0, 0
        cw_chance = {"burst": 0.9, "flood": 1.0}.get(mode, 0.3)
        if not rx2 and mode != "drain" and cycle >= next_cw and rng.random() < cw_chance:
            cw, cw_entry = 1, rng.choice(entries)
            next_cw = cycle + 3
        restart = cycle in restarts
        if restart:
            log2n = restarts[cycle]
        row += [out[0], out[1], out[2], f"{out[3]:x}", cw, cw_entry, int(cycle in snapshot_set),
                int(restart), log2n[0], log2n[1]]
        lines.append(" ".join(str(x) for x in row))
        events.append((port_rows, abort, out, cw, cw_entry, cycle in snapshot_set, restart, log2n))
    stim_path.write_text("\n".join(lines) + "\n")
    reads_path.write_text("\n".join(str(r) for r in reads) + "\n")
    floods = [(start, end) for start, end, mode, _ in phases if mode == "flood"]
    return events, floods


# REFERENCE MODEL

class Reference:
    """Counts and windows from the specification, cycle by cycle."""

    def __init__(self, rx2, fh=False):
        self.rx2 = rx2
        self.fh = fh
        self.live = self.zero()
        self.intervals = [self.zero()]  # interval 0 is the all-zero view before a snapshot
        self.in_frame = [False, False]
        self.frame_entry = [0, 0]
        self.stalls = [0, 0]
        self.windows = [{"sum": 0, "frames": 0, "log2n": 0, "mean": 0, "count": 0}
                        for _ in range(STREAMS)]
        self.window_results = [[], []]
        self.updates = []  # RAM words written in the current cycle
        self.figures = {"updates": 0, "most_updates_in_a_cycle": 0,
                        "cycles_with_three_updates": 0, "longest_delivery_burst": 0,
                        "same_word_next_cycle": 0}
        self.now = 0
        self.burst = 0
        self.previous_words = set()

    def zero(self):
        counters = read_counters(self.fh)
        return [[[0] * counters for _ in range(ENTRIES)] for _ in range(STREAMS)]

    def add(self, stream, entry, counter, value):
        if value:
            self.updates.append((stream, entry, counter == BACKPRESSURE))
        row = self.live[stream][entry]
        row[counter] = (row[counter] + value) & MASK32

    def port(self, s, valid, ready, last, entry, abort):
        if abort and self.in_frame[s]:
            self.add(s, self.frame_entry[s], BACKPRESSURE, self.stalls[s])
            self.stalls[s] = 0
            self.in_frame[s] = False
        if valid and ready:
            if self.in_frame[s]:
                frame_entry = self.frame_entry[s]
            else:
                frame_entry = entry
                self.frame_entry[s] = entry
            if last:
                self.add(s, frame_entry, BACKPRESSURE, self.stalls[s])
                self.stalls[s] = 0
                self.in_frame[s] = False
            else:
                self.in_frame[s] = True
        elif valid:
            self.stalls[s] += 1

    def delivered(self, status):
        stream = status & 1
        entry = status >> 1 & 0xF
        flips = status >> 5 & 0xFFF
        iterations = status >> 17 & 0xF
        parity_ok = status >> 21 & 1
        gov_cut = status >> 22 & 1
        self.add(stream, entry, FRAMES, 1)
        self.add(stream, entry, PARITY_FAIL, 1 - parity_ok)
        self.add(stream, entry, CORRECTED, flips)
        self.add(stream, entry, GOV_CUT, gov_cut)
        self.add(stream, entry, ITER_BASE + iterations - 1, 1)
        combined = 0
        if self.fh and stream == HARQ_STREAM:
            combined = status >> 28 & 1
            self.add(stream, entry, COMBINED, combined)
            self.add(stream, entry, COMBINED_FAIL, combined & (1 - parity_ok))
            self.add(stream, entry, MISS, status >> 29 & 1)
        # A combined frame stays out of the window
        if (stream == 0 or self.rx2) and not combined:
            window = self.windows[stream]
            window["sum"] += iterations
            window["frames"] += 1
            if window["frames"] == 1 << window["log2n"]:
                window["mean"] = (window["sum"] << 8) >> window["log2n"]
                window["count"] = (window["count"] + 1) & MASK16
                self.window_results[stream].append((window["mean"], window["count"], self.now))
                window["sum"] = 0
                window["frames"] = 0

    def cycle(self, now, event):
        port_rows, abort, out, cw, cw_entry, snapshot, restart, log2n = event
        self.now = now
        self.updates = []
        if restart:
            for s in range(STREAMS):
                self.windows[s].update(sum=0, frames=0, log2n=log2n[s])
        for s in range(STREAMS):
            valid, ready, last, entry = port_rows[s]
            self.port(s, valid, ready, last, entry, abort[s])
        valid, ready, last, status = out
        if valid and ready and last:
            self.delivered(status)
        if cw:
            self.add(1, cw_entry, FRAMES, 1)
        if snapshot:
            self.intervals.append(self.live)
            self.live = self.zero()
        self.count_rates(valid and ready and last)

    def count_rates(self, delivered):
        figures = self.figures
        words = set(self.updates)
        figures["updates"] += len(words)
        figures["most_updates_in_a_cycle"] = max(figures["most_updates_in_a_cycle"], len(words))
        figures["cycles_with_three_updates"] += len(words) >= 3
        figures["same_word_next_cycle"] += len(words & self.previous_words)
        self.previous_words = words
        self.burst = self.burst + 1 if delivered else 0
        figures["longest_delivery_burst"] = max(figures["longest_delivery_burst"], self.burst)


# CHECK

def check(events, floods, log_path, rx2, fh=False):
    model = Reference(rx2, fh)
    for now, event in enumerate(events):
        model.cycle(now, event)
    snapshot_cycles = [c for c, e in enumerate(events) if e[5]]
    failures = []
    reads = 0
    nonzero = 0
    loaded_reads = 0
    longest_wait = 0
    window_seen = [[], []]
    done_seen = [[], []]
    final = {}
    window_starts = {}
    ended = None
    for line in log_path.read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        kind, values = fields[0], [int(x) for x in fields[1:]]
        if kind == "S":
            window_starts[values[0]] = values[1]
        elif kind == "R":
            window, stream, entry, counter, value, cycle, requested = values
            start = window_starts[window]
            before = sum(1 for c in snapshot_cycles if c < start)
            if sum(1 for c in snapshot_cycles if c < cycle) != before:
                failures.append(f"read window {window} overlaps a snapshot at cycle {cycle}")
                continue
            expected = model.intervals[before][stream][entry][counter]
            reads += 1
            nonzero += expected != 0
            loaded_reads += any(first <= cycle < last for first, last in floods)
            longest_wait = max(longest_wait, cycle - requested)
            if value != expected:
                failures.append(f"interval {before} stream {stream} entry {entry} counter "
                                f"{counter}: read {value}, expected {expected}")
            if cycle - requested > MAX_READ_WAIT:
                failures.append(f"read at cycle {requested} acknowledged after "
                                f"{cycle - requested} cycles")
        elif kind == "X":
            failures.append(f"read acknowledge without a request at cycle {values[0]}")
        elif kind == "W":
            window_seen[values[0]].append(tuple(values[1:]))
        elif kind == "D":
            done_seen[values[0]].append(values[1])
        elif kind == "F":
            final[values[0]] = (values[1], values[2])
        elif kind == "E":
            ended = values
    if ended is None:
        failures.append("the simulation log has no end line")
    elif ended[1]:
        failures.append("the last read window did not finish")
    expected_reads = reads_per_window(fh) * len(window_starts)
    if reads != expected_reads or len(window_starts) < 2:
        failures.append(f"{reads} reads checked in {len(window_starts)} windows, "
                        f"expected {expected_reads}")
    for s in range(STREAMS):
        # Each window shows at a fixed latency from the last egress beat of its last frame
        expected = [(mean, count, cycle + WIN_MEAN_LATENCY)
                    for mean, count, cycle in model.window_results[s]]
        if window_seen[s] != expected:
            wrong = [(seen, want) for seen, want in zip(window_seen[s], expected) if seen != want]
            failures.append(f"stream {s} windows (mean, count, cycle seen): first difference "
                            f"{wrong[:1]}, {len(window_seen[s])} seen against {len(expected)}")
        expected_done = [cycle + WIN_DONE_LATENCY for _, _, cycle in model.window_results[s]]
        if done_seen[s] != expected_done:
            failures.append(f"stream {s} window done pulses {done_seen[s][:4]}..., expected "
                            f"{expected_done[:4]}... ({len(done_seen[s])} against "
                            f"{len(expected_done)})")
        last = model.window_results[s][-1][:2] if model.window_results[s] else (0, 0)
        if final.get(s) != last:
            failures.append(f"stream {s} final window output {final.get(s)}, expected {last}")
    figures = {"reads": reads, "reads_under_load": loaded_reads, "longest_read_wait": longest_wait,
               "nonzero_reads": nonzero, "snapshots": len(snapshot_cycles),
               "windows0": len(window_seen[0]), "windows1": len(window_seen[1])}
    figures.update(model.figures)
    return failures, figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", required=True, type=pathlib.Path)
    parser.add_argument("--sim", action="append", required=True,
                        help="build=binary, for example trx=path/to/Vbtn_stat_tb")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3])
    args = parser.parse_args()
    passed = failed = 0
    for sim in args.sim:
        build, binary = sim.split("=", 1)
        rx2 = build == "rx2"
        fh = build == "fh"
        for seed in args.seeds:
            name = f"{build}_seed{seed}"
            folder = args.build_dir / name
            folder.mkdir(parents=True, exist_ok=True)
            stim, reads, log = folder / "stim.txt", folder / "reads.txt", folder / "sim.log"
            events, floods = generate(seed * 2 + BUILD_SEEDS[build], rx2, stim, reads, fh)
            log.unlink(missing_ok=True)
            run = subprocess.run([binary, f"+stim={stim}", f"+reads={reads}", f"+log={log}",
                                  "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                                 capture_output=True, text=True)
            (folder / "run.out").write_text(run.stdout + run.stderr)
            if run.returncode != 0 or not log.exists():
                failures, figures = [f"simulator exit {run.returncode}, see {folder}/run.out"], {}
            else:
                failures, figures = check(events, floods, log, rx2, fh)
            if failures:
                failed += 1
                print(f"FAIL {name}")
                for failure in failures[:10]:
                    print(f"  {failure}")
            else:
                passed += 1
                print(f"PASS {name} " + " ".join(f"{k}={v}" for k, v in figures.items()))
    print(f"stat: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
