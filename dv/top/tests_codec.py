import importlib.util
from pathlib import Path

import numpy as np

from gen_top import (COMMIT, COMMIT_STS, CT_WSEL, CTRL, DISP_WEIGHT, GOV_LIM, GOV_LIM_RESET,
                     GOV_STS, GOV_THR, GOV_THR_RESET, HARQ_FLUSH, HARQ_VALID, HDR_DROP, ID,
                     ING_ABORT, IRQ_ENABLE, IRQ_STATUS, LEN_ERR, MCS_ACTIVE, MCS_SHADOW, RSV_CORE,
                     RSV_LBUF, RSV_ROB, STAT_SNAP, VERSION, VERSION_VALUE, WIN_CFG, WIN_MEAN,
                     codes, stat_addr, stats)
from top_tests import (CORE_PARK, CORE_STS, LBUF_OCC, ROB_OCC, all_cores, commit_all, id_value,
                       load_rates, rate_entries, streams, traffic)

ROB_DEPTH = 72
SLOTS = 4


# SETUP HELPERS

def codec_setup(tb, family="a", et=True):
    """Four rates in bank 0, entries of every stream including the transmit one."""
    tb.open(0)
    load_rates(tb, 0, family)
    tb.close()
    for s in range(2):
        rate_entries(tb, s, 0)
    commit_both(tb)
    tb.set_ctrl(et)


def commit_both(tb):
    tb.write(COMMIT, 3)
    for s in range(2):
        tb.active[s] = list(tb.shadow[s])
        for e in range(16):
            word = tb.shadow[s][e]
            if word & 1 and (word >> 1 & 1) == tb.open_bank:
                tb.open_bank = None
    tb.poll(COMMIT_STS, 0, 3)


def finish(tb, timeout=30000):
    tb.enc_end(timeout)
    tb.end(timeout)


def encoder_traffic(tb, frames, entries=range(16), errors=(), gaps=False):
    for _ in range(frames):
        entry = int(tb.rng.choice(list(entries)))
        error = None
        if errors and tb.rng.random() < 0.25:
            error = str(tb.rng.choice(list(errors)))
            if error in ("early", "abort"):
                entry = int(tb.rng.integers(0, 4))
        gap = int(tb.rng.integers(0, 6)) if gaps and tb.rng.random() < 0.4 else 0
        tb.enc_frame(entry, error=error, gap=gap)


def drain(tb, timeout=30000):
    """Wait for the frames queued so far.

    END and EEND also wait for frames queued further down the script, so they
    only serve at the end of a test.
    """
    for p in range(tb.ports):
        tb.wait_sent(p, timeout)
    for s in range(2):
        tb.wait_out(s, timeout)
    tb.enc_wait_sent(timeout)
    tb.cw_wait(timeout)


def disable_governor(tb):
    for s in range(2):
        tb.write(GOV_THR[s], 0)
    tb.read(GOV_STS, 8 | 8 << 8, 0xF0F)


def model_statistics(tb, phase=None, skip=(stats.BACKPRESSURE,)):
    """Every counter of the last snapshot against the model's expected frames."""
    counts = tb.delivered_statistics(phase)
    for s in range(2):
        for e in range(16):
            for k in range(stats.COUNTERS):
                if k not in skip:
                    tb.read(stat_addr(s, e, k), counts.read(s, e, k))


def model_frames(tb, phase=None):
    """FRAMES of every set against the model, which holds with governor cuts too."""
    model_statistics(tb, phase, skip=[k for k in range(stats.COUNTERS) if k != stats.FRAMES])


def snapshot(tb):
    tb.write(STAT_SNAP, 1)
    tb.cmd("STATALL")


# ENCODER TESTS

def t_enc_rates(tb):
    """Every rate with shortening and puncturing, random output backpressure."""
    codec_setup(tb)
    tb.cmd("CWBP 70")
    tb.enc_hold()
    for e in range(16):
        for _ in range(2):
            tb.enc_frame(e)
    code = codes.load_code("a", "34", tb.z)
    tb.enc_frame(0, info=[0] * code.k)
    tb.enc_frame(0, info=[1] * code.k)
    tb.enc_release()
    finish(tb)
    tb.read(HDR_DROP[1], 0)
    tb.read(LEN_ERR[1], 0)


def t_enc_hdr(tb):
    """Bad headers are dropped through TLAST and counted against stream 1."""
    codec_setup(tb)
    tb.entry(1, 12, 0, 6)
    for e in (13, 14, 15):
        tb.invalidate(1, e)
    tb.commit(1)
    tb.write(IRQ_STATUS, 0xFF)
    tb.write(IRQ_ENABLE, 1 << 1)
    tb.cmd("CWBP 80")
    drops = 0
    tb.enc_hold()
    for rnd in range(3):
        tb.enc_frame(int(tb.rng.integers(0, 12)))
        tb.enc_frame(1, stream=0, gap=rnd)
        tb.enc_frame(int(tb.rng.integers(13, 16)))
        tb.enc_frame(2)
        tb.enc_frame(12, error="late" if rnd == 1 else None)
        tb.enc_frame(0)
        drops += 3
    tb.enc_release()
    finish(tb)
    tb.read(HDR_DROP[1], drops)
    tb.read(HDR_DROP[0], 0)
    tb.read(LEN_ERR[1], 0)
    tb.read(IRQ_STATUS, 1 << 1)
    tb.cmd("IRQ 1")
    tb.write(IRQ_STATUS, 1 << 1)
    tb.cmd("IRQ 0")


def t_enc_len(tb):
    """Length errors: missing bits encoded as 0, extra beats discarded, len_err on TUSER."""
    codec_setup(tb)
    tb.write(IRQ_STATUS, 0xFF)
    tb.write(IRQ_ENABLE, 1 << 3)
    tb.cmd("CWBP 80")
    count = 0
    tb.enc_hold()
    for _ in range(2):
        for error in ("early", "late", "keep_mid", "keep_last", "keep_extra"):
            entry = int(tb.rng.integers(0, 4 if error == "early" else 16))
            tb.enc_frame(entry, error=error, gap=int(tb.rng.integers(0, 3)))
            tb.enc_frame(int(tb.rng.integers(0, 16)))
            count += 1
    tb.enc_release()
    finish(tb)
    tb.read(LEN_ERR[1], count)
    tb.read(LEN_ERR[0], 0)
    tb.read(HDR_DROP[1], 0)
    tb.read(IRQ_STATUS, 1 << 3)
    tb.cmd("IRQ 1")
    tb.write(IRQ_STATUS, 1 << 3)
    tb.cmd("IRQ 0")


