import math

from gen_top import (COMMIT, COMMIT_STS, CT_WSEL, CTRL, GOV_LIM, GOV_LIM_RESET, GOV_STS, GOV_THR,
                     GOV_THR_RESET, HDR_DROP, ING_ABORT, IRQ_ENABLE, IRQ_STATUS, LEN_ERR,
                     MCS_ACTIVE, MCS_SHADOW, WIN_CFG, codes, mcs_word)
from tests_codec import (LENGTH_ERRORS, commit_both, drain, error_counters, finish, keep_history,
                         model_counts, snapshot, snapshot_under_traffic, stat_begin)
from top_tests import CORE_PARK, CORE_STS, LBUF_OCC, ROB_OCC, all_cores, load_rates

RATES = ("34", "45", "78", "910")
# Index of the encoder input in WAIT_BEATS, after the one LLR port of TRX
ENC_INPUT = 1
INVALID_ENTRY = 15


# SETUP

def both_banks(tb, second="b", rates=RATES):
    """Family a in codes 0 to 3 of bank 0 and another family in codes 4 to 7 of bank 1."""
    tb.open(0)
    load_rates(tb, 0, "a", rates)
    tb.close()
    tb.open(1)
    load_rates(tb, 1, second, rates, first=4)
    tb.close()


def pick_shorten(tb):
    """No shortening and the largest S come up often, the rest at random."""
    pick = tb.rng.random()
    if pick < 0.3:
        return 0
    if pick < 0.5:
        return 16 * tb.z
    return 8 * int(tb.rng.integers(1, 2 * tb.z))


def random_word(tb, bank=None, codes_per_bank=4):
    bank = int(tb.rng.integers(0, 2)) if bank is None else bank
    code = 4 * bank + int(tb.rng.integers(0, codes_per_bank))
    return mcs_word(bank, code, pick_shorten(tb), bool(tb.rng.integers(0, 2)),
                    int(tb.rng.integers(1, 9)))


def write_entry(tb, stream, entry, word):
    tb.write(MCS_SHADOW + 64 * stream + 4 * entry, word)
    tb.shadow[stream][entry] = word


def mixed_maps(tb, codes_per_bank=4):
    """Every entry of both streams on a random bank, rate and rate matching, the last invalid.

    Entries 0 to 3 of each bank half carry no shortening or puncturing, so every
    rate has a full-length frame.
    """
    for s in range(2):
        for e in range(16):
            if e == INVALID_ENTRY:
                write_entry(tb, s, e, 0)
            elif e < 4:
                write_entry(tb, s, e, mcs_word(e & 1, 4 * (e & 1) + e % codes_per_bank,
                                               max_iter=int(tb.rng.integers(4, 9))))
            else:
                write_entry(tb, s, e, random_word(tb, codes_per_bank=codes_per_bank))
    commit_both(tb)


def stress_setup(tb, et=True, codes_per_bank=4):
    keep_history(tb)
    rates = RATES[:codes_per_bank]
    both_banks(tb, rates=rates)
    mixed_maps(tb, codes_per_bank)
    tb.set_ctrl(et)


def valid_entries(tb, stream, test=None):
    found = []
    for e in range(16):
        code, ent = tb.lookup(stream, e)
        if code is not None and (test is None or test(code, ent)):
            found.append(e)
    return found


def llr_beats(tb, code, ent):
    n = 40 * tb.z - ent.shorten - (2 * tb.z if ent.punct else 0)
    return math.ceil(n / tb.lanes)


def enc_beats(tb, code, ent):
    return math.ceil((code.k - ent.shorten) / (16 * tb.z))


def full_length(tb, stream):
    return valid_entries(tb, stream, lambda code, ent: not ent.shorten and not ent.punct)


# FRAMES

def mixed_frame(tb, errors=0.1, bad=0.05, ebn0=(3.0, 5.5), token=None, gap=0, entries=None):
    """One LLR frame: good at mixed SNR, a length error or a bad header."""
    entries = entries or valid_entries(tb, 0)
    entry = int(tb.rng.choice(entries))
    pick = tb.rng.random()
    if pick < bad / 2:
        tb.frame(0, INVALID_ENTRY, "random", token=token, gap=gap)
    elif pick < bad:
        tb.frame(0, entry, "random", stream=1, token=token, gap=gap)
    elif pick < bad + errors:
        kind = str(tb.rng.choice(LENGTH_ERRORS))
        tb.frame(0, entry, "awgn", float(tb.rng.uniform(*ebn0)), error=kind, token=token, gap=gap)
    else:
        kind = str(tb.rng.choice(["awgn"] * 12 + ["clean", "random", "zero", "saturated"]))
        tb.frame(0, entry, kind, float(tb.rng.uniform(*ebn0)), token=token, gap=gap)


