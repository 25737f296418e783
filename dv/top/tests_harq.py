import numpy as np

from gen_top import (COMMIT_STS, CORE_PARK, GOV_THR, HARQ_FLUSH, HARQ_VALID, HDR_DROP, ID,
                     ING_ABORT, IRQ_ENABLE, IRQ_STATUS, LBUF_OCC, LEN_ERR, MCS_SHADOW, STAT_SNAP,
                     WIN_CFG, WIN_MEAN, Entry, channel, codes, fixed, harq, mcs_word, stat_addr,
                     stats)

MISS_BIT = 1 << 8
BUILD_FH = 2
PROCESSES = harq.PROCESSES
ALL_PROCESSES = (1 << PROCESSES) - 1
LENGTH_ERRORS = ("early", "late", "keep_mid", "keep_last", "keep_extra", "abort")
# Cycles from the last egress beat of a window to WIN_MEAN showing it
WIN_MEAN_LATENCY = 3
INVALID_ENTRY = 15


# SETUP

def governor_off(tb):
    for s in range(2):
        tb.write(GOV_THR[s], 0)


def load(tb, bank, codes_by_index):
    tb.open(bank)
    for n, (family, rate) in codes_by_index.items():
        tb.load(bank, n, codes.load_code(family, rate, tb.z))
    tb.close()


def set_entry(tb, entry, word):
    tb.write(MCS_SHADOW + 4 * entry, word)
    tb.shadow[0][entry] = word


def harq_setup(tb, et=True):
    """Two banks, and entries in groups that share bank, code and S.

    Entries 0, 1 and 9 share one identity, as do 3 and 4, so a frame on any
    of them combines with a frame on another.
    """
    z = tb.z
    governor_off(tb)
    load(tb, 0, {0: ("a", "34"), 1: ("a", "45"), 2: ("a", "78"), 3: ("a", "910")})
    load(tb, 1, {0: ("b", "34"), 1: ("b", "910")})
    table = {
        0: mcs_word(0, 0),
        1: mcs_word(0, 0, punct=True),
        2: mcs_word(0, 1),
        3: mcs_word(0, 0, shorten=8 * z),
        4: mcs_word(0, 0, shorten=8 * z, punct=True, max_iter=6),
        5: mcs_word(0, 3),
        6: mcs_word(1, 0),
        7: mcs_word(1, 1, punct=True),
        8: mcs_word(0, 2, shorten=16 * z),
        9: mcs_word(0, 0, max_iter=2),
        10: mcs_word(0, 1, shorten=16 * z, punct=True),
        11: mcs_word(0, 0, shorten=16 * z),
    }
    for entry, word in table.items():
        set_entry(tb, entry, word)
    tb.commit(0)
    tb.set_ctrl(et)


def identity(tb, entry):
    ent = Entry(tb.active[0][entry])
    return (ent.bank, ent.code, ent.shorten) if ent.valid else None


def same_identity(tb, entry):
    """Valid entries with the bank, code and S of the given one."""
    wanted = identity(tb, entry)
    return [e for e in range(16) if identity(tb, e) == wanted]


# FRAMES