def t_enc_abort(tb):
    """ING_ABORT bit 1 closes an encoder frame as a length error and frees a pending commit."""
    tb.open(0)
    load_rates(tb, 0, "a", ("910",))
    tb.close()
    tb.open(1)
    load_rates(tb, 1, "b", ("78",))
    tb.close()
    tb.entry(1, 0, 0, 0)
    tb.entry(1, 1, 0, 0, shorten=64, punct=True)
    tb.commit(1)
    tb.enc_hold()
    tb.enc_frame(0)
    tb.enc_frame(1, error="abort")
    tb.enc_release()
    tb.enc_wait_sent()
    tb.idle(20)
    tb.read(COMMIT_STS, 1 << 8 | 1 << 12, 0x3300)

    tb.note("commit pending while the encoder frame is open")
    tb.entry(1, 0, 1, 0)
    tb.entry(1, 1, 1, 0, punct=True)
    tb.write(COMMIT, 2)
    tb.idle(30)
    tb.read(COMMIT_STS, 2 | 1 << 8 | 1 << 9 | 1 << 12, 0x3303)
    tb.write(MCS_SHADOW + 64 + 8, 0x41, err=1)
    tb.write(CT_WSEL, 0, err=1)
    tb.write(ING_ABORT, 2)
    tb.active[1] = list(tb.shadow[1])
    tb.poll(COMMIT_STS, 0, 2, 200)
    tb.cw_wait()
    tb.read(IRQ_STATUS, 1 << 5 | 1 << 3, 1 << 5 | 1 << 3)
    tb.read(LEN_ERR[1], 1)
    tb.poll(COMMIT_STS, 0, 1 << 8 | 1 << 12, 2000)
    tb.open(0)
    tb.close()

    tb.note("abort of an encoder frame dropped for its header")
    tb.enc_hold()
    for _ in range(3):
        tb.enc_frame(int(tb.rng.integers(0, 2)))
    tb.enc_frame(5, error="abort")
    tb.enc_release()
    tb.enc_wait_sent()
    tb.idle(10)
    tb.write(ING_ABORT, 2)
    tb.enc_hold()
    tb.enc_frame(0)
    tb.enc_frame(1)
    tb.enc_release()
    finish(tb)
    tb.read(LEN_ERR[1], 1)
    tb.read(HDR_DROP[1], 1)
    tb.read(LEN_ERR[0], 0)


def t_enc_bp(tb):
    """Heavy output backpressure and long output stalls lose nothing."""
    codec_setup(tb)
    tb.cmd("CWBP 25")
    tb.enc_hold()
    encoder_traffic(tb, 30, gaps=True)
    tb.enc_release()
    for _ in range(3):
        tb.idle(int(tb.rng.integers(100, 300)))
        tb.cmd("CWHOLD 1")
        tb.idle(int(tb.rng.integers(200, 500)))
        tb.cmd("CWHOLD 0")
    finish(tb, 60000)


def t_enc_commit(tb):
    """Stream 1 commits land at the encoder's frame boundary."""
    tb.open(0)
    load_rates(tb, 0, "a", ("910", "45"))
    tb.close()
    tb.open(1)
    load_rates(tb, 1, "b", ("910", "45"))
    tb.close()
    tb.entry(1, 0, 0, 0)
    tb.commit(1)
    tb.read(IRQ_STATUS, 1 << 5, 1 << 5)

    tb.note("commit written in the middle of an encoder frame")
    tb.enc_hold()
    tb.enc_frame(0, pause=(1, 200))
    tb.enc_release()
    tb.idle(20)
    tb.entry(1, 0, 1, 0)
    # Entry 1 has one input beat, so the encoder can only stall on a first beat
    tb.entry(1, 1, 1, 1, shorten=16 * tb.z)
    tb.write(COMMIT, 2)
    tb.idle(80)
    tb.read(COMMIT_STS, 2, 2)
    tb.enc_wait_sent()
    tb.active[1] = list(tb.shadow[1])
    tb.poll(COMMIT_STS, 0, 2, 200)
    tb.enc_hold()
    for e in (0, 1, 0):
        tb.enc_frame(e)
    tb.enc_release()
    tb.cw_wait()

    tb.note("commit while a first beat waits for the encoder")
    tb.cmd("CWHOLD 1")
    first_token = tb.enc_token + 1
    first_index = tb.cw_count
    count = 40
    for _ in range(count):
        tb.enc_hold()
        tb.enc_frame(1)
    tb.cmd(f"ESTEP {first_token} {first_token + count - 1} {first_index} 200")
    tb.entry(1, 1, 0, 1, shorten=16 * tb.z)
    tb.write(COMMIT, 2)
    tb.idle(40)
    tb.read(COMMIT_STS, 2, 2)
    tb.active[1] = list(tb.shadow[1])
    tb.cmd("CWHOLD 0")
    tb.poll(COMMIT_STS, 0, 2, 5000)
    tb.enc_hold()
    for _ in range(4):
        tb.enc_frame(1)
    tb.enc_release()
    finish(tb)


def t_enc_wsel(tb):
    """CT_WSEL of a bank fails while an encoder frame still holds it."""
    tb.open(0)
    load_rates(tb, 0, "a", ("45",))
    tb.close()
    tb.open(1)
    load_rates(tb, 1, "b", ("78",))
    tb.close()
    # One input beat, so the frame is taken in whole while its output is held
    tb.entry(1, 0, 0, 0, shorten=16 * tb.z)
    tb.commit(1)
    tb.cmd("CWHOLD 1")
    tb.enc_hold()
    tb.enc_frame(0)
    tb.enc_release()
    tb.enc_wait_sent()
    tb.idle(20)
    tb.read(COMMIT_STS, 1 << 8 | 1 << 12, 0x3333)
    tb.write(CT_WSEL, 0, err=1)

    tb.note("bank 0 referenced but no longer active")
    tb.entry(1, 0, 1, 0)
    tb.commit(1)
    tb.read(COMMIT_STS, 1 << 9 | 1 << 12, 0x3333)
    tb.write(CT_WSEL, 0, err=1)
    tb.read(CT_WSEL, 2)
    tb.cmd("CWHOLD 0")
    tb.cw_wait()
    tb.poll(COMMIT_STS, 1 << 9, 0x3333, 2000)
    tb.open(0)
    tb.read(CT_WSEL, 0)
    tb.close()
    tb.write(CT_WSEL, 1, err=1)
    tb.enc_hold()
    for _ in range(3):
        tb.enc_frame(0)
    tb.enc_release()
    finish(tb)