def mixed_enc_frame(tb, errors=0.1, bad=0.05, token=None, gap=0, entries=None):
    """One encoder frame: good, a length error or a bad header."""
    entries = entries or valid_entries(tb, 1)
    entry = int(tb.rng.choice(entries))
    pick = tb.rng.random()
    if pick < bad / 2:
        tb.enc_frame(INVALID_ENTRY, token=token, gap=gap)
    elif pick < bad:
        tb.enc_frame(entry, stream=0, token=token, gap=gap)
    elif pick < bad + errors:
        code, ent = tb.lookup(1, entry)
        kinds = list(LENGTH_ERRORS)
        if enc_beats(tb, code, ent) < 2:
            kinds.remove("early")
        tb.enc_frame(entry, error=str(tb.rng.choice(kinds)), token=token, gap=gap)
    else:
        tb.enc_frame(entry, token=token, gap=gap)


def both_inputs(tb, frames, enc_frames, errors=0.1, bad=0.05, gaps=False):
    """Frames on the LLR port and the encoder input, released together."""
    tb.hold(0)
    for _ in range(frames):
        gap = int(tb.rng.integers(0, 8)) if gaps and tb.rng.random() < 0.3 else 0
        mixed_frame(tb, errors, bad, gap=gap)
    tb.enc_hold()
    for _ in range(enc_frames):
        gap = int(tb.rng.integers(0, 8)) if gaps and tb.rng.random() < 0.3 else 0
        mixed_enc_frame(tb, errors, bad, gap=gap)
    tb.release(0)
    tb.enc_release()


# RESET AT AWKWARD MOMENTS

def reset_state(tb):
    """Registers after a reset, once a first beat on each input has been dropped."""
    for addr, value, mask in [(CTRL, 0, 0xFFFFFFFF), (CT_WSEL, 2, 0xFFFFFFFF),
                              (COMMIT, 0, 0xFFFFFFFF), (COMMIT_STS, 0, 0xFFFFFFFF),
                              (HDR_DROP[0], 1, 0xFFFFFFFF), (HDR_DROP[1], 1, 0xFFFFFFFF),
                              (LEN_ERR[0], 0, 0xFFFFFFFF), (LEN_ERR[1], 0, 0xFFFFFFFF),
                              (IRQ_STATUS, 3, 0xFF), (CORE_STS, 0, 0xFFFFFFFF),
                              (LBUF_OCC, 0, 0x1F1F), (ROB_OCC, 0, 0xFF), (GOV_STS, 0x808, 0xF0F)]:
        tb.read(addr, value, mask)
    for s in range(2):
        tb.read(MCS_ACTIVE + 64 * s, 0)
        tb.read(MCS_SHADOW + 64 * s + 4 * int(tb.rng.integers(0, 16)), 0)


def reset_with_first_beats(tb, cycles=3, during_write=None):
    """Reset now, with a first beat on each input from the first cycle after it."""
    first = tb.hold(0)
    tb.release(0, first)
    enc_first = tb.enc_hold()
    tb.enc_release(enc_first)
    tb.reset(cycles, during_write)
    # FIRST and EFIRST sample the edge that ends the first cycle after reset
    tb.idle(2)
    tb.cmd("FIRST 0")
    tb.cmd("EFIRST")
    # The maps are empty after reset, so both frames are dropped for their header
    tb.frame(0, 0, "random", token=first)
    tb.enc_frame(0, token=enc_first)
    tb.wait_sent(0)
    tb.enc_wait_sent()
    tb.idle(10)
    reset_state(tb)