class Sender:
    """Frames of stream 0 that carry one codeword per process across its retransmissions."""

    def __init__(self, tb):
        self.tb = tb
        self.words = {}

    def codeword(self, process, entry, retx):
        tb = self.tb
        code, ent = tb.lookup(0, entry)
        key = (ent.bank, ent.code, ent.shorten)
        held = self.words.get(process)
        if retx and held is not None and held[0] == key:
            return code, ent, held[1]
        info = tb.rng.integers(0, 2, code.k, dtype=np.uint8)
        info[code.k - ent.shorten:] = 0
        word = fixed.encode_batch(code, info[None, :])[0]
        self.words[process] = (key, word)
        return code, ent, word

    def llrs(self, process, entry, retx, ebn0):
        code, ent, word = self.codeword(process, entry, retx)
        bits = word[fixed.tx_positions(code, ent.shorten, ent.punct)]
        if ebn0 is None:
            return np.where(bits == 1, -16, 15)
        rate = (code.k - ent.shorten) / bits.size
        raw = channel.transmit(bits, ebn0, rate, self.tb.rng)
        return np.rint(np.clip(channel.SCALE * raw, -16, 15)).astype(np.int64)

    def send(self, process, entry, retx, ebn0=3.0, **options):
        """One frame, clean when ebn0 is None."""
        llrs = self.llrs(process, entry, retx, ebn0)
        return self.tb.frame(0, entry, llrs=llrs, process=process, retx=retx, **options)

    def signs(self, process, entry, retx):
        """+1 for a 0 bit and -1 for a 1 bit of the transmitted positions."""
        code, ent, word = self.codeword(process, entry, retx)
        bits = word[fixed.tx_positions(code, ent.shorten, ent.punct)]
        return np.where(bits == 1, -1, 1)


# DECISIONS

def decisions(tb, start):
    """HARQ words of the stream 0 frames expected from index start on."""
    words = []
    for line in tb.exp[0]:
        if line.startswith("X "):
            fields = line.split()
            if int(fields[1]) >= start:
                words.append(int(fields[3], 16) >> 24)
    return words


def kind(word):
    if word >> 4 & 1:
        return "combined"
    return "miss" if word >> 5 & 1 else "fresh"


def expect_kinds(tb, start, kinds):
    """The model must decide the frames as the test intends, or the stimulus is wrong."""
    seen = [kind(w) for w in decisions(tb, start)]
    if seen != list(kinds):
        raise ValueError(f"frames from {start} decided {seen}, the test intends {list(kinds)}")


def miss_irq(tb, missed):
    tb.read(IRQ_STATUS, MISS_BIT if missed else 0, MISS_BIT)
    if missed:
        tb.write(IRQ_STATUS, MISS_BIT)
        tb.read(IRQ_STATUS, 0, MISS_BIT)


def step(tb, start, kinds):
    """Frames from start sent, then HARQ_VALID and the miss cause against the model."""
    tb.wait_sent(0)
    expect_kinds(tb, start, kinds)
    tb.read_harq_valid()
    miss_irq(tb, "miss" in kinds)


def delivered(tb, phase=None):
    """(status, HARQ word) of every expected stream 0 frame in delivery order."""
    frames = []
    for line in tb.exp[0]:
        if line.startswith("X "):
            fields = line.split()
            if phase is None or int(fields[2]) == phase:
                value = int(fields[3], 16)
                frames.append((value & 0xFFFFFF, value >> 24))
    return frames


def fh_id(tb):
    return 0xB7 | BUILD_FH << 8 | tb.z << 12 | tb.cores << 20 | 4 << 28


# TESTS