def t_enc_reset(tb):
    """Reset with the encoder idle, in mid-frame and with its output held, then a first beat."""
    codec_setup(tb)
    tb.cmd("CWBP 100")
    tb.enc_hold()
    encoder_traffic(tb, 4)
    tb.enc_release()
    tb.cw_wait()

    tb.note("reset with the encoder idle")
    tb.reset(4)
    tb.read(CT_WSEL, 2)
    tb.read(MCS_ACTIVE + 64, 0)
    tb.read(COMMIT_STS, 0)
    codec_setup(tb)
    tb.enc_hold()
    encoder_traffic(tb, 3)
    tb.enc_release()
    tb.cw_wait()

    tb.note("reset in the middle of an encoder frame")
    tb.enc_hold()
    tb.enc_frame(0, pause=(1, 400))
    tb.enc_frame(1)
    tb.enc_release()
    tb.idle(40)
    tb.reset(3)
    tb.read(HDR_DROP[1], 0)
    tb.read(LEN_ERR[1], 0)
    codec_setup(tb)
    tb.enc_hold()
    encoder_traffic(tb, 3)
    tb.enc_release()
    tb.cw_wait()

    tb.note("reset with coded frames held at the output")
    tb.cmd("CWHOLD 1")
    tb.enc_hold()
    encoder_traffic(tb, 6)
    tb.enc_release()
    tb.idle(300)
    first = tb.enc_hold()
    tb.enc_release(first)
    tb.reset(3)
    tb.cmd("CWHOLD 0")
    # The script resumes at the edge that ends reset, before the first cycle is sampled
    tb.idle(2)
    tb.cmd("EFIRST")
    # The first beat after reset meets an empty map, so its frame is dropped
    tb.enc_frame(0, token=first)
    tb.enc_wait_sent()
    tb.idle(10)
    tb.read(HDR_DROP[1], 1)
    tb.read(IRQ_STATUS, 1 << 1, 1 << 1)

    tb.note("traffic after the resets")
    codec_setup(tb)
    tb.cmd("CWBP 70")
    tb.enc_hold()
    encoder_traffic(tb, 8)
    tb.enc_release()
    finish(tb)


def t_enc_tput(tb, frames=120):
    """Rate 9/10 with no shortening: five cycles a frame with the output always ready."""
    tb.open(0)
    load_rates(tb, 0, "a", ("910",))
    tb.close()
    tb.entry(1, 0, 0, 0)
    tb.commit(1)
    tb.cmd("CWBP 100")

    tb.note("source paced at the output rate")
    tb.cmd("EMARK")
    tb.enc_hold()
    for _ in range(frames):
        tb.enc_frame(0, gap=2)
    tb.enc_release()
    drain(tb, 20000 + 10 * frames)
    tb.cmd("ETPUT 0 1000000")

    tb.note("source back to back")
    tb.cmd("EMARK")
    tb.enc_hold()
    for _ in range(frames):
        tb.enc_frame(0)
    tb.enc_release()
    tb.enc_end(20000 + 10 * frames)
    tb.cmd("ETPUT 1000000 0")
    tb.end()


def t_enc_tput_long(tb):
    t_enc_tput(tb, 2000)


def t_codec_load(tb, frames=240):
    """Rate 3/4 with the decoder and the encoder both at full load."""
    tb.open(0)
    load_rates(tb, 0, "a", ("34",))
    tb.close()
    tb.entry(0, 0, 0, 0)
    tb.entry(1, 0, 0, 0)
    commit_both(tb)
    tb.set_ctrl(True)
    tb.cmd("GOV 1")
    tb.backpressure(100, 0, 0)
    tb.cmd("CWBP 100")
    tb.cmd("EMARK")
    tb.hold(0)
    tb.enc_hold()
    for _ in range(frames):
        tb.frame(0, 0, "awgn", float(tb.rng.uniform(4.5, 5.5)))
    for _ in range(frames * 2):
        tb.enc_frame(0)
    tb.release(0)
    tb.enc_release()
    finish(tb, 60000)
    tb.cmd("TPUT 0 0")
    tb.cmd("ETPUT 1000000 0")


# STATISTICS TESTS

# Cycles from the acceptance of the last egress beat of a window to WIN_MEAN and
# IRQ_STATUS.WIN showing that window
WIN_MEAN_LATENCY = 3
LENGTH_ERRORS = ("early", "late", "keep_mid", "keep_last", "keep_extra")


def stat_begin(tb):
    tb.cmd(f"WINLAT {WIN_MEAN_LATENCY}")


def keep_history(tb):
    """Governor-cut frames are checked against the model's history, which the bench
    otherwise writes only up to Z = 16."""
    tb.history = True


def snapshot_under_traffic(tb):
    tb.write(STAT_SNAP, 1)
    tb.cmd("STATALL 1")


def model_counts(tb, counters=(stats.FRAMES,)):
    """The testbench's counts since reset against the model's expected frames of this phase."""
    counts = tb.delivered_statistics(tb.phase)
    for s in range(2):
        for e in range(16):
            for k in counters:
                tb.cmd(f"STATMODEL {s} {e} {k} {counts.read(s, e, k)}")


def error_counters(tb):
    """HDR_DROP and LEN_ERR of both streams against the frames sent since the last reset."""
    drops = [0, 0]
    errors = [0, 0]
    for port in range(tb.ports):
        for line in tb.src[port]:
            fields = line.split()
            if fields[0] == "F" and int(fields[2]) == tb.phase and fields[5] == "0":
                drops[tb.port_stream(port)] += 1
    for line in tb.enc:
        fields = line.split()
        if fields[0] == "F" and int(fields[2]) == tb.phase and fields[5] == "0":
            drops[1] += 1
    for s in range(2):
        for line in tb.exp[s]:
            fields = line.split()
            if fields[0] == "X" and int(fields[2]) == tb.phase:
                errors[s] += int(fields[3], 16) >> 23 & 1
    for line in tb.cw:
        fields = line.split()
        if int(fields[2]) == tb.phase:
            errors[1] += int(fields[3], 16) >> 5 & 1
    for s in range(2):
        tb.read(HDR_DROP[s], drops[s])
        tb.read(LEN_ERR[s], errors[s])
        tb.cmd(f"FIG stream{s}_hdr_drop {drops[s]} len_err {errors[s]}")


def error_frames(tb, port, entries=range(13)):
    """One frame of every header and length error on a port."""
    stream = tb.port_stream(port)
    tb.frame(port, 14, "random")
    tb.frame(port, int(tb.rng.choice(list(entries))), "random", stream=1 - stream)
    for kind in LENGTH_ERRORS:
        entry = int(tb.rng.integers(0, 4 if kind == "early" else 13))
        tb.frame(port, entry, "awgn", 3.0, error=kind)


def mixed_traffic(tb, frames, errors=True):
    """Good frames with header and length errors on every port, at mixed SNR."""
    for port in range(tb.ports):
        if errors:
            error_frames(tb, port)
        for _ in range(frames):
            pick = tb.rng.random()
            if errors and pick < 0.1:
                tb.frame(port, int(tb.rng.integers(13, 16)), "random")
            elif errors and pick < 0.2:
                kind = str(tb.rng.choice(LENGTH_ERRORS))
                entry = int(tb.rng.integers(0, 4 if kind == "early" else 13))
                tb.frame(port, entry, "awgn", 3.0, error=kind)
            else:
                tb.frame(port, int(tb.rng.integers(0, 13)), "awgn",
                         float(tb.rng.uniform(1.0, 5.0)))


def encoder_errors(tb):
    """Every header and length error on the encoder input, between good frames."""
    tb.enc_frame(14)
    tb.enc_frame(int(tb.rng.integers(0, 13)), stream=0)
    for kind in LENGTH_ERRORS:
        tb.enc_frame(int(tb.rng.integers(0, 4 if kind == "early" else 13)), error=kind)
        tb.enc_frame(int(tb.rng.integers(0, 13)))