def t_stress_reset_mid(tb, cycles=3):
    """Reset at chosen points of the LLR port, the encoder, both outputs and a commit."""
    tb.cmd("CWBP 90")
    tb.backpressure(90, 0, 0)

    def busy(frames=24, enc_frames=10, enc_multi=False):
        stress_setup(tb, codes_per_bank=1)
        start = tb.frame_count[0]
        enc_entries = None
        if enc_multi:
            enc_entries = valid_entries(tb, 1, lambda code, ent: enc_beats(tb, code, ent) >= 2)
        tb.hold(0)
        for _ in range(frames):
            mixed_frame(tb, errors=0.05, bad=0.05)
        tb.enc_hold()
        for _ in range(enc_frames):
            mixed_enc_frame(tb, errors=0.05, bad=0.0, entries=enc_entries)
        tb.release(0)
        tb.enc_release()
        return start

    for beats in (1, 2, 4):
        tb.note(f"reset with the LLR port {beats} beats into a frame")
        start = busy()
        tb.cmd(f"WAIT_SRC 0 {start + 6} 20000")
        tb.cmd(f"WAIT_BEATS 0 {beats} 20000")
        reset_with_first_beats(tb, cycles)

    tb.note("reset with the encoder input one beat into a frame")
    busy(frames=6, enc_frames=16, enc_multi=True)
    tb.cmd(f"WAIT_BEATS {ENC_INPUT} 1 20000")
    reset_with_first_beats(tb, cycles)

    tb.note("reset with an egress frame part delivered")
    tb.cmd("BPPAT 2 1")
    busy()
    tb.cmd("WAIT_OUTMID 20000")
    reset_with_first_beats(tb, cycles)
    tb.cmd("BPPAT 0 0")

    tb.note("reset with a coded frame part sent")
    tb.cmd("CWPAT 2 2")
    busy(frames=4, enc_frames=16)
    tb.cmd("WAIT_CWMID 20000")
    reset_with_first_beats(tb, cycles)
    tb.cmd("CWPAT 0 0")

    tb.note("reset in the cycle a pending LLR commit would land")
    stress_setup(tb, codes_per_bank=1)
    entry = int(tb.rng.choice(full_length(tb, 0)))
    tb.hold(0)
    tb.frame(0, entry, "awgn", 4.0, pause=(2, 16))
    tb.release(0)
    tb.cmd("WAIT_BEATS 0 2 2000")
    write_entry(tb, 0, entry, random_word(tb))
    tb.write(COMMIT, 1)
    # The last two beats follow the pause back to back, so the reset meets the TLAST
    tb.cmd("WAIT_BEATS 0 4 2000")
    reset_with_first_beats(tb, cycles)

    tb.note("reset in the cycle a pending encoder commit would land")
    # Rates 7/8 and 9/10 give encoder frames of three beats
    stress_setup(tb)
    entry = int(tb.rng.choice(valid_entries(tb, 1, lambda code, ent: enc_beats(tb, code, ent) >= 3)))
    tb.enc_hold()
    tb.enc_frame(entry, pause=(1, 16))
    tb.enc_release()
    tb.cmd(f"WAIT_BEATS {ENC_INPUT} 1 2000")
    write_entry(tb, 1, entry, random_word(tb))
    tb.write(COMMIT, 2)
    tb.cmd(f"WAIT_BEATS {ENC_INPUT} 2 2000")
    reset_with_first_beats(tb, cycles)

    tb.note("reset in the access phase of a COMMIT write with a frame in progress")
    stress_setup(tb, codes_per_bank=1)
    tb.hold(0)
    tb.frame(0, int(tb.rng.choice(full_length(tb, 0))), "awgn", 4.0, pause=(3, 6))
    tb.release(0)
    tb.cmd("WAIT_BEATS 0 3 2000")
    write_entry(tb, 0, 0, random_word(tb))
    # The source sits out the pause even in reset, so the reset outlasts it
    reset_with_first_beats(tb, 8, during_write=(COMMIT, 3))

    tb.note("two resets one cycle apart")
    busy(frames=12, enc_frames=6)
    tb.idle(int(tb.rng.integers(20, 80)))
    tb.reset(min(cycles, 2))
    tb.idle(1)
    reset_with_first_beats(tb, min(cycles, 2))

    tb.note("traffic after the last reset")
    busy(frames=30, enc_frames=20)
    finish(tb, 60000)
    error_counters(tb)


def t_stress_reset_write(tb):
    """Reset meets the access phase of a write without wait states, held through the reset.

    The access never completes, so every register must read its reset value
    afterwards, and an ING_ABORT write must not hold off the first beat after reset.
    """
    for addr, data, value in [(CTRL, 1, 0), (IRQ_ENABLE, 0xFF, 0), (CORE_PARK, all_cores(tb), 0),
                              (GOV_THR[0], 0, GOV_THR_RESET), (GOV_LIM[1], 0x3, GOV_LIM_RESET),
                              (WIN_CFG, 0, 0x606), (MCS_SHADOW + 4, mcs_word(0, 1), 0),
                              (MCS_SHADOW + 64 + 8, mcs_word(1, 2), 0)]:
        tb.note(f"write {addr:04x} = {data:x} in reset")
        tb.idle(int(tb.rng.integers(1, 20)))
        tb.reset(3, during_write=(addr, data))
        tb.read(addr, value)
    tb.note("ING_ABORT in reset with a frame in progress")
    stress_setup(tb, codes_per_bank=1)
    tb.hold(0)
    tb.frame(0, 0, "awgn", 4.0, error="abort", cut=2)
    tb.release(0)
    tb.wait_sent(0)
    reset_with_first_beats(tb, 3, during_write=(ING_ABORT, 1))
    finish(tb)