def t_harq_fresh_combined(tb):
    """Fresh and combined frames, and a miss for every cause."""
    harq_setup(tb)
    tb.backpressure(70, 0, 0)
    send = Sender(tb)
    tb.read(HARQ_VALID, 0)
    tb.read(IRQ_STATUS, 0, MISS_BIT)
    tb.write(IRQ_ENABLE, MISS_BIT)
    tb.read(IRQ_ENABLE, MISS_BIT)

    tb.note("fresh, then combined up to a saturated count")
    start = tb.exp_count[0]
    send.send(0, 0, False, 2.5)
    step(tb, start, ["fresh"])
    start = tb.exp_count[0]
    for _ in range(3):
        send.send(0, 0, True, 2.0)
    step(tb, start, ["combined"] * 3)
    tb.cmd("IRQ 0")

    tb.note("a decoded frame keeps its process")
    start = tb.exp_count[0]
    send.send(0, 9, True, None)
    send.send(0, 1, True, 3.0)
    step(tb, start, ["combined"] * 2)

    tb.note("miss on a process never written")
    start = tb.exp_count[0]
    send.send(1, 0, True, 3.0)
    tb.wait_sent(0)
    tb.cmd("IRQ 1")
    step(tb, start, ["miss"])
    tb.cmd("IRQ 0")
    start = tb.exp_count[0]
    send.send(1, 0, True, 3.0)
    step(tb, start, ["combined"])

    tb.note("a bad header changes no process")
    tb.frame(0, INVALID_ENTRY, "random", process=1, retx=True)
    tb.frame(0, INVALID_ENTRY, "random", process=2, retx=False)
    start = tb.exp_count[0]
    send.send(1, 0, True, 3.0)
    step(tb, start, ["combined"])

    tb.note("miss after HARQ_FLUSH")
    start = tb.exp_count[0]
    send.send(2, 3, False, 3.0)
    send.send(3, 2, False, 3.0)
    step(tb, start, ["fresh"] * 2)
    tb.write(HARQ_FLUSH, 1 << 16 | 1 << 2, err=1)
    tb.read_harq_valid()
    tb.harq_flush(1 << 0 | 1 << 2 | 1 << 7)
    tb.read_harq_valid()
    tb.read(HARQ_FLUSH, 0)
    start = tb.exp_count[0]
    send.send(0, 0, True, 3.0)
    step(tb, start, ["miss"])
    start = tb.exp_count[0]
    send.send(2, 4, True, 3.0)
    send.send(3, 2, True, 3.0)
    step(tb, start, ["miss", "combined"])

    tb.note("miss after the bank is opened")
    start = tb.exp_count[0]
    send.send(4, 6, False, 3.0)
    send.send(5, 7, False, 3.0)
    send.send(6, 5, False, 3.0)
    step(tb, start, ["fresh"] * 3)
    set_entry(tb, 6, 0)
    set_entry(tb, 7, 0)
    tb.commit(0)
    tb.wait_out(0)
    tb.poll(COMMIT_STS, 0, 1 << 9 | 1 << 13)
    tb.open(1)
    tb.read_harq_valid()
    tb.close()
    tb.read_harq_valid()
    set_entry(tb, 6, mcs_word(1, 0))
    set_entry(tb, 7, mcs_word(1, 1, punct=True))
    tb.commit(0)
    start = tb.exp_count[0]
    send.send(4, 6, True, 3.0)
    send.send(5, 7, True, 3.0)
    send.send(6, 5, True, 3.0)
    step(tb, start, ["miss", "miss", "combined"])

    tb.note("miss after a commit moves the entry to another code")
    start = tb.exp_count[0]
    send.send(7, 2, False, 3.0)
    step(tb, start, ["fresh"])
    set_entry(tb, 2, mcs_word(0, 2))
    tb.commit(0)
    start = tb.exp_count[0]
    send.send(7, 2, True, 3.0)
    send.send(7, 2, True, 3.0)
    step(tb, start, ["miss", "combined"])

    tb.note("miss after a commit moves the entry to the other bank")
    start = tb.exp_count[0]
    send.send(8, 5, False, 3.0)
    step(tb, start, ["fresh"])
    set_entry(tb, 5, mcs_word(1, 1))
    tb.commit(0)
    start = tb.exp_count[0]
    send.send(8, 5, True, 3.0)
    step(tb, start, ["miss"])

    tb.note("miss after a commit changes S")
    start = tb.exp_count[0]
    send.send(9, 11, False, 3.0)
    step(tb, start, ["fresh"])
    set_entry(tb, 11, mcs_word(0, 0, shorten=8 * tb.z))
    tb.commit(0)
    start = tb.exp_count[0]
    send.send(9, 11, True, 3.0)
    send.send(9, 3, True, 3.0)
    step(tb, start, ["miss", "combined"])

    tb.note("a commit that changes only P and MAX_ITER still combines")
    start = tb.exp_count[0]
    send.send(10, 0, False, 2.0)
    step(tb, start, ["fresh"])
    set_entry(tb, 0, mcs_word(0, 0, punct=True, max_iter=5))
    tb.commit(0)
    start = tb.exp_count[0]
    send.send(10, 0, True, 2.0)
    step(tb, start, ["combined"])

    tb.note("flush of every process")
    tb.harq_flush(ALL_PROCESSES)
    tb.read_harq_valid()
    tb.read(HARQ_VALID, 0)
    tb.write(IRQ_ENABLE, 0)
    tb.end()