def overload(tb, frames):
    """Frames of random LLRs at full rate, which fill the cores so the governor cuts."""
    for port in range(tb.ports):
        for _ in range(frames):
            tb.frame(port, int(tb.rng.integers(0, 4)), "random")


def aborts(tb):
    """On every port in turn, a frame whose first beat waited is closed by ING_ABORT.

    With every core parked the buffer takes 16 frames, so the next first beat
    waits. The snapshot right after the abort must hold its stall cycles.
    """
    for p in range(tb.ports):
        tb.note(f"frame closed by ING_ABORT after its first beat waited, port {p}")
        tb.write(CORE_PARK, all_cores(tb))
        tb.hold(p)
        for _ in range(16):
            tb.frame(p, 0, "awgn", 4.0)
        tb.frame(p, int(tb.rng.integers(0, 4)), "awgn", 4.0, error="abort")
        tb.release(p)
        tb.cmd(f"WAIT_SRC {p} {tb.frame_count[p] - 1} 20000")
        tb.cmd(f"WAIT_STALL {p} 200")
        tb.idle(40)
        tb.write(CORE_PARK, 0)
        tb.wait_sent(p)
        tb.idle(20)
        tb.write(ING_ABORT, 1 << tb.port_stream(p))
        snapshot(tb)
        tb.cmd(f"STATMIN 40 {stats.BACKPRESSURE}")
    if tb.build == "trx":
        tb.note("encoder frame closed by ING_ABORT")
        tb.enc_hold()
        tb.enc_frame(12)
        tb.enc_frame(int(tb.rng.integers(0, 4)), error="abort")
        tb.enc_release()
        tb.enc_wait_sent()
        tb.idle(20)
        tb.write(ING_ABORT, 2)
        snapshot(tb)


def stat_invalidate(tb):
    for s in range(2):
        for e in (13, 14, 15):
            tb.invalidate(s, e)
    commit_both(tb)


def run_checks(tb, frames):
    """Counts since reset that the run must have produced, so no check passes on idle ports."""
    tb.cmd(f"STATRUN {frames} {stats.FRAMES} -1")
    for s in range(2):
        tb.cmd(f"STATRUN 1 {stats.BACKPRESSURE} {s}")
    tb.cmd(f"STATRUN 1 {stats.PARITY_FAIL} -1")


def t_stat_mixed(tb):
    """Every counter of a mixed run against the testbench's counts, with snapshots under traffic."""
    keep_history(tb)
    codec_setup(tb)
    stat_invalidate(tb)
    stat_begin(tb)
    tb.cmd("GOV 1")
    tb.note("counts read 0 before the first snapshot")
    tb.cmd("STATALL")
    tb.cmd("CWBP 60")
    for half, et in enumerate((True, False)):
        tb.set_ctrl(et)
        tb.backpressure(60, 150, 40)
        base = tb.exp_count[0]
        tb.hold_all()
        mixed_traffic(tb, 30)
        if tb.build == "trx":
            tb.enc_hold()
            encoder_errors(tb)
            encoder_traffic(tb, 20, entries=range(13), errors=("early", "late", "keep_mid"))
            tb.enc_release()
        tb.release_all()
        tb.cmd(f"WAIT_IDX 0 {base + 8} 40000")
        tb.note(f"snapshot under traffic, half {half}")
        snapshot_under_traffic(tb)
        tb.idle(int(tb.rng.integers(50, 300)))
        snapshot(tb)
        drain(tb, 60000)

        tb.note(f"governor cuts at full load, half {half}")
        tb.backpressure(100, 0, 0)
        base = tb.exp_count[0]
        tb.hold_all()
        # Enough frames to fill the slots, the load stages and the buffer up
        # to the first threshold
        overload(tb, 100)
        tb.release_all()
        tb.cmd(f"WAIT_IDX 0 {base + 20} 40000")
        snapshot_under_traffic(tb)
        drain(tb, 60000)
    aborts(tb)
    if tb.build == "trx":
        tb.enc_end()
    tb.end()
    tb.note("snapshot after the run")
    snapshot(tb)
    model_counts(tb)
    error_counters(tb)
    tb.cmd("STATDONE 6")
    run_checks(tb, 200)
    for s in streams(tb):
        tb.cmd(f"STATRUN 1 {stats.GOV_CUT} {s}")
    tb.note("no event since the last snapshot")
    snapshot(tb)
    tb.cmd(f"STATMIN 0 {stats.FRAMES}")


def t_stat_window(tb):
    """Windowed mean iteration counts and every counter against the model, governor off."""
    codec_setup(tb)
    stat_invalidate(tb)
    disable_governor(tb)
    stat_begin(tb)
    tb.write(IRQ_STATUS, 0xFF)
    tb.write(IRQ_ENABLE, 1 << 6)
    window_streams = streams(tb)
    windows = [stats.Window(), stats.Window()]
    delivered = [0, 0]

    def apply(log2n):
        word = log2n[0] | log2n[1] << 8
        tb.write(WIN_CFG, word)
        tb.read(WIN_CFG, word)
        for s in range(2):
            windows[s].configure(log2n[s])

    def run(frames, et):
        tb.set_ctrl(et)
        tb.hold_all()
        traffic(tb, frames, entries=range(13), ebn0=(1.0, 4.5))
        tb.release_all()
        for _ in range(4):
            tb.idle(int(tb.rng.integers(50, 200)))
            for s in window_streams:
                tb.cmd(f"PRINT win_mean{s}_under_traffic {WIN_MEAN[s]:x}")
        drain(tb)
        tb.idle(WIN_MEAN_LATENCY)
        completed = False
        for s in window_streams:
            counts = tb.iteration_counts(s)
            for it in counts[delivered[s]:]:
                completed |= windows[s].deliver(it) and s == 0
            delivered[s] = len(counts)
            tb.read(WIN_MEAN[s], windows[s].value)
        return completed

    tb.backpressure(80, 0, 0)
    tb.note("windows of 4 and 8 frames")
    apply((2, 3))
    if run(30, True):
        tb.read(IRQ_STATUS, 1 << 6, 1 << 6)
        tb.cmd("IRQ 1")
        tb.write(IRQ_STATUS, 0xC0)
        tb.cmd("IRQ 0")
    tb.note("restart with windows of 1 and 2 frames")
    apply((0, 1))
    run(9, False)
    tb.note("a window of 4096 frames does not complete")
    apply((12, 12))
    run(6, True)
    tb.write(WIN_CFG, 13, err=1)
    tb.write(WIN_CFG, 13 << 8, err=1)
    tb.write(WIN_CFG, 1 << 4, err=1)
    tb.read(WIN_CFG, 12 | 12 << 8)
    tb.write(STAT_SNAP, 1)
    model_statistics(tb)
    tb.cmd("STATALL 1")
    tb.cmd("WINSUM")
    tb.end()