def t_stress_reset_pulse(tb):
    """The same points with a reset of one cycle."""
    t_stress_reset_mid(tb, cycles=1)


def t_stress_reset_pulse_egress(tb):
    """A reset of one cycle while the egress is part way through a frame, the LLR port idle."""
    stress_setup(tb, codes_per_bank=1)
    tb.cmd("HOLD 1")
    tb.hold(0)
    for _ in range(10):
        tb.frame(0, int(tb.rng.choice(full_length(tb, 0))), "awgn", 4.0)
    tb.release(0)
    tb.wait_sent(0)
    tb.idle(600)
    tb.cmd("BPPAT 2 1")
    tb.cmd("HOLD 0")
    tb.cmd("WAIT_OUTMID 2000")
    reset_with_first_beats(tb, 1)
    tb.cmd("BPPAT 0 0")
    stress_setup(tb, codes_per_bank=1)
    tb.hold(0)
    for _ in range(10):
        mixed_frame(tb, errors=0.0, bad=0.0)
    tb.release(0)
    finish(tb)


# COMMITS UNDER FULL LOAD

def change_map(tb, stream, count):
    """New words for count random valid entries of a stream's active map."""
    changes = []
    for e in tb.rng.choice([e for e in range(16) if e != INVALID_ENTRY], count, replace=False):
        changes.append((int(e), random_word(tb)))
    return changes


def landing_frame(tb, ebn0):
    """The frame whose TLAST a commit lands on, with no early TLAST and a pause before
    its last beat, so the COMMIT write always ends before that TLAST."""
    entry = int(tb.rng.choice(valid_entries(tb, 0)))
    code, ent = tb.lookup(0, entry)
    pause = (llr_beats(tb, code, ent) - 1, 3)
    error = str(tb.rng.choice(["late", "keep_mid", "keep_last"])) if tb.rng.random() < 0.1 else None
    tb.frame(0, entry, "awgn", float(tb.rng.uniform(*ebn0)), error=error, pause=pause)