def t_harq_ir(tb):
    """A punctured first transmission combined with unpunctured retransmissions."""
    harq_setup(tb)
    tb.backpressure(70, 0, 0)
    send = Sender(tb)
    pairs = [(1, 0), (4, 3), (1, 9), (0, 1)]
    recovered = 0
    for round_index in range(3):
        for process, (first, second) in enumerate(pairs):
            process += len(pairs) * round_index
            tb.note(f"process {process}: entry {first} then entry {second}")
            start = tb.exp_count[0]
            tb.hold(0)
            head = send.send(process, first, False, 1.5)
            tail = send.send(process, second, True, 1.5)
            send.send(process, first, True, 1.0)
            tb.release(0)
            step(tb, start, ["fresh", "combined", "combined"])
            if not head.parity_ok and tail.parity_ok:
                recovered += 1
    tb.cmd(f"FIG model_frames_recovered_by_retransmission {recovered}")
    if recovered == 0:
        raise ValueError("no retransmission recovered a failed first transmission")
    tb.end()


def t_harq_b2b_empty(tb):
    """Combined frames on an empty buffer with idle cores, alone and back to back."""
    harq_setup(tb)
    tb.backpressure(100, 0, 0)
    send = Sender(tb)
    entries = [0, 3, 8, 10, 1, 5, 11]
    for round_index, entry in enumerate(entries):
        tb.set_ctrl(round_index % 2 == 0)
        process = round_index
        tb.note(f"entry {entry}: fresh, then a retransmission alone")
        start = tb.exp_count[0]
        send.send(process, entry, False, 1.5)
        tb.wait_out(0)
        tb.idle(60)
        send.send(process, entry, True, 1.5)
        tb.wait_out(0)
        tb.idle(60)

        tb.note(f"entry {entry}: fresh and retransmissions back to back")
        tb.hold(0)
        send.send(process + 8, entry, False, 1.5)
        send.send(process + 8, entry, True, 1.5)
        send.send(process, entry, True, 2.0)
        send.send(process + 8, entry, True, 2.0)
        tb.release(0)
        tb.wait_out(0)
        expect_kinds(tb, start, ["fresh", "combined", "fresh", "combined", "combined",
                                 "combined"])
        tb.read_harq_valid()
        tb.idle(60)
    tb.end()


def t_harq_b2b_process(tb):
    """New data then retransmissions of one process with no gap between frames."""
    harq_setup(tb)
    tb.backpressure(60, 0, 0)
    send = Sender(tb)
    for process, entry in ((3, 0), (12, 8), (5, 4), (0, 10)):
        group = same_identity(tb, entry)
        tb.note(f"process {process} on entries {group}")
        start = tb.exp_count[0]
        tb.hold(0)
        send.send(process, entry, False, 1.0)
        for _ in range(5):
            send.send(process, int(tb.rng.choice(group)), True, float(tb.rng.uniform(0.5, 2.0)))
        send.send(process, entry, False, 2.0)
        send.send(process, entry, True, 2.0)
        tb.release(0)
        step(tb, start, ["fresh"] + ["combined"] * 5 + ["fresh", "combined"])
        counts = [w >> 6 for w in decisions(tb, start)]
        if counts != [1, 2, 3, 3, 3, 3, 1, 2]:
            raise ValueError(f"transmission counts {counts}")
    tb.end()