def t_stat_stall(tb):
    """Egress stall with every port stalled, then one-beat frames back to back with errors."""
    keep_history(tb)
    tb.open(0)
    load_rates(tb, 0, "a", ("45", "34", "910"))
    tb.close()
    z = tb.z
    for s in range(2):
        tb.entry(s, 0, 0, 0, shorten=16 * z, punct=True)
        tb.entry(s, 1, 0, 1, shorten=16 * z)
        tb.entry(s, 2, 0, 2)
        tb.entry(s, 3, 0, 1, shorten=16 * z, max_iter=2)
    commit_both(tb)
    tb.set_ctrl(True)
    tb.cmd("GOV 1")
    stat_begin(tb)

    tb.note("egress stalled until every port stalls")
    tb.cmd("HOLD 1")
    tb.cmd("CWHOLD 1")
    for p in range(tb.ports):
        tb.hold(p)
        for _ in range(110 if tb.ports == 1 else 80):
            tb.frame(p, int(tb.rng.integers(0, 4)), "awgn", float(tb.rng.uniform(2.0, 5.0)))
        tb.release(p)
    if tb.build == "trx":
        tb.enc_hold()
        encoder_traffic(tb, 30, entries=range(4))
        tb.enc_release()
    tb.idle(3000)
    for p in range(tb.ports):
        tb.cmd(f"WAIT_STALL {p} 100")
    snapshot(tb)
    tb.cmd("CWHOLD 0")
    tb.backpressure(100, 0, 0)
    tb.cmd("HOLD 0")
    tb.idle(int(tb.rng.integers(30, 120)))
    snapshot_under_traffic(tb)
    drain(tb, 60000)
    snapshot(tb)

    tb.note("one-beat frames with errors after a stall")
    for s in range(2):
        for e in (13, 14, 15):
            tb.invalidate(s, e)
    commit_both(tb)
    tb.cmd("HOLD 1")
    tb.backpressure(100, 0, 0)
    tb.cmd("CWBP 50")
    for p in range(tb.ports):
        tb.hold(p)
        for i in range(60):
            pick = tb.rng.random()
            if pick < 0.1:
                tb.frame(p, 13, "random")
            elif pick < 0.2:
                tb.frame(p, int(tb.rng.integers(0, 2)), "awgn", 3.0,
                         error=str(tb.rng.choice(["late", "keep_last", "keep_extra"])))
            else:
                tb.frame(p, int(tb.rng.choice([0, 1, 3])), "awgn", float(tb.rng.uniform(3.0, 6.0)))
        tb.release(p)
    if tb.build == "trx":
        tb.enc_hold()
        encoder_traffic(tb, 30, entries=[0, 1, 3, 13], errors=("late", "keep_last"))
        tb.enc_release()
    tb.idle(2500)
    tb.cmd("HOLD 0")
    tb.idle(int(tb.rng.integers(20, 100)))
    snapshot_under_traffic(tb)
    for _ in range(2):
        tb.idle(int(tb.rng.integers(20, 100)))
        snapshot(tb)
    tb.backpressure(70, 50, 10)
    if tb.build == "trx":
        tb.enc_end(60000)
    tb.end(60000)
    snapshot(tb)
    model_counts(tb)
    tb.cmd("STATDONE 7")
    run_checks(tb, 100)


def t_stat_reset_traffic(tb):
    """Reset under traffic: counts read 0 until a snapshot, then count only later events."""
    keep_history(tb)
    codec_setup(tb)
    stat_invalidate(tb)
    stat_begin(tb)
    tb.backpressure(60, 120, 30)
    tb.cmd("CWBP 60")

    def run(frames):
        base = tb.exp_count[0]
        tb.hold_all()
        mixed_traffic(tb, frames)
        if tb.build == "trx":
            tb.enc_hold()
            encoder_errors(tb)
            encoder_traffic(tb, frames, entries=range(13))
            tb.enc_release()
        tb.release_all()
        tb.cmd(f"WAIT_IDX 0 {base + 6} 40000")

    tb.note("traffic before the reset")
    run(30)
    snapshot_under_traffic(tb)
    tb.idle(int(tb.rng.integers(20, 60)))
    tb.reset(3)
    tb.note("every count reads 0 after the reset")
    tb.cmd("STATALL")
    tb.read(WIN_MEAN[0], 0)
    tb.read(WIN_MEAN[1], 0)
    tb.write(STAT_SNAP, 1)
    tb.cmd("STATALL")

    tb.note("traffic after the reset")
    codec_setup(tb)
    stat_invalidate(tb)
    tb.backpressure(60, 120, 30)
    run(20)
    snapshot_under_traffic(tb)
    if tb.build == "trx":
        tb.enc_end()
    tb.end()
    snapshot(tb)
    model_counts(tb)
    error_counters(tb)
    tb.cmd("STATDONE 4")
    run_checks(tb, 20)


def t_stat_meet(tb):
    """STAT_SNAP, WIN_MEAN reads and the WIN cause's W1C placed on the cycle of a delivery."""
    tb.open(0)
    load_rates(tb, 0, "a", ("34",))
    tb.close()
    # One egress beat per frame, so the held beat is always a frame's last
    for s in range(2):
        tb.entry(s, 0, 0, 0, shorten=16 * tb.z)
    commit_both(tb)
    tb.set_ctrl(True)
    stat_begin(tb)
    tb.write(WIN_CFG, 0)
    tb.cmd("HOLD 1")
    for s in streams(tb):
        port = s
        tb.note(f"stream {s}")
        tb.hold(port)
        for _ in range(11):
            tb.frame(port, 0, "awgn", 5.0)
        tb.release(port)
        tb.wait_sent(port)
        for _ in range(2):
            tb.cmd(f"SNAPEND {s} 5000")
            tb.cmd("STATALL 1")
        for delay in (0, 1, 2, 3, WIN_MEAN_LATENCY):
            tb.cmd(f"WINREAD {s} {delay} 5000")
        tb.write(IRQ_ENABLE, 1 << (6 + s))
        tb.cmd(f"IRQMEET {s} 5000")
        tb.write(IRQ_ENABLE, 0)
        tb.write(IRQ_STATUS, 0xFF)
        tb.wait_out(s)
    tb.cmd("HOLD 0")
    tb.end()
    snapshot(tb)
    model_counts(tb, [k for k in range(stats.COUNTERS) if k != stats.BACKPRESSURE])
    tb.cmd("STATDONE 3")
    tb.cmd("WINSUM")


# Cycles a first beat waits behind the parked cores before they are released
SNAP_STALL = 40
SNAP_OFFSETS = (-1, 0, 1)
# One APB master places two access cycles at least two cycles apart
ABORT_OFFSETS = (-2, 2)


def parked_fill(tb, port):
    """Every core parked and 16 frames in the buffer, so the next first beat on the port waits."""
    tb.write(CORE_PARK, all_cores(tb))
    tb.hold(port)
    for _ in range(16):
        tb.frame(port, 0, "awgn", 4.0)
    return tb.frame_count[port]


def release_stalled(tb, port, first, measure=True):
    """Release the port and let frame first wait on its first beat behind the fill."""
    tb.release(port)
    tb.cmd(f"WAIT_SRC {port} {first} 20000")
    tb.cmd(f"WAIT_STALL {port} 2000")
    tb.idle(SNAP_STALL)
    if measure:
        tb.cmd(f"SNAPUNPARK {port} 99 {SNAP_STALL} 5000")