def commits_under_load(tb, commits, enc_every=4, ebn0=(3.5, 5.5)):
    """Commits at the TLAST of every third LLR frame, and encoder commits between groups.

    LLR frames 3i to 3i + 2 use the map of commit i - 1, which lands at the TLAST of
    frame 3i - 1. Encoder group g of three frames is released after its commit has
    landed with the input idle.
    """
    base = tb.frame_count[0]
    enc_base = tb.enc_count
    llr_changes = [change_map(tb, 0, int(tb.rng.integers(1, 3))) for _ in range(commits)]
    enc_changes = []

    tb.hold(0)
    for i in range(commits + 1):
        if i:
            for e, word in llr_changes[i - 1]:
                tb.active[0][e] = word
        for _ in range(2):
            mixed_frame(tb, errors=0.08, bad=0.06, ebn0=ebn0)
        landing_frame(tb, ebn0)

    groups = []
    for g in range(commits // enc_every + 1):
        if g:
            changes = change_map(tb, 1, 1)
            enc_changes.append(changes)
            for e, word in changes:
                tb.active[1][e] = word
        groups.append(tb.enc_hold())
        for _ in range(3):
            mixed_enc_frame(tb, errors=0.08, bad=0.06)
    tb.cmd(f"EGO {groups[0]}")
    tb.release(0)

    for i in range(commits):
        for e, word in llr_changes[i]:
            tb.write(MCS_SHADOW + 4 * e, word)
            tb.shadow[0][e] = word
        extra = 0
        group = (i + 1) // enc_every
        if (i + 1) % enc_every == 0:
            tb.cmd(f"EWAIT {enc_base + 3 * group} 20000")
            for e, word in enc_changes[group - 1]:
                tb.write(MCS_SHADOW + 64 + 4 * e, word)
                tb.shadow[1][e] = word
            extra = 2
        tb.cmd(f"COMMIT_AT 1 {base + 3 * i + 2} 20000 {extra}")
        tb.cmd(f"WAIT_LAST 0 {base + 3 * i + 2} 20000")
        if extra:
            tb.cmd(f"EGO {groups[group]}")


def t_stress_commit_load(tb, commits=12, reload_frames=40):
    """Commits every third frame with every rate in flight, and a bank rewritten under load."""
    stress_setup(tb)
    tb.backpressure(95, 0, 0)
    tb.cmd("CWBP 95")
    tb.note("commits at every third TLAST, both banks active")
    commits_under_load(tb, commits)
    drain(tb, 60000)

    tb.note("every entry moved to bank 0, bank 1 rewritten under full load")
    for s in range(2):
        for e in range(16):
            if e != INVALID_ENTRY:
                write_entry(tb, s, e, random_word(tb, bank=0))
    commit_both(tb)
    tb.hold(0)
    for _ in range(reload_frames):
        mixed_frame(tb, errors=0.05, bad=0.05)
    tb.enc_hold()
    for _ in range(reload_frames // 2):
        mixed_enc_frame(tb, errors=0.05, bad=0.05)
    tb.release(0)
    tb.enc_release()
    tb.poll(COMMIT_STS, 0, 0x2 << 8 | 0x2 << 12, 20000)
    tb.open(1)
    # Other rates in other code slots, so a frame that reads a stale code fails
    for n, rate in zip((4, 5, 6, 7), ("910", "34", "45", "78")):
        tb.load(1, n, codes.load_code("a" if n % 2 else "b", rate, tb.z))
    tb.close()
    for s in range(2):
        for e in range(8, 15):
            write_entry(tb, s, e, random_word(tb, bank=1))
    tb.cmd(f"EWAIT {tb.enc_count} 40000")
    tb.wait_sent(0, 40000)
    commit_both(tb)

    tb.note("commits at every third TLAST with the rewritten bank")
    commits_under_load(tb, commits)
    finish(tb, 60000)
    error_counters(tb)
    tb.cmd("TPUT 0 1000000")


def t_stress_commit_load_long(tb):
    t_stress_commit_load(tb, commits=90, reload_frames=300)


# COMMIT AGAINST A FIRST BEAT

def t_stress_commit_meet(tb, offsets=(-3, -2, -1, 0, 1, 2)):
    """COMMIT written from three cycles before to two after a first beat is offered.

    The input is idle before the beat. A write that ends two or more cycles ahead
    lands in the idle cycle between, so the frame takes the new map. From one
    cycle ahead on the beat is offered first, so the frame keeps the old map and
    the commit lands at its TLAST. A write that ends in the cycle of that TLAST
    would land a frame later, so the frames after the beat are long enough
    (five LLR beats, three encoder beats) to end after the write.
    """
    keep_history(tb)
    places = [(0, 0), (1, 4)]
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", "910", tb.z))
    tb.close()
    tb.open(1)
    tb.load(1, 4, codes.load_code("b", "910", tb.z))
    tb.close()
    for s in range(2):
        write_entry(tb, s, 0, mcs_word(*places[0]))
        write_entry(tb, s, 1, mcs_word(*places[0], shorten=16 * tb.z, punct=True))
    commit_both(tb)
    tb.set_ctrl(True)
    tb.backpressure(100, 0, 0)
    tb.cmd("CWBP 100")
    current = [0, 0]
    for stream, port in ((0, 0), (1, ENC_INPUT)):
        for offset in offsets:
            if stream == 1 and offset > 1:
                continue
            tb.note(f"stream {stream}: COMMIT {offset} cycles from a first beat")
            following = 1 - current[stream]
            new_word = mcs_word(*places[following])
            short_word = mcs_word(*places[following], shorten=16 * tb.z, punct=True)
            write_entry(tb, stream, 0, new_word)
            write_entry(tb, stream, 1, short_word)
            entry = 0 if offset > 0 else int(tb.rng.integers(0, 2))
            if stream == 0:
                tb.hold(0)
                tb.frame(0, entry, "awgn", 4.0)
                tb.cmd(f"GATE 0 {tb.frame_count[0]} 0")
                if offset <= -2:
                    tb.active[0] = list(tb.shadow[0])
                tb.frame(0, entry, "awgn", 4.0)
                tb.active[0] = list(tb.shadow[0])
                tb.frame(0, entry, "awgn", 4.0)
                tb.release(0)
            else:
                tb.enc_hold()
                tb.enc_frame(entry)
                tb.cmd(f"GATE {ENC_INPUT} {tb.enc_count} 0")
                if offset <= -2:
                    tb.active[1] = list(tb.shadow[1])
                tb.enc_frame(entry)
                tb.active[1] = list(tb.shadow[1])
                tb.enc_frame(entry)
                tb.enc_release()
            tb.cmd(f"APBIN {port} {offset} {COMMIT:x} {1 << stream:x} -1 20000")
            if stream == 0:
                tb.wait_sent(0)
            else:
                tb.enc_wait_sent()
            tb.poll(COMMIT_STS, 0, 1 << stream, 2000)
            current[stream] = following
    finish(tb)


def t_stress_et_meet(tb, offsets=(-2, -1, 0, 1), rounds=2):
    """CTRL.ET_EN written from two cycles before to one after a first beat is accepted.

    The frame is clean, so it stops after one iteration with early termination
    and runs its eight without. The write takes effect at the end of its access
    cycle, so only a write that ends before the acceptance cycle reaches the frame.
    """
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", str(tb.rng.choice(RATES)), tb.z))
    tb.close()
    write_entry(tb, 0, 0, mcs_word(0, 0))
    commit_both(tb)
    tb.backpressure(100, 0, 0)
    for _ in range(rounds):
        for offset in offsets:
            et = not tb.et
            tb.note(f"CTRL.ET_EN {int(et)} written {offset} cycles from a first beat")
            tb.hold(0)
            tb.frame(0, 0, "clean")
            tb.cmd(f"GATE 0 {tb.frame_count[0]} 0")
            if offset <= -1:
                tb.et = et
            tb.frame(0, 0, "clean")
            tb.et = et
            tb.frame(0, 0, "clean")
            tb.release(0)
            tb.cmd(f"APBIN 0 {offset} {CTRL:x} {int(et)} 0 20000")
            tb.wait_sent(0)
            tb.wait_out(0)
    tb.end()


# ERRORS BACK TO BACK

def t_stress_err_mix(tb, frames=40, enc_frames=24):
    """Length and header errors back to back with good frames on both inputs at full rate."""
    stress_setup(tb)
    stat_begin(tb)
    tb.write(IRQ_STATUS, 0xFF)
    tb.cmd("BPPAT 2 1")
    tb.cmd("CWPAT 3 5")
    both_inputs(tb, frames, enc_frames, errors=0.3, bad=0.15)
    tb.cmd(f"WAIT_IDX 0 {tb.exp_count[0] // 3} 40000")
    snapshot_under_traffic(tb)
    tb.note("every length error kind back to back, then each right after a bad header")
    tb.hold(0)
    tb.enc_hold()
    for kind in LENGTH_ERRORS + LENGTH_ERRORS:
        entry = int(tb.rng.choice(valid_entries(tb, 0)))
        tb.frame(0, entry, "awgn", 4.0, error=kind)
    for kind in LENGTH_ERRORS:
        tb.frame(0, INVALID_ENTRY, "random")
        tb.frame(0, int(tb.rng.choice(valid_entries(tb, 0))), "awgn", 4.0, error=kind)
        tb.frame(0, int(tb.rng.choice(valid_entries(tb, 0))), "random", stream=1,
                 error=str(tb.rng.choice(["early", "late"])))
    for kind in LENGTH_ERRORS + LENGTH_ERRORS:
        multi = valid_entries(tb, 1, lambda code, ent: enc_beats(tb, code, ent) >= 2)
        tb.enc_frame(int(tb.rng.choice(multi)), error=kind)
        tb.enc_frame(INVALID_ENTRY)
    tb.release(0)
    tb.enc_release()
    finish(tb, 60000)
    snapshot(tb)
    model_counts(tb)
    error_counters(tb)
    tb.read(IRQ_STATUS, 0xF, 0xF)
    tb.cmd("STATDONE 2")


# EGRESS AND CODED OUTPUT PATTERNS

# (egress pattern length and mask, coded pattern length and mask)
PATTERNS = [
    (2, 0x1, 2, 0x2),  # both toggle every cycle, out of phase
    (2, 0x2, 2, 0x2),
    (4, 0xE, 3, 0x3),  # a one-cycle gap every four and every three cycles
    (7, 0x01, 5, 0x01),  # ready one cycle in seven and one in five
    (64, 0xFFFFFFFFFFFFFFFE, 9, 0x1FE),
    (3, 0x6, 2, 0x1),
]


def t_stress_egress_pat(tb, frames=16, enc_frames=8):
    """Fixed ready patterns on the egress and the coded output, and long stalls of each."""
    stress_setup(tb)
    for egress_len, egress_mask, cw_len, cw_mask in PATTERNS:
        tb.note(f"egress pattern {egress_mask:x} of {egress_len}, coded {cw_mask:x} of {cw_len}")
        tb.cmd(f"BPPAT {egress_len} {egress_mask:x}")
        tb.cmd(f"CWPAT {cw_len} {cw_mask:x}")
        both_inputs(tb, frames, enc_frames, errors=0.05, bad=0.05)
        drain(tb, 60000)

    tb.note("egress held while the port streams, then released into a toggle")
    tb.cmd("HOLD 1")
    tb.cmd("CWHOLD 1")
    both_inputs(tb, 100, 40, errors=0.0, bad=0.0)
    tb.idle(1500)
    tb.cmd(f"PEAK rob_occ_in_stall {ROB_OCC:x} 0 8 72")
    tb.cmd("BPPAT 2 1")
    tb.cmd("HOLD 0")
    tb.idle(400)
    tb.cmd("CWPAT 2 1")
    tb.cmd("CWHOLD 0")
    drain(tb, 60000)

    tb.note("single-cycle stalls and holds one after another")
    tb.cmd("BPPAT 0 0")
    tb.cmd("CWPAT 0 0")
    tb.backpressure(100, 37, 1)
    tb.cmd("CWBP 97")
    both_inputs(tb, 40, 20, errors=0.05, bad=0.05)
    for _ in range(4):
        tb.idle(int(tb.rng.integers(20, 120)))
        tb.cmd("HOLD 1")
        tb.idle(int(tb.rng.integers(50, 300)))
        tb.cmd("HOLD 0")
    finish(tb, 60000)


# DECODER AND ENCODER TOGETHER, ABORTS AND SNAPSHOTS

def abort_both(tb, llr_cut, enc_cut, commit=False):
    """Frames on both inputs stop without TLAST and one ING_ABORT write closes both."""
    llr_entry = int(tb.rng.choice(valid_entries(
        tb, 0, lambda code, ent: llr_beats(tb, code, ent) > llr_cut)))
    enc_entry = int(tb.rng.choice(valid_entries(
        tb, 1, lambda code, ent: enc_beats(tb, code, ent) > enc_cut)))
    tb.hold(0)
    tb.frame(0, llr_entry, "awgn", 4.0, error="abort", cut=llr_cut)
    tb.enc_hold()
    tb.enc_frame(enc_entry, error="abort")
    tb.release(0)
    tb.enc_release()
    tb.wait_sent(0)
    tb.enc_wait_sent()
    tb.idle(int(tb.rng.integers(2, 30)))
    if commit:
        for s in range(2):
            for e, word in change_map(tb, s, 2):
                write_entry(tb, s, e, word)
        tb.write(COMMIT, 3)
        tb.idle(20)
        tb.read(COMMIT_STS, 3, 3)
        tb.write(MCS_SHADOW + 4, 0, err=1)
    tb.write(ING_ABORT, 3)
    if commit:
        for s in range(2):
            tb.active[s] = list(tb.shadow[s])
        tb.poll(COMMIT_STS, 0, 3, 200)


def t_stress_duplex(tb, frames=40, enc_frames=30):
    """Decoder and encoder traffic at once with errors, aborts of both streams and snapshots."""
    stress_setup(tb)
    stat_begin(tb)
    tb.backpressure(80, 90, 20)
    tb.cmd("CWBP 80")
    for round_index in range(3):
        tb.note(f"both inputs with errors, round {round_index}")
        both_inputs(tb, frames, enc_frames, errors=0.15, bad=0.08, gaps=round_index == 1)
        tb.cmd(f"WAIT_IDX 0 {tb.exp_count[0] - frames // 2} 40000")
        snapshot_under_traffic(tb)
        drain(tb, 60000)

        tb.note("one ING_ABORT write closes a frame on each input")
        abort_both(tb, int(tb.rng.integers(1, 3)), 1, commit=round_index == 2)
        # The next frames follow the abort at once
        both_inputs(tb, 6, 4, errors=0.0, bad=0.0)
        drain(tb, 60000)

        tb.note("ING_ABORT with no frame in progress changes nothing")
        tb.write(ING_ABORT, 3)
        snapshot(tb)

    tb.note("aborts while the other input streams")
    tb.hold(0)
    for _ in range(30):
        mixed_frame(tb, errors=0.0, bad=0.0)
    tb.release(0)
    multi = valid_entries(tb, 1, lambda code, ent: enc_beats(tb, code, ent) >= 2)
    tb.enc_hold()
    tb.enc_frame(int(tb.rng.choice(multi)), error="abort")
    tb.enc_release()
    tb.enc_wait_sent()
    tb.write(ING_ABORT, 2)
    tb.wait_sent(0)
    tb.enc_hold()
    for _ in range(20):
        mixed_enc_frame(tb, errors=0.0, bad=0.0)
    tb.enc_release()
    tb.hold(0)
    tb.frame(0, int(tb.rng.choice(valid_entries(tb, 0))), "awgn", 4.0, error="abort", cut=1)
    tb.release(0)
    tb.wait_sent(0)
    tb.write(ING_ABORT, 1)
    finish(tb, 60000)
    snapshot(tb)
    model_counts(tb)
    error_counters(tb)
    tb.cmd("STATDONE 7")


# RANDOM MIXES

def random_sink(tb):
    pick = tb.rng.random()
    if pick < 0.3:
        tb.cmd("BPPAT 0 0")
        tb.backpressure(int(tb.rng.integers(40, 101)), int(tb.rng.choice([0, 50, 200])),
                        int(tb.rng.integers(1, 40)))
    elif pick < 0.6:
        length = int(tb.rng.integers(2, 10))
        mask = int(tb.rng.integers(1, 1 << length))
        tb.cmd(f"BPPAT {length} {mask:x}")
    else:
        tb.cmd("BPPAT 0 0")
        tb.backpressure(100, 0, 0)
    pick = tb.rng.random()
    if pick < 0.4:
        tb.cmd("CWPAT 0 0")
        tb.cmd(f"CWBP {int(tb.rng.integers(30, 101))}")
    elif pick < 0.7:
        length = int(tb.rng.integers(2, 10))
        tb.cmd(f"CWPAT {length} {int(tb.rng.integers(1, 1 << length)):x}")
    else:
        tb.cmd("CWPAT 0 0")
        tb.cmd("CWBP 100")


def t_stress_mix(tb, steps=10):
    """Random steps of traffic, sink patterns, holds, commits, parking, aborts and snapshots."""
    stress_setup(tb)
    stat_begin(tb)
    for step in range(steps):
        random_sink(tb)
        tb.set_ctrl(bool(tb.rng.integers(0, 2)))
        frames = int(tb.rng.integers(8, 30))
        enc_frames = int(tb.rng.integers(4, 16))
        both_inputs(tb, frames, enc_frames, errors=float(tb.rng.uniform(0, 0.3)),
                    bad=float(tb.rng.uniform(0, 0.15)), gaps=bool(tb.rng.integers(0, 2)))
        action = str(tb.rng.choice(["hold", "park", "snap", "abort", "none"]))
        tb.note(f"step {step}: {frames} and {enc_frames} frames, {action}")
        tb.idle(int(tb.rng.integers(10, 200)))
        if action == "hold":
            tb.cmd("HOLD 1")
            tb.cmd("CWHOLD 1")
            tb.idle(int(tb.rng.integers(100, 1200)))
            tb.cmd("HOLD 0")
            tb.cmd("CWHOLD 0")
        elif action == "park":
            tb.write(CORE_PARK, int(tb.rng.integers(1, all_cores(tb) + 1)))
            tb.idle(int(tb.rng.integers(50, 600)))
            tb.write(CORE_PARK, 0)
        elif action == "snap":
            snapshot_under_traffic(tb)
        drain(tb, 80000)
        if action == "abort":
            abort_both(tb, int(tb.rng.integers(1, 3)), 1, commit=bool(tb.rng.integers(0, 2)))
            drain(tb, 80000)
        if tb.rng.random() < 0.6:
            tb.note("commit between frames")
            for s in range(2):
                for e, word in change_map(tb, s, int(tb.rng.integers(1, 4))):
                    write_entry(tb, s, e, word)
            commit_both(tb)
    finish(tb, 80000)
    snapshot(tb)
    model_counts(tb)
    error_counters(tb)
    tb.read(CORE_STS, 0)


def t_stress_mix_a(tb):
    t_stress_mix(tb)


def t_stress_mix_b(tb):
    t_stress_mix(tb)


def t_stress_mix_c(tb):
    t_stress_mix(tb)


def t_stress_mix_long(tb):
    t_stress_mix(tb, steps=60)


TESTS = {
    "stress_reset_mid": t_stress_reset_mid,
    "stress_reset_pulse": t_stress_reset_pulse,
    "stress_reset_pulse_egress": t_stress_reset_pulse_egress,
    "stress_reset_write": t_stress_reset_write,
    "stress_commit_load": t_stress_commit_load,
    "stress_commit_load_long": t_stress_commit_load_long,
    "stress_commit_meet": t_stress_commit_meet,
    "stress_et_meet": t_stress_et_meet,
    "stress_err_mix": t_stress_err_mix,
    "stress_egress_pat": t_stress_egress_pat,
    "stress_duplex": t_stress_duplex,
    "stress_mix_a": t_stress_mix_a,
    "stress_mix_b": t_stress_mix_b,
    "stress_mix_c": t_stress_mix_c,
    "stress_mix_long": t_stress_mix_long,
}