def spacing(tb, gaps):
    """Source gaps before and within a frame, for some frames when gaps is set."""
    if not gaps or tb.rng.random() < 0.5:
        return {}
    return {"gap": int(tb.rng.integers(0, 8)), "beat_gap": int(tb.rng.integers(0, 3))}


def t_harq_interleave(tb):
    """Every process with new data, then retransmissions in a shuffled order, repeated.

    The rounds run under random egress stalls, with the cores parked until the
    buffer is full, and with gaps at the source.
    """
    harq_setup(tb)
    send = Sender(tb)
    choices = list(range(12))
    rounds = [((60, 0, 0), False, False), ((60, 0, 0), False, True), ((70, 0, 0), True, False),
              ((50, 200, 80), True, True)]
    for round_index, (stalls, gaps, park) in enumerate(rounds):
        tb.note(f"round {round_index}")
        tb.backpressure(*stalls)
        if park:
            tb.write(CORE_PARK, (1 << tb.cores) - 1)
        start = tb.exp_count[0]
        entries = [int(tb.rng.choice(choices)) for _ in range(PROCESSES)]
        tb.hold(0)
        for process in range(PROCESSES):
            send.send(process, entries[process], False, float(tb.rng.uniform(0.5, 3.0)),
                      **spacing(tb, gaps))
        for _ in range(2):
            for process in tb.rng.permutation(PROCESSES):
                process = int(process)
                entry = int(tb.rng.choice(same_identity(tb, entries[process])))
                send.send(process, entry, True, float(tb.rng.uniform(0.5, 3.0)),
                          **spacing(tb, gaps))
        tb.release(0)
        if park:
            tb.cmd("WAIT_STALL 0 20000")
            tb.idle(100)
            tb.write(CORE_PARK, 0)
        step(tb, start, ["fresh"] * PROCESSES + ["combined"] * 2 * PROCESSES)
    tb.end()
    tb.cmd(f"PEAK lbuf_peak {LBUF_OCC:x} 16 5 16")


def t_harq_len_err(tb):
    """Length errors and aborts on new and combined frames, each followed by a retransmission.

    After an abort, the retransmission's first beat is taken in the cycle after
    the ING_ABORT write.
    """
    harq_setup(tb)
    tb.backpressure(70, 0, 0)
    send = Sender(tb)
    errors = 0
    cases = [(error, None) for error in LENGTH_ERRORS] + [("early", 1)]
    for n, (error, cut) in enumerate(cases):
        process = n % PROCESSES
        entry = int(tb.rng.choice([0, 2, 5]))

        def faulty(retx):
            send.send(process, entry, retx, 2.0, error=error, cut=cut)
            if error == "abort":
                tb.sync_write(0, ING_ABORT, 1, -1)
            send.send(process, entry, True, 3.0)

        tb.note(f"{error} on new data, process {process}")
        start = tb.exp_count[0]
        tb.hold(0)
        faulty(False)
        tb.release(0)
        errors += 1
        step(tb, start, ["fresh", "miss"])

        tb.note(f"{error} on a combined frame, process {process}")
        start = tb.exp_count[0]
        tb.hold(0)
        send.send(process, entry, True, 3.0)
        faulty(True)
        tb.release(0)
        errors += 1
        step(tb, start, ["combined", "combined", "miss"])
        start = tb.exp_count[0]
        send.send(process, entry, True, 3.0)
        step(tb, start, ["combined"])
    tb.end()
    tb.read(LEN_ERR[0], errors)