def interval_check(tb, full):
    """Every counter, or only BACKPRESSURE and FRAMES of every set to save read time."""
    tb.cmd("STATALL" if full else f"STATPART {stats.BACKPRESSURE} {stats.FRAMES}")


def snap_round_end(tb, port, full):
    interval_check(tb, full)
    tb.wait_sent(port)
    tb.wait_out(tb.port_stream(port))


def beats_of_last_frame(tb, port):
    lines = tb.src[port]
    start = max(i for i, line in enumerate(lines) if line.startswith("F "))
    return sum(line.startswith("B ") for line in lines[start:])


def snap_at_last(tb, port, offset, error=None, full=False):
    first = parked_fill(tb, port)
    if error is None:
        tb.frame(port, int(tb.rng.integers(0, 13)), "awgn", float(tb.rng.uniform(2.0, 5.0)))
    else:
        entry = int(tb.rng.integers(0, 4 if error == "early" else 13))
        tb.frame(port, entry, "awgn", 3.0, error=error)

    # A frame cut to one beat has its TLAST on the waiting first beat
    if beats_of_last_frame(tb, port) > 1:
        tb.cmd(f"GATE {port} {first} 1")
        release_stalled(tb, port, first)
        tb.cmd(f"SNAPIN {1 << port} {offset} {SNAP_STALL} 5000")
    else:
        release_stalled(tb, port, first, measure=False)
        tb.cmd(f"SNAPUNPARK {port} {offset} {SNAP_STALL} 5000")
    snap_round_end(tb, port, full)


def snap_at_abort(tb, port, offset):
    first = parked_fill(tb, port)
    tb.frame(port, int(tb.rng.integers(0, 4)), "awgn", 4.0, error="abort")
    tb.cmd(f"GATE {port} {first + 1} 0")
    tb.frame(port, int(tb.rng.integers(0, 13)), "awgn", 4.0)
    release_stalled(tb, port, first)
    tb.cmd(f"SNAPABORT {port} {offset} {SNAP_STALL} 5000")
    snap_round_end(tb, port, False)


def snap_at_bad_header(tb, port, offset, kind):
    first = parked_fill(tb, port)
    if kind == "stream":
        tb.frame(port, int(tb.rng.integers(0, 13)), "random", stream=1 - tb.port_stream(port))
    else:
        tb.frame(port, kind, "random")
    release_stalled(tb, port, first, measure=False)
    tb.cmd(f"SNAPUNPARK {port} {offset} {SNAP_STALL} 5000")
    snap_round_end(tb, port, False)


# Rate 9/10 with no shortening, three input beats for five coded beats
ENCODER_ENTRY = 3


def encoder_backlog(tb):
    """More frames than the encoder takes while its coded output is held, so its input stalls."""
    tb.cmd("CWHOLD 1")
    tb.enc_hold()
    for _ in range(12):
        tb.enc_frame(ENCODER_ENTRY)


def encoder_backlog_end(tb):
    tb.enc_release()
    tb.idle(SNAP_STALL)
    tb.cmd("CWHOLD 0")


def encoder_drain(tb):
    tb.enc_wait_sent()
    tb.cw_wait()