def t_harq_window(tb):
    """WIN_MEAN0 over fresh and missed frames only, with combined frames among them."""
    harq_setup(tb)
    tb.cmd(f"WINLAT {WIN_MEAN_LATENCY}")
    tb.backpressure(70, 0, 0)
    send = Sender(tb)
    log2n = 2
    tb.write(WIN_CFG, log2n | 6 << 8)
    window = stats.Window(log2n)
    plain = stats.Window(log2n)
    counted = 0
    differ = 0
    entries = [0, 2, 3, 5, 8]
    for block in range(6):
        tb.note(f"block {block}")
        tb.hold(0)
        for _ in range(12):
            process = int(tb.rng.integers(0, PROCESSES))
            pick = tb.rng.random()
            ebn0 = float(tb.rng.uniform(1.0, 3.5))
            if pick < 0.35:
                send.send(process, int(tb.rng.choice(entries)), False, ebn0)
            elif pick < 0.8:
                stored = send.words.get(process)
                entry = next((e for e in entries if stored and identity(tb, e) == stored[0]), 0)
                send.send(process, entry, True, ebn0)
            else:
                send.send(process, int(tb.rng.choice(entries)), True, ebn0)
        tb.release(0)
        tb.wait_sent(0)
        tb.wait_out(0)
        tb.idle(WIN_MEAN_LATENCY)
        frames = delivered(tb)
        for status, word in frames[counted:]:
            iterations = status >> 17 & 15
            window.deliver(iterations, word)
            plain.deliver(iterations)
        counted = len(frames)
        tb.read(WIN_MEAN[0], window.value)
        differ += window.value != plain.value
    kinds = {kind(word) for _, word in delivered(tb)}
    tb.cmd(f"FIG model_windows {window.windows} reads_unlike_all_frames_mean {differ}")
    if kinds != {"fresh", "combined", "miss"} or differ == 0:
        raise ValueError("the traffic does not tell the two means apart")
    tb.end()


def check_interval(tb, counts, frames):
    """Every counter of stream 0 but BACKPRESSURE against the model's interval."""
    for status, word in frames:
        counts.deliver_status(status, word)
    counts.snapshot()
    for e in range(16):
        for k in range(stats.FH_COUNTERS):
            if k != stats.BACKPRESSURE:
                tb.read(stat_addr(0, e, k), counts.read(0, e, k))
    for k in (stats.COMBINED, stats.COMBINED_FAIL, stats.MISS):
        tb.read(stat_addr(1, int(tb.rng.integers(0, 16)), k), 0, 0, err=1)


def t_harq_snap(tb):
    """Snapshots between the decision and the delivery of missed frames."""
    harq_setup(tb)
    tb.backpressure(70, 0, 0)
    send = Sender(tb)
    counts = stats.Statistics()
    counted = 0
    home = [0, 9, 3, 2, 9, 0]

    def interval(upto):
        nonlocal counted
        check_interval(tb, counts, delivered(tb)[counted:upto])
        counted = upto

    tb.note("first transmissions")
    for process, entry in enumerate(home):
        send.send(process, entry, False, 1.0)
    tb.wait_out(0)
    tb.write(STAT_SNAP, 1)
    interval(tb.exp_count[0])

    for round_index in range(2):
        tb.note(f"round {round_index} held at the egress")
        tb.cmd("HOLD 1")
        start = tb.exp_count[0]
        tb.hold(0)
        send.send(0, 9, True, 0.0)
        send.send(8 + round_index, 0, True, 2.0)
        send.send(1, 9, True, 0.5)
        send.send(2, 11, True, 2.0)
        send.send(3, 2, True, 3.0)
        send.send(4, 9, True, 0.0)
        send.send(5, 5, False, 3.0)
        tb.release(0)
        tb.wait_sent(0)
        expect_kinds(tb, start, ["combined", "miss", "combined", "miss", "combined",
                                 "combined", "fresh"])
        tb.idle(50)
        miss_irq(tb, True)
        tb.write(STAT_SNAP, 1)
        tb.cmd("STATALL")
        interval(start)
        tb.cmd("HOLD 0")
        tb.wait_out(0)
        tb.write(STAT_SNAP, 1)
        tb.cmd("STATALL")
        interval(tb.exp_count[0])

        tb.note(f"round {round_index} new data again")
        for process, entry in enumerate(home):
            send.send(process, entry, False, 1.0)
        tb.wait_out(0)
    tb.end()
    tb.write(STAT_SNAP, 1)
    interval(tb.exp_count[0])
    fails = sum(1 for status, word in delivered(tb) if word >> 4 & 1 and not status >> 21 & 1)
    tb.cmd(f"FIG model_combined_fail {fails}")
    if fails == 0:
        raise ValueError("no combined frame fails its parity")


def saturated(tb, signs, low, high):
    """Magnitudes from low to high with the given signs, -16 allowed on the negative side."""
    magnitude = tb.rng.integers(low, high + 1, signs.size)
    values = signs * magnitude
    return np.clip(np.where(signs < 0, values - (magnitude == high), values), -16, 15)


def t_harq_saturate(tb):
    """Sums at both ends of the LLR range, of like and of opposite signs."""
    harq_setup(tb)
    tb.backpressure(70, 0, 0)
    send = Sender(tb)
    for process, entry in enumerate((0, 3, 8, 1)):
        tb.note(f"entry {entry}: like signs near the ends")
        start = tb.exp_count[0]
        tb.hold(0)
        signs = send.signs(process, entry, False)
        tb.frame(0, entry, llrs=saturated(tb, signs, 12, 15), process=process, retx=False)
        for low in (8, 13, 15):
            signs = send.signs(process, entry, True)
            tb.frame(0, entry, llrs=saturated(tb, signs, low, 15), process=process, retx=True)

        tb.note(f"entry {entry}: opposite signs")
        flip = np.where(tb.rng.random(signs.size) < 0.4, -1, 1)
        tb.frame(0, entry, llrs=saturated(tb, signs * flip, 14, 15), process=process,
                 retx=True)
        tb.frame(0, entry, llrs=saturated(tb, -signs, 15, 15), process=process, retx=True)
        tb.frame(0, entry, llrs=saturated(tb, signs, 1, 15), process=process, retx=True)

        tb.note(f"entry {entry}: every pair of extreme values")
        values = np.array([-16, -15, -14, -1, 0, 1, 14, 15])
        for retx in (False, True, True):
            llrs = tb.rng.choice(values, signs.size)
            tb.frame(0, entry, llrs=llrs, process=process + 8, retx=retx)
        tb.release(0)
        step(tb, start, ["fresh"] + ["combined"] * 6 + ["fresh", "combined", "combined"])
    tb.end()


def reset_with_read(tb, cycles, addr, value):
    """Reset with a read whose setup phase falls in the last reset cycle."""
    tb.cmd(f"RSTA {cycles} 0 {addr:x} {value:x} ffffffff")
    tb.phase += 1
    tb.clear_state()


def make_valid(tb, send, processes):
    start = tb.exp_count[0]
    tb.hold(0)
    for process in processes:
        send.send(process, int(tb.rng.choice([0, 2, 3])), False, 3.0)
    tb.release(0)
    tb.wait_sent(0)
    expect_kinds(tb, start, ["fresh"] * len(processes))
    tb.read_harq_valid()