def snap_at_every_last(tb, offset):
    """The TLASTs of every port, and of the encoder input in TRX, in one cycle."""
    tb.write(CORE_PARK, all_cores(tb))
    first = []
    for port in range(tb.ports):
        tb.hold(port)
        for _ in range(16 // tb.ports):
            tb.frame(port, 0, "awgn", 4.0)
        first.append(tb.frame_count[port])
        tb.cmd(f"GATE {port} {first[port]} 1")
        tb.frame(port, int(tb.rng.integers(0, 13)), "awgn", 4.0)
    mask = (1 << tb.ports) - 1
    if tb.build == "trx":
        encoder_backlog(tb)
        mask |= 1 << tb.ports
    tb.release_all()
    for port in range(tb.ports):
        tb.cmd(f"WAIT_SRC {port} {first[port]} 20000")
        tb.cmd(f"WAIT_STALL {port} 2000")
    if tb.build == "trx":
        tb.enc_release()
    tb.idle(SNAP_STALL)
    tb.write(CORE_PARK, 0)
    tb.cmd(f"SNAPIN {mask} {offset} 8 5000")
    interval_check(tb, False)
    for port in range(tb.ports):
        tb.wait_sent(port)
        tb.wait_out(tb.port_stream(port))
    if tb.build == "trx":
        encoder_drain(tb)


def t_stat_snap_edge(tb):
    """STAT_SNAP on, one cycle before and one cycle after ingress events that add backpressure."""
    codec_setup(tb)
    stat_invalidate(tb)
    disable_governor(tb)
    stat_begin(tb)
    for port in range(tb.ports):
        tb.note(f"TLAST of a good frame, port {port}")
        for offset in SNAP_OFFSETS:
            snap_at_last(tb, port, offset, full=offset == SNAP_OFFSETS[0])
        # A late TLAST comes beats after the last LLR, the case most open to an early count
        tb.note(f"TLAST of a frame with a length error, port {port}")
        for offset, error in zip(SNAP_OFFSETS, ("late", "late", "early")):
            snap_at_last(tb, port, offset, error)
        tb.note(f"ING_ABORT of a frame in progress, port {port}")
        for offset in ABORT_OFFSETS:
            snap_at_abort(tb, port, offset)
        tb.note(f"first beat of a frame with a header error, port {port}")
        for offset, kind in zip(SNAP_OFFSETS, (14, "stream", 15)):
            snap_at_bad_header(tb, port, offset, kind)
    if tb.build == "trx":
        encoder = tb.ports
        # The encoder input stalls on a last beat, which is taken a fixed delay after the
        # coded output runs again. That delay places the TLAST.
        tb.note("TLAST on the encoder input")
        encoder_backlog(tb)
        tb.enc_release()
        tb.cmd(f"CWDELAY {SNAP_STALL} 5000")
        encoder_drain(tb)
        for offset in SNAP_OFFSETS:
            encoder_backlog(tb)
            tb.enc_release()
            tb.idle(SNAP_STALL)
            tb.cmd(f"SNAPIN {1 << encoder} {offset} 8 5000")
            interval_check(tb, offset == SNAP_OFFSETS[0])
            encoder_drain(tb)
        tb.note("ING_ABORT of an encoder frame in progress")
        for offset in ABORT_OFFSETS:
            encoder_backlog(tb)
            tb.enc_frame(int(tb.rng.integers(0, 4)), error="abort")
            tb.cmd(f"GATE {encoder} {tb.enc_count} 0")
            tb.enc_frame(int(tb.rng.integers(0, 13)))
            encoder_backlog_end(tb)
            tb.cmd(f"SNAPABORT {encoder} {offset} 0 5000")
            interval_check(tb, False)
            encoder_drain(tb)
    tb.note("TLASTs of every input in one cycle")
    for offset in SNAP_OFFSETS:
        snap_at_every_last(tb, offset)
    if tb.build == "trx":
        tb.enc_end()
    tb.end()
    snapshot(tb)
    model_counts(tb, [k for k in range(stats.COUNTERS) if k != stats.BACKPRESSURE])
    error_counters(tb)
    tb.cmd(f"STATDONE {11 * tb.ports + 4}")
    run_checks(tb, 16 * 11 * tb.ports)


# REGISTER TESTS

def irq_bits(tb):
    return 9 if tb.fh else 8


def stat_counters(tb, stream):
    """Counters mapped for the stream, 16 for stream 0 of btn_fh and 13 otherwise."""
    return stats.FH_COUNTERS if tb.fh and stream == stats.HARQ_STREAM else stats.COUNTERS


def rw_registers(tb):
    """Address, reset value, a legal random value and illegal values of every RW register."""
    cores = tb.cores
    rsv_core = cores * SLOTS // 2
    rng = tb.rng

    def pick(low, high):
        return int(rng.integers(low, high + 1))

    gov_thr = [sum(pick(0, 16) << 8 * i for i in range(4)) for _ in range(2)]
    gov_lim = [sum(pick(0, 8) << 4 * i for i in range(4)) | pick(0, 15) << 16
               for _ in range(2)]
    table = [
        (CTRL, 0, 1, [2, 1 << 31]),
        (IRQ_ENABLE, 0, int(rng.integers(1, 1 << irq_bits(tb))), [1 << irq_bits(tb), 1 << 31]),
        (CORE_PARK, 0, int(rng.integers(1, 1 << cores)), [1 << cores] if cores < 32 else []),
        (GOV_THR[0], GOV_THR_RESET, gov_thr[0], [17, 17 << 24, 1 << 5, 1 << 31]),
        (GOV_THR[1], GOV_THR_RESET, gov_thr[1], [31 << 8, 1 << 7]),
        (GOV_LIM[0], GOV_LIM_RESET, gov_lim[0], [9, 9 << 12, 15 << 4, 1 << 20]),
        (GOV_LIM[1], GOV_LIM_RESET, gov_lim[1], [9 << 8, 1 << 31]),
        (DISP_WEIGHT, 1 | 1 << 8, pick(1, 15) | pick(1, 15) << 8, [0, 1, 1 << 8, 1 << 4 | 0x101]),
        (RSV_LBUF, 4 | 4 << 8, pick(0, 8) | pick(0, 8) << 8, [9, 9 << 8, 1 << 5]),
        (RSV_CORE, 8 | 8 << 8, pick(0, rsv_core) | pick(0, rsv_core) << 8,
         [rsv_core + 1, (rsv_core + 1) << 8, 1 << 6]),
        (RSV_ROB, 16 | 16 << 8, pick(0, ROB_DEPTH // 2) | pick(0, ROB_DEPTH // 2) << 8,
         [ROB_DEPTH // 2 + 1, (ROB_DEPTH // 2 + 1) << 8, 1 << 7]),
        (WIN_CFG, 6 | 6 << 8, pick(0, 12) | pick(0, 12) << 8, [13, 15 << 8, 1 << 4]),
    ]
    return table


RO_REGISTERS = [(COMMIT_STS, 0), (HDR_DROP[0], 0), (HDR_DROP[1], 0), (LEN_ERR[0], 0),
                (LEN_ERR[1], 0), (CORE_STS, 0), (LBUF_OCC, 0), (ROB_OCC, 0),
                (GOV_STS, 8 | 8 << 8), (WIN_MEAN[0], 0), (WIN_MEAN[1], 0),
                (VERSION, VERSION_VALUE)]


def t_regs_all(tb):
    """Reset value and access type of every register, and an access right after reset."""
    table = rw_registers(tb)
    read_only = RO_REGISTERS + ([(HARQ_VALID, 0)] if tb.fh else [])
    write_only = [CT_WSEL, COMMIT, ING_ABORT, IRQ_STATUS, STAT_SNAP]
    if tb.fh:
        write_only.append(HARQ_FLUSH)
    tb.note("reset values")
    tb.read(ID, id_value(tb))
    for addr, reset, _, _ in table:
        tb.read(addr, reset)
    for addr, reset in read_only:
        tb.read(addr, reset)
    for addr in write_only:
        tb.read(addr, 2 if addr == CT_WSEL else 0)
    for s in range(2):
        for e in range(16):
            for k in range(stat_counters(tb, s)):
                tb.read(stat_addr(s, e, k), 0)

    tb.note("read and write")
    for addr, reset, value, bad in table:
        tb.write(addr, value)
        tb.read(addr, value)
        for word in bad:
            tb.write(addr, word, err=1)
        tb.read(addr, value)
        tb.cmd(f"WS {addr:x} {reset:x} 7 1")
        tb.read(addr, value)

    tb.note("read-only, write-only and unmapped")
    for addr, reset in read_only + [(ID, id_value(tb))]:
        tb.write(addr, reset ^ 1, err=1)
    tb.read(ID, id_value(tb))
    for data in (VERSION_VALUE, 0xFFFFFFFF):
        tb.write(VERSION, data, err=1)
    tb.read(VERSION, VERSION_VALUE)
    for addr, _, value, _ in table:
        tb.read(addr, value)
    tb.write(STAT_SNAP, 2, err=1)
    tb.write(STAT_SNAP, 1)
    tb.read(STAT_SNAP, 0)
    tb.write(stat_addr(0, 0, 0), 1, err=1)
    holes = [stat_addr(0, 0, 13), stat_addr(0, 3, 15), stat_addr(1, 15, 13), 0x1800, 0x007C,
             0x00FC, 0x1002]
    if tb.fh:
        holes = [stat_addr(1, 0, 13), stat_addr(1, 3, 15)] + holes[2:] + [0x0088]
    for addr in holes:
        tb.read(addr, 0, 0, err=1)
        tb.write(addr, 0, err=1)
    tb.read(stat_addr(1, 15, 12), 0)

    # HARQ registers
    if tb.fh:
        for addr in (stat_addr(0, 0, 13), stat_addr(0, 3, 15)):
            tb.write(addr, 1, err=1)
            tb.read(addr, 0)
        tb.write(HARQ_VALID, 0xFFFF, err=1)
        tb.write(HARQ_FLUSH, 1 << 16, err=1)
        tb.write(HARQ_FLUSH, 1 << 31 | 1, err=1)
        tb.harq_flush(0xFFFF)
        tb.read(HARQ_FLUSH, 0)
        tb.read_harq_valid()

    tb.note("an access in the first cycle after reset")
    tb.reset(3)
    addr, reset, _, _ = table[3]
    tb.read(addr, reset)
    for addr, reset, _, _ in table:
        tb.read(addr, reset)
    tb.read(GOV_STS, 8 | 8 << 8, 0xF0F)
    tb.reset(3)
    tb.write(GOV_LIM[1], 0x12345)
    tb.read(GOV_LIM[1], 0x12345)
    tb.reset(2)
    tb.read(stat_addr(0, 0, 0), 0)
    tb.read(GOV_LIM[1], GOV_LIM_RESET)
    tb.reset(2)
    tb.read(VERSION, VERSION_VALUE)
    tb.cmd("IRQ 0")

    tb.note("accesses whose access phase is the first cycle after reset")
    tb.write(WIN_CFG, 3 | 9 << 8)
    reset_access(tb, False, WIN_CFG, 6 | 6 << 8)
    reset_access(tb, False, VERSION, VERSION_VALUE)
    if tb.fh:
        reset_access(tb, False, HARQ_VALID, 0)
        reset_access(tb, True, HARQ_FLUSH, 0xFFFF)
    tb.write(GOV_THR[0], 0)
    reset_access(tb, True, STAT_SNAP, 1)
    tb.read(GOV_THR[0], GOV_THR_RESET)
    tb.cmd("STATALL")
    tb.end()


def reset_access(tb, write, addr, data, cycles=3):
    """Reset with a setup phase in its last cycle, so the access ends in the first cycle after."""
    tb.cmd(f"RSTA {cycles} {int(write)} {addr:x} {data:x} ffffffff")
    tb.phase += 1
    tb.clear_state()


def t_stat_reset(tb):
    """Reset ends the interval with no snapshot, so every count reads 0 again."""
    codec_setup(tb)
    tb.backpressure(70, 0, 0)
    tb.hold(0)
    traffic(tb, 12, entries=range(4))
    if tb.build == "trx":
        tb.enc_hold()
        encoder_traffic(tb, 6, entries=range(4))
        tb.enc_release()
    tb.release(0)
    if tb.ports > 1:
        tb.release(1)
    if tb.build == "trx":
        tb.enc_end()
    tb.end()
    snapshot(tb)
    model_frames(tb)
    tb.cmd(f"STATMIN 12 {stats.FRAMES}")
    tb.write(WIN_CFG, 1 | 2 << 8)
    tb.reset(3)
    tb.cmd("STATALL")
    tb.read(stat_addr(0, 0, 0), 0)
    tb.read(WIN_CFG, 6 | 6 << 8)
    tb.read(WIN_MEAN[0], 0)
    tb.write(STAT_SNAP, 1)
    tb.cmd("STATALL")
    tb.end()


def t_hdr_wait(tb):
    """A bad-header first beat waits for a buffer slot like a good one."""
    tb.open(0)
    load_rates(tb, 0, "a", ("910",))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
    commit_all(tb)
    tb.set_ctrl(True)
    port = 0
    stream = tb.port_stream(port)
    tb.cmd("HOLD 1")
    first_token = tb.token[port] + 1
    first_index = tb.exp_count[stream]
    # STEP sees one frame finish per pair, so the pairs must outnumber twice the frames in flight
    count = 240
    for _ in range(count):
        tb.hold(port)
        tb.frame(port, 5, "random")
        tb.frame(port, 0, "awgn", 4.0)
    tb.cmd(f"STEP {port} {first_token} {first_token + count - 1} {first_index}")
    tb.idle(100)
    tb.cmd(f"STEPDROP {port}")
    tb.cmd("HOLD 0")
    tb.end()
    tb.read(LEN_ERR[stream], 0)


# DATAPATH TESTS

LANE_CASES = Path(__file__).resolve().parents[1] / "tests" / "cases" / "lanes"
LANE_KINDS = ("awgn", "awgn", "clean", "random", "saturated", "zero")


def lane_codes(tb):
    """The sixteen codes of the lane cases, refused unless they reach every
    lane choice (and at Z = 16 every shift and rotation step of every column
    and every rotation step of every lane)."""
    spec = importlib.util.spec_from_file_location("gen_lanes", LANE_CASES / "gen_lanes.py")
    gen_lanes = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(gen_lanes)
    loaded = [codes.load(path) for path in gen_lanes.paths(tb.z)]
    cover = gen_lanes.coverage(loaded)
    full = ["lane_choices"]
    if tb.z <= gen_lanes.FULL_Z:
        full += ["column_shifts", "rotation_steps", "lane_rotations"]
    for name in ("lane_choices", "column_shifts", "rotation_steps", "lane_rotations",
                 "last_records"):
        seen, every = cover[name]
        if name in full and seen != every:
            raise ValueError(f"lane codes reach {seen} of {every} {name}")
        tb.cmd(f"FIG lane_codes_{name} {seen} of {every}")
    return loaded


def t_lane_cover(tb, rounds=2, frames=8):
    """Sixteen codes that together place a block on every lane choice, at full load.

    Entry e names code e % 8 of bank e // 8, with 4 to 10 rows, offsets 0 to 3,
    rows of 1, 2 and 32 blocks, and MAX_ITER from 1 to 8, so the slots of a
    core hold frames of different codes and stop at different times.
    """
    loaded = lane_codes(tb)
    disable_governor(tb)
    for bank in range(2):
        tb.open(bank)
        for n in range(8):
            tb.load(bank, n, loaded[8 * bank + n])
        tb.close()
    for s in streams(tb):
        for e in range(16):
            if e % 4 == 3:
                tb.entry(s, e, e // 8, e % 8, shorten=8 * int(tb.rng.integers(1, 2 * tb.z + 1)),
                         punct=bool(e & 4), max_iter=int(tb.rng.integers(1, 9)))
            elif e % 4 == 2:
                tb.entry(s, e, e // 8, e % 8, max_iter=int(tb.rng.integers(2, 8)))
            else:
                tb.entry(s, e, e // 8, e % 8)
    commit_all(tb)

    # Early termination on, then off so that clean frames saturate their APP values
    for rnd in range(rounds):
        tb.backpressure(100 if rnd == 0 else 85, 0, 0)
        tb.hold_all()
        tb.set_ctrl(rnd == 0)
        for p in range(tb.ports):
            for e in tb.rng.permutation(np.repeat(np.arange(16), frames)):
                kind = str(tb.rng.choice(LANE_KINDS))
                tb.frame(p, int(e), kind, float(tb.rng.uniform(3.5, 6.5)))
        tb.release_all()
        for p in range(tb.ports):
            tb.wait_sent(p)
    tb.end(60000)


TESTS = {
    "enc_rates": t_enc_rates,
    "enc_hdr": t_enc_hdr,
    "enc_len": t_enc_len,
    "enc_abort": t_enc_abort,
    "enc_bp": t_enc_bp,
    "enc_commit": t_enc_commit,
    "enc_wsel": t_enc_wsel,
    "enc_reset": t_enc_reset,
    "enc_tput": t_enc_tput,
    "enc_tput_long": t_enc_tput_long,
    "codec_load": t_codec_load,
    "stat_mixed": t_stat_mixed,
    "stat_window": t_stat_window,
    "stat_stall": t_stat_stall,
    "stat_reset": t_stat_reset,
    "stat_reset_traffic": t_stat_reset_traffic,
    "stat_meet": t_stat_meet,
    "stat_snap_edge": t_stat_snap_edge,
    "regs_all": t_regs_all,
    "hdr_wait": t_hdr_wait,
    "lane_cover": t_lane_cover,
}