def t_harq_reset(tb):
    """Reset in mid-frame and with processes valid, then retransmissions that miss."""
    harq_setup(tb)
    tb.backpressure(70, 0, 0)
    send = Sender(tb)
    valid = list(range(0, PROCESSES, 2))

    tb.note("reset with a frame in progress")
    make_valid(tb, send, valid)
    tb.hold(0)
    send.send(1, 0, False, 3.0, pause=(2, 400))
    tb.release(0)
    tb.cmd("WAIT_BEATS 0 2 20000")
    first = tb.hold(0)
    tb.release(0, first)
    tb.reset(4)
    tb.read(HARQ_VALID, 0)
    tb.cmd("FIRST 0")
    # The map is empty after reset, so this retransmission is dropped for its header
    tb.frame(0, 0, "random", process=0, retx=True, token=first)
    tb.wait_sent(0)
    tb.read(HDR_DROP[0], 1)
    tb.read(HARQ_VALID, 0)
    tb.read(ID, fh_id(tb))

    tb.note("retransmissions of every process after reset")
    harq_setup(tb)
    start = tb.exp_count[0]
    tb.hold(0)
    for process in valid + [1]:
        send.send(process, 0, True, 3.0)
    tb.release(0)
    step(tb, start, ["miss"] * (len(valid) + 1))
    tb.wait_out(0)

    tb.note("HARQ_VALID read in the first cycle after reset")
    make_valid(tb, send, [3, 5, 15])
    reset_with_read(tb, 3, HARQ_VALID, 0)
    tb.read(HARQ_VALID, 0)

    tb.note("ID read in the first cycle after reset")
    harq_setup(tb)
    make_valid(tb, send, [2, 7])
    reset_with_read(tb, 2, ID, fh_id(tb))

    tb.note("HARQ_VALID as the first access after a one-cycle reset")
    harq_setup(tb)
    make_valid(tb, send, [4, 6, 9])
    tb.reset(1)
    tb.read(HARQ_VALID, 0)
    tb.read(ID, fh_id(tb))

    tb.note("traffic after the last reset")
    harq_setup(tb)
    start = tb.exp_count[0]
    tb.hold(0)
    for process in (4, 6, 9):
        send.send(process, 0, True, 3.0)
        send.send(process, 1, True, 3.0)
    tb.release(0)
    step(tb, start, ["miss", "combined"] * 3)
    tb.end()


def t_harq_tput(tb, frames=120):
    """Rate 9/10 back to back with every decision kind and the egress always ready."""
    governor_off(tb)
    load(tb, 0, {0: ("a", "910"), 1: ("b", "910")})
    load(tb, 1, {0: ("a", "910")})
    words = [mcs_word(0, 0), mcs_word(0, 0, punct=True), mcs_word(0, 1), mcs_word(1, 0)]
    for entry, word in enumerate(words):
        set_entry(tb, entry, word)
    tb.commit(0)
    tb.set_ctrl(False)
    tb.backpressure(100, 0, 0)
    send = Sender(tb)
    home = {}
    start = tb.exp_count[0]
    tb.hold(0)
    for _ in range(frames):
        process = int(tb.rng.integers(0, PROCESSES))
        pick = tb.rng.random()
        unused = process not in home
        if unused or pick < 0.2:
            # A retransmission on a process never written misses
            home[process] = int(tb.rng.integers(0, len(words)))
            send.send(process, home[process], unused and pick < 0.5)
            continue
        group = same_identity(tb, home[process])
        if pick < 0.8:
            send.send(process, int(tb.rng.choice(group)), True)
        else:
            home[process] = int(tb.rng.choice([e for e in range(len(words)) if e not in group]))
            send.send(process, home[process], True)
    tb.release(0)
    tb.end()
    made = [kind(word) for word in decisions(tb, start)]
    tb.cmd("FIG model_decisions " + " ".join(f"{name} {made.count(name)}"
                                            for name in ("fresh", "combined", "miss")))
    if set(made) != {"fresh", "combined", "miss"}:
        raise ValueError(f"decisions {set(made)} lack a kind")
    tb.cmd("TPUT 0 0")
    tb.cmd("LAT 0 400")


HARQ_TESTS = {
    "harq_fresh_combined": t_harq_fresh_combined,
    "harq_ir": t_harq_ir,
    "harq_b2b_empty": t_harq_b2b_empty,
    "harq_b2b_process": t_harq_b2b_process,
    "harq_interleave": t_harq_interleave,
    "harq_len_err": t_harq_len_err,
    "harq_window": t_harq_window,
    "harq_snap": t_harq_snap,
    "harq_saturate": t_harq_saturate,
    "harq_reset": t_harq_reset,
    "harq_tput": t_harq_tput,
}
