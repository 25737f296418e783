import argparse
import importlib
import subprocess
import sys
import time
import zlib
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

from gen_top import (COMMIT, COMMIT_STS, CORE_PARK, CORE_STS, CT_WSEL, CTRL, DISP_WEIGHT,
                     GOV_LIM, GOV_LIM_RESET, GOV_STS, GOV_THR, GOV_THR_RESET, HDR_DROP, ID,
                     ING_ABORT, IRQ_ENABLE, IRQ_STATUS, LBUF_OCC, LEN_ERR, MCS_ACTIVE, MCS_SHADOW,
                     NO_BLOCK, RATE_NAMES, ROB_OCC, RSV_ROB, VERSION, VERSION_VALUE, WIN_CFG,
                     WIN_MEAN, Bench, code_addr, codes, ct_addr, mcs_word, stat_addr)
from tests_harq import HARQ_TESTS
from tests_sched import SCHED_TESTS


# SETUP HELPERS

def load_rates(tb, bank, family="a", rates=RATE_NAMES, first=0, offset=None):
    """Load one code per rate into codes first, first + 1, ... of a bank."""
    loaded = []
    for i, rate in enumerate(rates):
        code = codes.load_code(family, rate, tb.z)
        if offset is not None:
            code = code.with_offset(offset)
        tb.load(bank, first + i, code)
        loaded.append(code)
    return loaded


def rate_entries(tb, stream, bank, count=4, first_code=0):
    """Entries 0-15: plain, shortened and punctured, punctured, and extreme settings."""
    z = tb.z
    for e in range(16):
        code = first_code + e % count
        group = e // 4
        if group == 0:
            tb.entry(stream, e, bank, code)
        elif group == 1:
            tb.entry(stream, e, bank, code, shorten=8 * int(tb.rng.integers(1, 2 * z + 1)),
                     punct=True)
        elif group == 2:
            tb.entry(stream, e, bank, code, punct=True, max_iter=int(tb.rng.integers(3, 9)))
        else:
            tb.entry(stream, e, bank, code, shorten=16 * z, punct=bool(e & 1),
                     max_iter=int(tb.rng.integers(1, 9)))


def governor_off(tb):
    """Thresholds of 0 keep every stream at its MAX_ITER, as the tests before the governor expect."""
    for s in range(2):
        tb.write(GOV_THR[s], 0)


def standard_setup(tb, family="a", et=True):
    governor_off(tb)
    tb.open(0)
    load_rates(tb, 0, family)
    tb.close()
    for s in streams(tb):
        rate_entries(tb, s, 0)
    commit_all(tb)
    tb.set_ctrl(et)


def rate910_setup(tb):
    """One rate 9/10 code in bank 0, named by entry 0 of every stream."""
    tb.open(0)
    load_rates(tb, 0, "a", ("910",))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
    commit_all(tb)


def streams(tb):
    return [0, 1] if tb.build == "rx2" else [0]


def commit_all(tb):
    mask = 0
    for s in streams(tb):
        mask |= 1 << s
    tb.write(COMMIT, mask)
    for s in streams(tb):
        tb.active[s] = list(tb.shadow[s])
        for e in range(16):
            word = tb.shadow[s][e]
            if word & 1 and (word >> 1 & 1) == tb.open_bank:
                tb.open_bank = None
    tb.poll(COMMIT_STS, 0, 3)


def traffic(tb, frames, entries=range(16), ebn0=(2.0, 5.0), gaps=False, kinds=None):
    for port in range(tb.ports):
        for _ in range(frames):
            entry = int(tb.rng.choice(list(entries)))
            kind = "awgn" if kinds is None else str(tb.rng.choice(kinds))
            gap = int(tb.rng.integers(0, 12)) if gaps and tb.rng.random() < 0.4 else 0
            beat_gap = int(tb.rng.integers(0, 3)) if gaps and tb.rng.random() < 0.2 else 0
            tb.frame(port, entry, kind, float(tb.rng.uniform(*ebn0)), gap=gap, beat_gap=beat_gap)


def all_cores(tb):
    return (1 << tb.cores) - 1


def upper_cores(tb):
    """The upper half of the cores (4 to 7 of eight)."""
    return all_cores(tb) & ~((1 << (tb.cores // 2)) - 1)


def id_value(tb):
    build = 2 if tb.fh else 1 if tb.build == "rx2" else 0
    return 0xB7 | build << 8 | tb.z << 12 | tb.cores << 20 | 4 << 28


# TESTS

def t_regs(tb):
    tb.note("reset values")
    tb.read(ID, id_value(tb))
    tb.read(VERSION, VERSION_VALUE)
    for addr, value in [(CTRL, 0), (CT_WSEL, 2), (COMMIT, 0), (COMMIT_STS, 0), (ING_ABORT, 0),
                        (IRQ_STATUS, 0), (IRQ_ENABLE, 0), (HDR_DROP[0], 0), (HDR_DROP[1], 0),
                        (LEN_ERR[0], 0), (LEN_ERR[1], 0), (CORE_PARK, 0), (CORE_STS, 0),
                        (LBUF_OCC, 0), (ROB_OCC, 0)]:
        tb.read(addr, value)
    for s in range(2):
        for e in range(16):
            tb.read(MCS_SHADOW + 64 * s + 4 * e, 0)
            tb.read(MCS_ACTIVE + 64 * s + 4 * e, 0)
    tb.cmd("IRQ 0")

    tb.note("read and write")
    tb.write(CTRL, 1)
    tb.read(CTRL, 1)
    tb.write(CTRL, 0)
    tb.write(IRQ_ENABLE, 0xFF)
    tb.read(IRQ_ENABLE, 0xFF)
    tb.write(IRQ_ENABLE, 0)
    park = (1 << tb.cores) - 1
    tb.write(CORE_PARK, park)
    tb.read(CORE_PARK, park)
    tb.poll(CORE_STS, park, 0xFF, 200)
    tb.write(CORE_PARK, 0)
    tb.poll(CORE_STS, 0, 0xFF, 200)
    tb.write(ING_ABORT, 1)
    tb.read(ING_ABORT, 0)
    tb.read(LEN_ERR[0], 0)
    # SHORTEN stays within 16Z, which is 64 at Z = 4
    for e in range(16):
        word = mcs_word(int(e & 1), e % 8, 8 * (e % (2 * tb.z + 1)), bool(e & 2), 1 + e % 8)
        tb.write(MCS_SHADOW + 4 * e, word)
        tb.read(MCS_SHADOW + 4 * e, word)
        tb.shadow[0][e] = word
    tb.read(MCS_ACTIVE, 0)

    tb.note("PSLVERR on the address and the access")
    for addr in [0x007C, 0x0100, 0x01FC, 0x0600, 0x1800, 0x4000, 0x7FFC]:
        tb.read(addr, 0, 0, err=1)
        tb.write(addr, 0, err=1)
    tb.read(0x0005, 0, 0, err=1)
    tb.write(0x0006, 0, err=1)
    tb.cmd(f"WS {CTRL:x} 1 1 1")
    tb.cmd(f"WS {CTRL:x} 1 7 1")
    tb.read(CTRL, 0)
    for addr in [ID, COMMIT_STS, HDR_DROP[0], HDR_DROP[1], LEN_ERR[0], LEN_ERR[1], CORE_STS,
                 LBUF_OCC, ROB_OCC, MCS_ACTIVE, MCS_ACTIVE + 4, VERSION]:
        tb.write(addr, 0, err=1)
    tb.read(ID, id_value(tb))
    tb.read(VERSION, VERSION_VALUE)
    tb.write(CTRL, 2, err=1)
    # IRQ bit 8 is HARQ_MISS in btn_fh, so bit 9 is the first reserved one there
    tb.write(IRQ_ENABLE, 0x200 if tb.fh else 0x100, err=1)
    tb.write(CT_WSEL, 4, err=1)
    tb.write(CT_WSEL, 3, err=1)
    tb.write(COMMIT, 4, err=1)
    if tb.cores < 32:
        tb.write(CORE_PARK, 1 << tb.cores, err=1)
    tb.read(CORE_PARK, 0)

    tb.note("PSLVERR with no bank open")
    tb.read(code_addr(0), 0, 0, err=1)
    tb.write(code_addr(0), 4, err=1)
    tb.read(ct_addr(0, 0, 0), 0, 0, err=1)
    tb.write(ct_addr(0, 0, 0), 1, err=1)

    tb.note("code table checks")
    tb.open(0)
    tb.read(CT_WSEL, 0)
    tb.read(COMMIT_STS, 1 << 4, 0x3333)
    tb.write(code_addr(8), 4, err=1)
    tb.read(code_addr(8), 0, 0, err=1)
    tb.read(code_addr(0), 0)
    tb.read(ct_addr(0, 0, 0), 0, 0, err=1)
    tb.write(code_addr(0, 4), 0x3210, err=1)
    for rows in (0, 3, 11, 15):
        tb.write(code_addr(0), rows, err=1)
    tb.write(code_addr(0), 4 | 3 << 4)
    tb.read(code_addr(0), 4 | 3 << 4 | 1 << 31)
    tb.read(code_addr(0, 4), 0x3210, 0xFFFF)
    tb.write(code_addr(0, 4), 0x3215, err=1)
    tb.write(code_addr(0, 4), 0xFFFF0123)
    tb.read(code_addr(0, 4), 0x0123, 0xFFFF)
    tb.write(code_addr(0, 8), 0x00)
    tb.write(code_addr(0, 4), 0x3210)
    tb.read(ct_addr(0, 4, 0), 0, 0, err=1)
    tb.write(ct_addr(0, 4, 0), 1, err=1)
    tb.read(ct_addr(0, 0, 40), 0, 0, err=1)
    tb.read(ct_addr(0, 0, 63), 0, 0, err=1)
    tb.read(ct_addr(1, 0, 0), 0, 0, err=1)
    tb.write(ct_addr(0, 0, 0), tb.z, err=1)
    tb.write(ct_addr(0, 0, 0), 0x40, err=1)
    tb.write(ct_addr(0, 0, 0), 0x7E, err=1)
    tb.write(ct_addr(0, 0, 0), tb.z - 1)
    tb.read(ct_addr(0, 0, 0), tb.z - 1)
    tb.write(ct_addr(0, 0, 0), NO_BLOCK)
    tb.read(ct_addr(0, 0, 0), NO_BLOCK)
    for c in range(32):
        tb.write(ct_addr(0, 0, c), c % tb.z)
    tb.write(ct_addr(0, 0, 32), 1, err=1)
    tb.write(ct_addr(0, 0, 36), 1, err=1)
    tb.read(ct_addr(0, 0, 32), NO_BLOCK)
    tb.write(ct_addr(0, 0, 31), NO_BLOCK)
    tb.write(ct_addr(0, 0, 36), 2)
    tb.write(ct_addr(0, 2, 36), 2, err=1)
    tb.write(ct_addr(0, 2, 39), 2, err=1)
    tb.write(ct_addr(0, 0, 37), 2, err=1)
    tb.write(ct_addr(0, 3, 38), 5 % tb.z)
    tb.write(ct_addr(0, 3, 39), 6 % tb.z)
    tb.read(ct_addr(0, 3, 38), 5 % tb.z)
    tb.read(ct_addr(0, 2, 36), NO_BLOCK)
    tb.read(ct_addr(0, 0, 36), 2)

    tb.note("rewriting ROWS clears the blocks")
    tb.write(code_addr(0), 5 | 1 << 4)
    for r in range(5):
        for c in (0, 5, 31, 36, 39):
            tb.read(ct_addr(0, r, c), NO_BLOCK)
    tb.read(code_addr(0, 4), 0x43210, 0xFFFFF)

    tb.note("full code readback")
    code = codes.load_code("a", "34", tb.z)
    tb.load(0, 1, code)
    tb.read(code_addr(1), code.rows | code.offset << 4 | 1 << 31)
    for r in range(code.rows):
        for c in range(40):
            h = int(code.shifts[r, c])
            tb.read(ct_addr(1, r, c), h if h >= 0 else NO_BLOCK)

    # An unused word of a code block is refused
    tb.read(code_addr(0, 12), 0, 0, err=1)
    tb.write(code_addr(0, 12), 0, err=1)

    tb.note("MCS checks")
    base = MCS_SHADOW + 64
    tb.write(base, mcs_word(0, 1, shorten=4), err=1)
    tb.write(base, mcs_word(0, 1, shorten=16 * tb.z + 8), err=1)
    tb.write(base, mcs_word(0, 1, max_iter=0), err=1)
    tb.write(base, mcs_word(0, 1, max_iter=9), err=1)
    tb.write(base, mcs_word(0, 1) | 1 << 21, err=1)
    tb.read(base, 0)
    tb.write(base, mcs_word(0, 1, shorten=16 * tb.z, max_iter=8))
    tb.read(base, mcs_word(0, 1, shorten=16 * tb.z, max_iter=8))
    # Field checks apply only with VALID set, so a zero write clears the entry
    tb.write(base, 0)
    tb.read(base, 0)

    tb.note("commit of a map naming the open bank closes it")
    for e in range(16):
        tb.invalidate(0, e)
    tb.entry(0, 3, 0, 1, max_iter=4)
    tb.write(IRQ_ENABLE, 1 << 4)
    tb.commit(0)
    tb.read(CT_WSEL, 2)
    tb.read(COMMIT_STS, 1 << 8, 0x3333)
    tb.read(MCS_ACTIVE + 12, mcs_word(0, 1, max_iter=4))
    tb.read(IRQ_STATUS, 1 << 4)
    tb.cmd("IRQ 1")
    tb.write(CT_WSEL, 0, err=1)
    tb.write(IRQ_STATUS, 1 << 4)
    tb.read(IRQ_STATUS, 0)
    tb.cmd("IRQ 0")
    tb.write(IRQ_ENABLE, 0)
    tb.open(1)
    tb.read(COMMIT_STS, 1 << 5 | 1 << 8, 0x3333)
    tb.close()
    tb.read(COMMIT_STS, 1 << 8, 0x3333)

    tb.note("bank referenced while a frame is in progress")
    tb.set_ctrl(True)
    tb.hold(0)
    tb.frame(0, 3, "clean", pause=(2, 300))
    tb.release(0)
    tb.idle(60)
    tb.read(COMMIT_STS, 1 << 8 | 1 << 12, 0x3333)
    tb.wait_out(0)
    tb.poll(COMMIT_STS, 1 << 8, 0x3333, 2000)

    tb.note("CT_WSEL of a bank that is referenced but no longer active")
    tb.open(1)
    tb.load(1, 0, codes.load_code("b", "910", tb.z))
    tb.close()
    tb.entry(0, 2, 0, 1, max_iter=8)
    tb.commit(0)
    tb.set_ctrl(False)
    tb.hold(0)
    tb.frame(0, 2, "awgn", 3.0, pause=(3, 200))
    tb.release(0)
    tb.idle(40)
    for e in range(16):
        tb.invalidate(0, e)
    tb.entry(0, 2, 1, 0)
    tb.write(COMMIT, 1)
    tb.read(COMMIT_STS, 1 | 3 << 8 | 1 << 12, 0x3333)
    tb.active[0] = list(tb.shadow[0])
    tb.poll(COMMIT_STS, 0, 1, 2000)
    tb.read(COMMIT_STS, 1 << 9 | 1 << 12, 0x3333)
    tb.write(CT_WSEL, 0, err=1)
    tb.wait_out(0)
    tb.poll(COMMIT_STS, 1 << 9, 0x3333, 2000)
    tb.open(0)
    tb.close()

    if tb.build == "trx":
        tb.note("transmit stream commits at once while its encoder port is idle")
        tb.entry(1, 0, 0, 1)
        tb.commit(1)
        tb.read(IRQ_STATUS, 1 << 5, 1 << 5)
    tb.end()


def t_rates(tb, frames=40, et=True, gaps=False, bp=(70, 0, 0), cores_check=False):
    standard_setup(tb, et=et)
    tb.backpressure(*bp)
    tb.hold_all()
    traffic(tb, frames, gaps=gaps)
    tb.release_all()
    if cores_check:
        tb.cmd(f"CORES 300 {(1 << tb.cores) - 1}")
    tb.end()
    tb.cmd(f"PEAK rob_peak {ROB_OCC:x} 16 8 255")
    tb.cmd(f"PEAK lbuf_peak {LBUF_OCC:x} 16 5 16")


def t_rates_noet(tb):
    t_rates(tb, frames=40, et=False, bp=(100, 0, 0), cores_check=True)


def t_rates_gaps(tb):
    standard_setup(tb, et=True)
    tb.backpressure(60, 150, 40)
    for half, et in enumerate((True, False)):
        tb.hold(0)
        if tb.ports > 1:
            tb.hold(1)
        if half:
            tb.set_ctrl(et)
        traffic(tb, 24, gaps=True, ebn0=(1.5, 4.0))
        for p in range(tb.ports):
            tb.release(p)
            tb.wait_sent(p)
    tb.end()


def t_hdr_err(tb):
    standard_setup(tb)
    tb.entry(0, 12, 0, 6)
    for s in streams(tb):
        for e in (13, 14, 15):
            tb.invalidate(s, e)
        if s == 1:
            tb.entry(1, 12, 0, 6)
    commit_all(tb)
    tb.write(IRQ_STATUS, 0x3F)
    tb.write(IRQ_ENABLE, 0xF)
    drops = [0, 0]
    for port in range(tb.ports):
        own = tb.port_stream(port)
        tb.hold(port)
        for rnd in range(3):
            tb.frame(port, int(tb.rng.integers(0, 12)), "awgn", 3.0)
            tb.frame(port, 1, "awgn", stream=1 - own, gap=rnd)
            tb.frame(port, int(tb.rng.integers(13, 16)), "random")
            tb.frame(port, 2, "awgn", 3.0)
            tb.frame(port, 12, "random", error="late" if rnd == 1 else None)
            tb.frame(port, 0, "awgn", 3.0)
            drops[own] += 3
        tb.release(port)
    tb.end()
    for s in streams(tb):
        tb.read(HDR_DROP[s], drops[s])
        tb.read(LEN_ERR[s], 0)
    irq = sum(1 << s for s in streams(tb))
    tb.read(IRQ_STATUS, irq)
    tb.cmd("IRQ 1")
    tb.write(IRQ_STATUS, irq)
    tb.read(IRQ_STATUS, 0)
    tb.cmd("IRQ 0")


def t_len_err(tb):
    standard_setup(tb)
    tb.write(IRQ_STATUS, 0x3F)
    tb.write(IRQ_ENABLE, 0xC)
    counts = [0, 0]
    for port in range(tb.ports):
        own = tb.port_stream(port)
        tb.hold(port)
        for rnd in range(2):
            for error in ("early", "late", "keep_mid", "keep_last", "keep_extra"):
                tb.frame(port, int(tb.rng.integers(0, 16)), "awgn", 3.5, error=error,
                         gap=int(tb.rng.integers(0, 3)))
                tb.frame(port, int(tb.rng.integers(0, 16)), "awgn", 3.5)
                counts[own] += 1
        tb.release(port)
    tb.backpressure(80, 0, 0)
    tb.end()
    for s in streams(tb):
        tb.read(LEN_ERR[s], counts[s])
        tb.read(HDR_DROP[s], 0)
    irq = sum(1 << (2 + s) for s in streams(tb))
    tb.read(IRQ_STATUS, irq)
    tb.cmd("IRQ 1")
    tb.write(IRQ_STATUS, irq)
    tb.cmd("IRQ 0")


def t_abort(tb):
    """A source stops mid-frame with a commit pending, the abort frees the commit and the bank."""
    tb.open(0)
    load_rates(tb, 0, "a", ("910",))
    tb.close()
    tb.open(1)
    load_rates(tb, 1, "b", ("78",))
    tb.close()
    port = tb.ports - 1
    stream = tb.port_stream(port)
    for s in streams(tb):
        # In RX2 the other stream runs on bank 1, so bank 0 has one user
        bank = 0 if s == stream else 1
        tb.entry(s, 0, bank, 0)
        tb.entry(s, 1, bank, 0, shorten=64, punct=True)
    commit_all(tb)
    tb.set_ctrl(True)
    tb.hold(port)
    tb.frame(port, 0, "awgn", 3.0)
    tb.frame(port, 1, "awgn", 3.0, error="abort")
    tb.release(port)
    tb.wait_sent(port)
    tb.idle(20)
    tb.read(COMMIT_STS, 1 << 8 | 1 << 12, 0x1100)
    tb.entry(stream, 0, 1, 0)
    tb.entry(stream, 1, 1, 0, punct=True)
    tb.write(COMMIT, 1 << stream)
    tb.idle(30)
    tb.read(COMMIT_STS, 1 << stream | 1 << 8 | 1 << 9 | 1 << 12, 0x1303)
    tb.read(COMMIT, 1 << stream)
    tb.write(MCS_SHADOW + 64 * stream + 8, mcs_word(1, 0), err=1)
    tb.write(CT_WSEL, 0, err=1)
    tb.write(ING_ABORT, 1 << stream)
    tb.active[stream] = list(tb.shadow[stream])
    tb.poll(COMMIT_STS, 0, 1 << stream, 200)
    tb.wait_out(stream)
    tb.read(IRQ_STATUS, 1 << (4 + stream) | 1 << (2 + stream), 1 << (4 + stream) | 1 << (2 + stream))
    tb.read(LEN_ERR[stream], 1)
    tb.poll(COMMIT_STS, 0, 1 << 8 | 1 << 12, 2000)
    tb.open(0)
    tb.read(CT_WSEL, 0)
    tb.close()

    tb.note("new map after the abort")
    tb.hold(port)
    for _ in range(4):
        tb.frame(port, int(tb.rng.integers(0, 2)), "awgn", 3.0)
    tb.note("abort of a frame dropped for its header")
    tb.frame(port, 5, "random", error="abort")
    tb.release(port)
    tb.wait_sent(port)
    tb.idle(10)
    tb.write(ING_ABORT, 1 << stream)
    tb.hold(port)
    tb.frame(port, 0, "awgn", 3.0)
    tb.release(port)
    tb.end()
    tb.read(LEN_ERR[stream], 1)
    tb.read(HDR_DROP[stream], 1)
    tb.read(ING_ABORT, 0)


def t_reset(tb):
    standard_setup(tb)
    tb.backpressure(50, 0, 0)
    tb.hold(0)
    traffic(tb, 30)
    tb.release(0)
    if tb.ports > 1:
        tb.release(1)
    tb.cmd("WAIT_OUT 0 4 30000")
    tb.note("reset in mid-traffic")
    first = []
    for port in range(tb.ports):
        first.append(tb.hold(port))
        tb.release(port)
    tb.reset(4)
    tb.read(ID, id_value(tb))
    for p in range(tb.ports):
        tb.cmd(f"FIRST {p}")
    tb.read(CT_WSEL, 2)
    tb.read(COMMIT_STS, 0)
    tb.read(MCS_ACTIVE, 0)
    tb.read(LEN_ERR[0], 0)
    tb.read(ROB_OCC, 0, 0xFF)
    # The first beat after reset meets an empty map, so its frame is dropped
    for port in range(tb.ports):
        tb.frame(port, 0, "random", token=first[port])
    tb.wait_sent(0)
    tb.read(HDR_DROP[0], 1)
    tb.read(IRQ_STATUS, 1, 1)
    tb.write(IRQ_STATUS, 0x3F)

    tb.note("traffic after reset")
    standard_setup(tb)
    tb.hold(0)
    if tb.ports > 1:
        tb.hold(1)
    traffic(tb, 12)
    tb.release_all()
    for s in streams(tb):
        tb.wait_out(s)

    tb.note("reset during a table write with frames in flight")
    tb.cmd("HOLD 1")
    tb.hold(0)
    traffic(tb, 30)
    tb.release(0)
    if tb.ports > 1:
        tb.release(1)
    tb.idle(200)
    tb.open(1)
    code = codes.load_code("b", "34", tb.z)
    tb.write(code_addr(2), code.rows | code.offset << 4)
    for c in range(12):
        if code.shifts[0, c] >= 0:
            tb.write(ct_addr(2, 0, c), int(code.shifts[0, c]))
    tb.reset(3, during_write=(ct_addr(2, 1, 0), 5))
    tb.cmd("HOLD 0")
    tb.read(CT_WSEL, 2)
    tb.read(COMMIT_STS, 0)
    tb.read(ct_addr(2, 0, 0), 0, 0, err=1)
    tb.open(1)
    tb.read(code_addr(2), 0)
    tb.read(ct_addr(2, 0, 0), 0, 0, err=1)
    tb.close()
    tb.read(LBUF_OCC, 0, 0x1F1F)
    tb.read(ROB_OCC, 0, 0xFF)

    tb.note("traffic after the second reset")
    standard_setup(tb)
    tb.hold(0)
    if tb.ports > 1:
        tb.hold(1)
    traffic(tb, 12)
    tb.release_all()
    tb.end()


def t_dispatch_stall(tb, rate="34", frames=600, ebn0=(4.0, 5.0)):
    """Stall dispatch in mid-run by an egress stall and by parking cores, then recover."""
    governor_off(tb)
    tb.open(0)
    load_rates(tb, 0, "a", (rate,))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
    commit_all(tb)
    tb.set_ctrl(rate == "34")
    tb.hold_all()
    traffic(tb, frames, entries=[0], ebn0=ebn0)
    tb.release_all()
    tb.idle(100)
    tb.cmd(f"LEVEL {LBUF_OCC:x} 0 5 6")
    tb.cmd("HOLD 1")
    tb.idle(600)
    tb.cmd(f"PRINT lbuf_occ_in_stall {LBUF_OCC:x}")
    tb.cmd("HOLD 0")
    tb.cmd(f"POLLLE {LBUF_OCC:x} 0 5 2000")
    for p in range(tb.ports):
        tb.cmd(f"MARK {p}")
    tb.idle(60)
    for p in range(tb.ports):
        tb.cmd(f"STALLS {p} 0")
    tb.write(CORE_PARK, upper_cores(tb))
    tb.idle(300)
    tb.cmd(f"PRINT lbuf_occ_while_parked {LBUF_OCC:x}")
    tb.write(CORE_PARK, 0)
    tb.cmd(f"POLLLE {LBUF_OCC:x} 0 5 2000")
    for p in range(tb.ports):
        tb.cmd(f"MARK {p}")
    tb.idle(60)
    for p in range(tb.ports):
        tb.cmd(f"STALLS {p} 0")
    tb.end()
    tb.cmd(f"PEAK rob_peak {ROB_OCC:x} 16 8 255")


def t_dispatch_stall_910(tb):
    t_dispatch_stall(tb, "910", 600, (4.0, 5.0))


def t_rob_peak(tb):
    """Rate 3/4 under full load with some frames running to the cap."""
    tb.open(0)
    load_rates(tb, 0, "a", ("34",))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
    commit_all(tb)
    tb.set_ctrl(True)
    for p in range(tb.ports):
        tb.hold(p)
        for i in range(200):
            tb.frame(p, 0, "random" if i % 40 == 20 else "awgn", 4.5)
        tb.release(p)
    tb.end()
    for p in range(tb.ports):
        tb.cmd(f"TPUT {p} 1000000")
    tb.cmd(f"PEAK rob_peak {ROB_OCC:x} 16 8 72")
    tb.cmd(f"PEAK lbuf_peak {LBUF_OCC:x} 16 5 16")


def t_w3(tb):
    code = codes.load_code("w3", "910", tb.z)
    tb.open(0)
    tb.load(0, 0, code)
    full = [r for r in range(code.rows) if code.row_weight(r) == 32][0]
    spare = [c for c in range(code.info_cols) if code.shifts[full, c] < 0][0]
    tb.write(ct_addr(0, full, spare), 1, err=1)
    tb.read(ct_addr(0, full, spare), NO_BLOCK)
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 0, punct=True)
        tb.entry(s, 2, 0, 0, shorten=8 * tb.z, punct=True, max_iter=5)
    commit_all(tb)
    tb.set_ctrl(True)
    tb.backpressure(80, 0, 0)
    for p in range(tb.ports):
        tb.hold(p)
        for _ in range(16):
            tb.frame(p, int(tb.rng.integers(0, 3)), "awgn", float(tb.rng.uniform(3.0, 5.0)))
        tb.release(p)
    tb.end()


def disjoint_code(tb, old):
    """A four-row code whose blocks avoid every block of the old code's rows."""
    z, rows = tb.z, 4
    shifts = -np.ones((rows, 40), np.int64)
    for c in range(40 - rows):
        free = [r for r in range(rows) if old.shifts[r, c] < 0]
        for r in free[:3]:
            shifts[r, c] = int(tb.rng.integers(0, z))
    for j in range(rows):
        shifts[j, 40 - rows + j] = int(tb.rng.integers(0, z))
        if j + 1 < rows:
            shifts[j + 1, 40 - rows + j] = int(tb.rng.integers(0, z))
    shifts[0, 40 - rows] = 0 if shifts[0, 40 - rows] < 0 else shifts[0, 40 - rows]
    # Keep every row within 32 blocks
    for r in range(rows):
        extra = np.count_nonzero(shifts[r] >= 0) - 32
        for c in range(40 - rows):
            if extra <= 0:
                break
            if shifts[r, c] >= 0 and np.count_nonzero(shifts[:, c] >= 0) > 1:
                shifts[r, c] = -1
                extra -= 1
    code = codes.Code(z=z, rows=rows, shifts=shifts, order=[2, 0, 3, 1], offset=2,
                      name="disjoint")
    code.validate()
    overlap = np.count_nonzero((shifts >= 0) & (old.shifts[:rows] >= 0))
    assert overlap == 0
    return code


def t_reload(tb):
    old = codes.load_code("a", "34", tb.z)
    tb.open(0)
    tb.load(0, 0, old, shuffle=True, absent=True)
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 0, shorten=16, punct=True)
    commit_all(tb)
    tb.set_ctrl(True)
    for p in range(tb.ports):
        tb.hold(p)
        for _ in range(8):
            tb.frame(p, int(tb.rng.integers(0, 2)), "awgn", 3.0)
        tb.release(p)
    for s in streams(tb):
        tb.wait_out(s)

    tb.note("reload code 0 with four rows")
    for s in streams(tb):
        for e in (0, 1):
            tb.invalidate(s, e)
    commit_all(tb)
    tb.poll(COMMIT_STS, 0, 0x3300, 2000)
    new = disjoint_code(tb, old)
    tb.open(0)
    tb.load(0, 0, new, shuffle=True, absent=bool(tb.rng.integers(0, 2)))
    for r in range(new.rows):
        for c in range(40):
            h = int(new.shifts[r, c])
            tb.read(ct_addr(0, r, c), h if h >= 0 else NO_BLOCK)
    tb.read(ct_addr(0, 4, 0), 0, 0, err=1)
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 0, shorten=8 * tb.z, punct=True)
    commit_all(tb)
    for p in range(tb.ports):
        tb.hold(p)
        for _ in range(8):
            tb.frame(p, int(tb.rng.integers(0, 2)), "awgn", 3.5)
        tb.release(p)
    tb.end()


def t_commit_wait(tb):
    """A commit while a first beat waits with TREADY low: that frame keeps the old map."""
    tb.open(0)
    load_rates(tb, 0, "a", ("910",))
    tb.close()
    tb.open(1)
    load_rates(tb, 1, "b", ("910",))
    tb.close()
    port = 0
    stream = tb.port_stream(port)
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
    commit_all(tb)
    tb.set_ctrl(True)
    tb.cmd("HOLD 1")
    first_token = tb.token[port] + 1
    first_index = tb.frame_count[port]
    count = 140
    for _ in range(count):
        tb.hold(port)
        tb.frame(port, 0, "awgn", 4.0)
    tb.cmd(f"STEP {port} {first_token} {first_token + count - 1} {first_index}")
    tb.entry(stream, 0, 1, 0)
    tb.write(COMMIT, 1 << stream)
    tb.idle(40)
    tb.read(COMMIT_STS, 1 << stream, 1 << stream)
    tb.active[stream] = list(tb.shadow[stream])
    tb.cmd("HOLD 0")
    tb.poll(COMMIT_STS, 0, 1 << stream, 5000)
    tb.hold(port)
    for _ in range(10):
        tb.frame(port, 0, "awgn", 4.0)
    tb.release(port)
    tb.end()


def t_two_offsets(tb):
    """Codes of offsets 1 and 2 in flight together across commits."""
    tb.open(0)
    load_rates(tb, 0, "a", ("45",), offset=1)
    tb.close()
    tb.open(1)
    load_rates(tb, 1, "b", ("45",), offset=2)
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
    commit_all(tb)
    tb.set_ctrl(True)
    tb.backpressure(50, 0, 0)
    for k in range(8):
        bank = k & 1
        for p in range(tb.ports):
            tb.hold(p)
            for _ in range(5):
                tb.frame(p, 0, "awgn", float(tb.rng.uniform(1.5, 3.0)))
            tb.release(p)
        for p in range(tb.ports):
            tb.wait_sent(p)
        for s in streams(tb):
            tb.entry(s, 0, 1 - bank, 0)
        commit_all(tb)
    tb.end()


def t_sparse(tb):
    tb.open(0)
    load_rates(tb, 0, "sparse", ("34",))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 0, shorten=16 * tb.z, punct=True)
        tb.entry(s, 2, 0, 0, max_iter=3)
    commit_all(tb)
    tb.set_ctrl(True)
    tb.backpressure(80, 0, 0)
    traffic(tb, 24, entries=[0, 1, 2], ebn0=(2.0, 4.0))
    tb.end()


def t_commit_switch(tb, commits=8):
    """Commit every third frame, switching banks after rewriting the idle one."""
    tb.open(0)
    load_rates(tb, 0, "a", ("910",))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 0, shorten=64, punct=True)
    commit_all(tb)
    tb.set_ctrl(True)
    tb.backpressure(70, 0, 0)
    bank = 0
    for k in range(commits):
        for p in range(tb.ports):
            tb.hold(p)
            for _ in range(3):
                tb.frame(p, int(tb.rng.integers(0, 2)), "awgn", 3.5)
            tb.release(p)
        idle = 1 - bank
        tb.poll(COMMIT_STS, 0, 1 << (8 + idle) | 1 << (12 + idle), 20000)
        tb.open(idle)
        family = "b" if idle else "a"
        rate = str(tb.rng.choice(list(RATE_NAMES)))
        n = int(tb.rng.integers(0, 8))
        tb.load(idle, n, codes.load_code(family, rate, tb.z))
        for s in streams(tb):
            tb.entry(s, 0, idle, n)
            tb.entry(s, 1, idle, n, shorten=8 * int(tb.rng.integers(0, 2 * tb.z + 1)),
                     punct=bool(tb.rng.integers(0, 2)))
        for p in range(tb.ports):
            tb.wait_sent(p)
        commit_all(tb)
        tb.read(CT_WSEL, 2)
        bank = idle
    for p in range(tb.ports):
        tb.hold(p)
        for _ in range(3):
            tb.frame(p, 0, "awgn", 3.5)
        tb.release(p)
    tb.end()


def t_erasure(tb):
    """All-zero frames and saturated contradictory LLRs run to the cap and fail parity."""
    standard_setup(tb, et=True)
    tb.backpressure(90, 0, 0)
    for p in range(tb.ports):
        tb.hold(p)
        for i in range(16):
            tb.frame(p, int(tb.rng.integers(0, 16)), "zero" if i % 2 else "saturated")
        tb.release(p)
    tb.end()


def t_throughput(tb, frames=120):
    rate910_setup(tb)
    tb.set_ctrl(False)
    tb.backpressure(100, 0, 0)
    for p in range(tb.ports):
        tb.hold(p)
        for _ in range(frames):
            tb.frame(p, 0, "awgn", 3.0)
    tb.release_all()
    tb.end()
    for p in range(tb.ports):
        tb.cmd(f"TPUT {p} 0")
    for s in streams(tb):
        tb.cmd(f"LAT {s} 400")
    tb.cmd(f"PEAK rob_peak {ROB_OCC:x} 16 8 255")


def t_throughput_long(tb):
    t_throughput(tb, 2000)


def t_egress_alt(tb, stagger=False):
    """RX2: with both streams' frames waiting at a stalled egress, delivery alternates.

    With stagger, stream 1's frames are decoded 500 cycles before stream 0's
    are sent, so stream 1 is the only one with a frame ready for a while.
    """
    tb.open(0)
    load_rates(tb, 0, "a", ("910", "34"))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 1, shorten=8 * tb.z, punct=True)
    commit_all(tb)
    tb.set_ctrl(True)
    for counts in ((12, 12), (10, 4), (3, 9)):
        tb.note(f"egress stalled with {counts[0]} and {counts[1]} frames waiting")
        tb.cmd("HOLD 1")
        for p in (1, 0) if stagger else (0, 1):
            tb.hold(p)
            for _ in range(counts[p]):
                tb.frame(p, int(tb.rng.integers(0, 2)), "awgn", float(tb.rng.uniform(3.0, 5.0)))
            tb.release(p)
            if stagger:
                tb.wait_sent(p)
                tb.idle(500)
        for p in range(tb.ports):
            tb.wait_sent(p)
        tb.idle(1500)
        tb.read(ROB_OCC, sum(counts), 0xFF)
        tb.cmd("ORDER_MARK")
        tb.backpressure(60, 0, 0)
        tb.cmd("HOLD 0")
        for s in streams(tb):
            tb.wait_out(s)
        tb.cmd(f"ALT {2 * min(counts)}")
        tb.backpressure(100, 0, 0)
    tb.end()


def t_egress_alt_stagger(tb):
    t_egress_alt(tb, stagger=True)


def t_hdr_port(tb):
    """A stream-mismatch header counts against the port's own stream."""
    tb.open(0)
    load_rates(tb, 0, "a", ("910", "45"))
    tb.close()
    # Entry 7 is valid in stream 1 only, entry 3 in both
    for s in range(2):
        tb.entry(s, 3, 0, 0)
        tb.entry(s, 5, 0, 1, punct=True)
    tb.entry(1, 7, 0, 1)
    tb.write(COMMIT, 3)
    tb.active = [list(tb.shadow[0]), list(tb.shadow[1])]
    tb.poll(COMMIT_STS, 0, 3)
    tb.set_ctrl(True)
    tb.write(IRQ_STATUS, 0x3F)
    tb.read(IRQ_STATUS, 0)
    drops = [0, 0]
    for port in range(tb.ports):
        own = tb.port_stream(port)
        tb.note(f"mismatched headers on port {port}")
        tb.hold(port)
        tb.frame(port, 3, "awgn", 4.0)
        for entry in (3, 7, 5):
            tb.frame(port, entry, "random", stream=1 - own)
            drops[own] += 1
        tb.frame(port, 5, "awgn", 4.0)
        tb.release(port)
        tb.wait_sent(port)
        tb.wait_out(own)
        tb.read(HDR_DROP[own], drops[own])
        tb.read(HDR_DROP[1 - own], drops[1 - own])
        irq = sum(1 << s for s in range(2) if drops[s])
        tb.read(IRQ_STATUS, irq)
    if tb.ports > 1:
        tb.note("mismatched headers on both ports at once")
        for port in range(2):
            tb.hold(port)
            for rnd in range(4):
                tb.frame(port, 3, "random", stream=1 - port)
                tb.frame(port, 5 if rnd % 2 else 3, "awgn", 4.0)
                drops[port] += 1
            tb.release(port)
        tb.end()
        for s in range(2):
            tb.read(HDR_DROP[s], drops[s])
    else:
        tb.end()
        tb.read(HDR_DROP[1], 0)
    tb.read(LEN_ERR[0], 0)
    tb.read(LEN_ERR[1], 0)


def t_irq(tb):
    """IRQ causes, W1C and the level of o_irq against IRQ_ENABLE."""
    standard_setup(tb)
    status = sum(1 << (4 + s) for s in streams(tb))
    tb.note("commit causes from the setup")
    tb.read(IRQ_STATUS, status)
    tb.cmd("IRQ 0")
    for bit in range(8):
        tb.write(IRQ_ENABLE, 1 << bit)
        tb.cmd(f"IRQ {int(status >> bit & 1)}")
    tb.write(IRQ_ENABLE, 0xFF ^ status)
    tb.cmd("IRQ 0")
    tb.write(IRQ_ENABLE, 0xFF)
    tb.cmd("IRQ 1")
    tb.idle(100)
    tb.cmd("IRQ 1")
    tb.write(IRQ_STATUS, 0)
    tb.write(IRQ_STATUS, 0xFF ^ status)
    tb.read(IRQ_STATUS, status)
    tb.cmd("IRQ 1")
    for bit in range(8):
        if status >> bit & 1:
            tb.write(IRQ_STATUS, 1 << bit)
            status &= ~(1 << bit)
            tb.read(IRQ_STATUS, status)
            tb.cmd(f"IRQ {int(status != 0)}")

    def cause(bit, trigger):
        tb.write(IRQ_ENABLE, 0xFF ^ (1 << bit))
        trigger()
        tb.read(IRQ_STATUS, 1 << bit)
        tb.cmd("IRQ 0")
        tb.write(IRQ_ENABLE, 1 << bit)
        tb.cmd("IRQ 1")
        tb.idle(50)
        tb.cmd("IRQ 1")
        tb.write(IRQ_ENABLE, 0)
        tb.cmd("IRQ 0")
        tb.read(IRQ_STATUS, 1 << bit)
        tb.write(IRQ_ENABLE, 0xFF)
        tb.cmd("IRQ 1")
        tb.write(IRQ_STATUS, 0xFF ^ (1 << bit))
        tb.cmd("IRQ 1")
        tb.write(IRQ_STATUS, 1 << bit)
        tb.cmd("IRQ 0")
        tb.read(IRQ_STATUS, 0)

    for port in range(tb.ports):
        own = tb.port_stream(port)

        def header(port=port, own=own):
            tb.hold(port)
            tb.frame(port, 0, "random", stream=1 - own)
            tb.release(port)
            tb.wait_sent(port)
            tb.idle(10)

        def length(port=port, own=own):
            tb.hold(port)
            tb.frame(port, 1, "awgn", 4.0, error="early")
            tb.release(port)
            tb.wait_out(own)

        def commit(own=own):
            tb.entry(own, 2, 0, 3, max_iter=4)
            tb.commit(own)

        tb.note(f"causes of stream {own}")
        cause(own, header)
        cause(2 + own, length)
        cause(4 + own, commit)
    if tb.build == "trx":
        tb.note("transmit stream commit")
        cause(5, lambda: (tb.entry(1, 0, 0, 0), tb.commit(1)))

    tb.note("a cause while enabled raises the output")
    tb.write(IRQ_ENABLE, 0xFF)
    tb.cmd("IRQ 0")
    tb.hold(0)
    tb.frame(0, 0, "awgn", 4.0, error="late")
    tb.release(0)
    tb.wait_out(0)
    tb.cmd("IRQ 1")
    tb.read(IRQ_STATUS, 1 << 2)
    tb.write(IRQ_STATUS, 1 << 2)
    tb.cmd("IRQ 0")
    tb.end()


def t_park_toggle(tb, toggles=20, chunk=40):
    """CORE_PARK toggled at random under full load, with cores holding a stream's oldest frame.

    Traffic is cut into chunks released two steps ahead, so the ports stay busy.
    A chunk that starts with a frame of random LLRs, which runs to its cap,
    lets a step park every core while that frame is its stream's oldest.
    """
    governor_off(tb)
    tb.open(0)
    load_rates(tb, 0, "a", ("34", "910", "78"))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 1)
        tb.entry(s, 2, 0, 2, shorten=8 * tb.z, punct=True)
    commit_all(tb)
    tb.set_ctrl(True)
    tb.backpressure(95, 0, 0)
    every = all_cores(tb)
    oldest_steps = [k for k in range(toggles) if k % 5 == 3]
    tokens = []
    slow_index = {}
    for c in range(toggles + 2):
        tokens.append(tb.hold_all())
        for p in range(tb.ports):
            for i in range(chunk):
                if i == 0 and c - 2 in oldest_steps:
                    slow_index[(c - 2, p)] = tb.frame_count[p]
                    tb.frame(p, 0, "random", token=tokens[c][p])
                elif i == chunk // 2:
                    tb.frame(p, 0, "random", token=tokens[c][p])
                else:
                    tb.frame(p, int(tb.rng.integers(0, 3)), "awgn",
                             float(tb.rng.uniform(3.0, 5.0)), token=tokens[c][p])
    for c in range(2):
        tb.release_all(tokens=tokens[c])
    for k in range(toggles):
        tb.release_all(tokens=tokens[k + 2])
        if k in oldest_steps:
            port = int(tb.rng.integers(0, tb.ports))
            index = slow_index[(k, port)]
            tb.note(f"park every core while frame {index} of port {port} decodes")
            tb.cmd(f"WAIT_SRC {port} {index + 1} 200000")
            tb.idle(int(tb.rng.integers(10, 40)))
            mask = every
        else:
            # Every core is parked only in the steps above, so the sources never wait for good
            tb.idle(int(tb.rng.integers(20, 150)))
            mask = int(tb.rng.integers(0, every))
        tb.write(CORE_PARK, mask)
        tb.cmd(f"PARKCHK {int(tb.rng.integers(2, 6))} {mask:x}")
        if mask == every or k % 4 == 0:
            tb.poll(CORE_STS, mask, 0xFF, 4000)
            tb.cmd(f"PARKCHK 2 {mask:x}")
    tb.write(CORE_PARK, 0)
    tb.cmd("PARKCHK 2 0")
    tb.end(60000)
    tb.read(CORE_STS, 0)
    tb.cmd("PARKSUM")
    for p in range(tb.ports):
        tb.cmd(f"TPUT {p} 1000000")


def t_park_toggle_long(tb):
    t_park_toggle(tb, toggles=120)


def t_reset_first(tb, setup_in_reset=False):
    """Accesses and first beats in the first cycle after reset, from mid-traffic.

    An APB access starts with its setup phase in the first cycle after reset.
    With setup_in_reset, the setup phase falls in the last reset cycle instead
    and the access phase must end in the first cycle after reset.
    """
    standard_setup(tb)
    tb.backpressure(100, 0, 0)
    tb.hold_all()
    traffic(tb, 20, entries=range(4))
    tb.release_all()
    tb.cmd("WAIT_OUT 0 3 30000")

    tb.note("reset with the egress streaming, CTRL written in the first cycle after")
    first = tb.hold_all()
    tb.release_all(tokens=first)
    if setup_in_reset:
        tb.cmd(f"RSTA 4 1 {CTRL:x} 1 0")
        tb.phase += 1
        tb.clear_state()
    else:
        tb.reset(4)
        tb.write(CTRL, 1)
    tb.et = True
    for p in range(tb.ports):
        tb.cmd(f"FIRST {p}")
    tb.read(CTRL, 1)
    # The first beat after reset meets an empty map, so its frame is dropped
    for p in range(tb.ports):
        tb.frame(p, 0, "random", token=first[p])
    for p in range(tb.ports):
        tb.wait_sent(p)
    for s in streams(tb):
        tb.read(HDR_DROP[s], 1)

    tb.note("ID read in the first cycle after a second reset")
    if setup_in_reset:
        tb.cmd(f"RSTA 3 0 {ID:x} {id_value(tb):x} ffffffff")
        tb.phase += 1
        tb.clear_state()
    else:
        tb.reset(3)
        tb.read(ID, id_value(tb))
    tb.read(CTRL, 0)
    tb.read(HDR_DROP[0], 0)

    tb.note("traffic after the resets")
    standard_setup(tb)
    tb.backpressure(70, 0, 0)
    tb.hold_all()
    traffic(tb, 10)
    tb.release_all()
    tb.end()


def t_reset_first_setup(tb):
    t_reset_first(tb, setup_in_reset=True)


def t_reset_busy(tb, frames=80, after=12):
    """Reset with every core slot and buffer slot busy, the egress stalled and a table write in flight."""
    governor_off(tb)
    tb.open(0)
    load_rates(tb, 0, "a", ("34",))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
    commit_all(tb)
    tb.set_ctrl(False)
    # The governor would free core slots early, so its steps are off here.
    for s in range(2):
        tb.write(GOV_THR[s], 0)
    tb.cmd("HOLD 1")
    for p in range(tb.ports):
        tb.hold(p)
        for _ in range(frames):
            tb.frame(p, 0, "random")
    tb.release_all()
    tb.poll(LBUF_OCC, 16 << 16, 0x1F << 16, 20000)
    tb.read(CORE_STS, all_cores(tb) << 16, 0xFF << 16)
    tb.open(1)
    code = codes.load_code("b", "34", tb.z)
    tb.write(code_addr(2), code.rows | code.offset << 4)
    tb.write(code_addr(2, 4), 0x3210)
    for c in range(12):
        if code.shifts[0, c] >= 0:
            tb.write(ct_addr(2, 0, c), int(code.shifts[0, c]))
    tb.reset(3, during_write=(ct_addr(2, 1, 0), 5))
    tb.cmd("HOLD 0")
    tb.backpressure(100, 0, 0)
    tb.idle(300)

    tb.note("state after the reset")
    for addr, value in [(CTRL, 0), (CT_WSEL, 2), (COMMIT, 0), (COMMIT_STS, 0), (IRQ_STATUS, 0),
                        (IRQ_ENABLE, 0), (HDR_DROP[0], 0), (HDR_DROP[1], 0), (LEN_ERR[0], 0),
                        (LEN_ERR[1], 0), (CORE_PARK, 0), (CORE_STS, 0), (LBUF_OCC, 0),
                        (ROB_OCC, 0)]:
        tb.read(addr, value)
    for s in range(2):
        tb.read(MCS_SHADOW + 64 * s, 0)
        tb.read(MCS_ACTIVE + 64 * s, 0)
    tb.open(1)
    tb.read(code_addr(2), 0)
    tb.read(ct_addr(2, 0, 0), 0, 0, err=1)
    tb.close()
    tb.open(0)
    tb.read(code_addr(0), 0)
    tb.close()

    tb.note("traffic after the reset")
    standard_setup(tb)
    tb.backpressure(80, 0, 0)
    tb.hold_all()
    traffic(tb, after)
    tb.release_all()
    tb.end()


def t_reset_busy_long(tb):
    t_reset_busy(tb, frames=200, after=100)


def t_init_states(tb):
    """Power-on reset from many random initial states, then the reset values."""
    tb.read(ID, id_value(tb))
    tb.read(VERSION, VERSION_VALUE)
    for addr, value in [(CTRL, 0), (CT_WSEL, 2), (COMMIT_STS, 0), (IRQ_STATUS, 0),
                        (CORE_STS, 0), (LBUF_OCC, 0), (ROB_OCC, 0)]:
        tb.read(addr, value)
    for addr, value in [(GOV_THR[0], GOV_THR_RESET), (GOV_LIM[1], GOV_LIM_RESET),
                        (GOV_STS, 0x808), (DISP_WEIGHT, 0x101), (RSV_ROB, 0x1010),
                        (WIN_CFG, 0x606), (WIN_MEAN[0], 0), (stat_addr(0, 0, 0), 0)]:
        tb.read(addr, value)
    tb.cmd("IRQ 0")


t_init_states.init_states = 200


def t_commit_mid(tb):
    """A commit written mid-frame stays pending through the frame's middle beats."""
    rate910_setup(tb)
    tb.poll(COMMIT_STS, 0, 0x3, 200)
    stream = tb.port_stream(0)
    tb.hold(0)
    tb.frame(0, 0, "awgn", 4.0, beat_gap=60)
    tb.release(0)
    tb.idle(20)
    tb.write(COMMIT, 1 << stream)
    tb.idle(80)
    tb.read(COMMIT_STS, 1 << stream, 1 << stream)
    tb.wait_sent(0)
    tb.active[stream] = list(tb.shadow[stream])
    tb.poll(COMMIT_STS, 0, 1 << stream, 200)
    tb.hold(0)
    tb.frame(0, 0, "awgn", 4.0)
    tb.release(0)
    tb.end()


def t_core_turn(tb):
    """Isolated frames go to the cores in turn, seen in CORE_STS busy bits."""
    rate910_setup(tb)
    tb.set_ctrl(False)
    for k in range(tb.cores + 1):
        tb.hold(0)
        tb.frame(0, 0, "awgn", 4.0)
        tb.release(0)
        tb.idle(40)
        core = k % tb.cores
        tb.read(CORE_STS, 1 << (16 + core), 0xFF << 16)
        tb.wait_out(tb.port_stream(0))
        tb.idle(20)
    tb.end()


def abort_behind_tail(tb, cuts):
    """Abort a good frame while its beats wait behind the tail of a one-beat frame.

    A frame that ends after one beat still fills five buffer words, and the
    next frame's beats wait in the ingress while the zero words are written.
    The abort write follows the last beat sent, so it lands in that wait.
    """
    standard_setup(tb)
    tb.write(IRQ_STATUS, 0x3F)
    counts = [0, 0]
    for port in range(tb.ports):
        stream = tb.port_stream(port)
        for beats in cuts:
            tb.note(f"port {port}: abort after {beats} beats behind a one-beat frame")
            tb.hold(port)
            tb.frame(port, int(tb.rng.integers(0, 4)), ebn0=3.5, error="early", cut=1)
            tb.frame(port, int(tb.rng.integers(0, 4)), ebn0=3.5, error="abort", cut=beats)
            tb.release(port)
            tb.wait_sent(port)
            tb.write(ING_ABORT, 1 << stream)
            counts[stream] += 2

            tb.hold(port)
            tb.frame(port, int(tb.rng.integers(0, 16)), "awgn", 3.5)
            tb.frame(port, int(tb.rng.integers(0, 16)), "awgn", 3.5)
            tb.release(port)
            tb.wait_sent(port)
            tb.wait_out(stream)
    tb.end()
    for s in streams(tb):
        tb.read(LEN_ERR[s], counts[s])
        tb.read(HDR_DROP[s], 0)
    tb.read(IRQ_STATUS, sum(1 << (2 + s) for s in streams(tb)), 0x3F)
    tb.read(ING_ABORT, 0)


def t_abort_tail(tb):
    """The aborted frame's last beats are still queued at the port when the abort lands."""
    abort_behind_tail(tb, (2, 3, 2, 3))


def t_abort_held(tb):
    """The aborted frame's only beat waits in the word builder, not yet taken, at the abort."""
    abort_behind_tail(tb, (1, 1, 1))


TESTS = {
    "regs": t_regs,
    "rates": t_rates,
    "rates_noet": t_rates_noet,
    "rates_gaps": t_rates_gaps,
    "hdr_err": t_hdr_err,
    "len_err": t_len_err,
    "abort": t_abort,
    "reset": t_reset,
    "dispatch_stall": t_dispatch_stall,
    "dispatch_stall_910": t_dispatch_stall_910,
    "rob_peak": t_rob_peak,
    "w3": t_w3,
    "reload": t_reload,
    "commit_wait": t_commit_wait,
    "two_offsets": t_two_offsets,
    "sparse": t_sparse,
    "commit_switch": t_commit_switch,
    "erasure": t_erasure,
    "throughput": t_throughput,
    "init_states": t_init_states,
    "commit_mid": t_commit_mid,
    "core_turn": t_core_turn,
    "abort_tail": t_abort_tail,
    "abort_held": t_abort_held,
    "throughput_long": t_throughput_long,
    "egress_alt": t_egress_alt,
    "egress_alt_stagger": t_egress_alt_stagger,
    "hdr_port": t_hdr_port,
    "irq": t_irq,
    "park_toggle": t_park_toggle,
    "park_toggle_long": t_park_toggle_long,
    "reset_first": t_reset_first,
    "reset_first_setup": t_reset_first_setup,
    "reset_busy": t_reset_busy,
    "reset_busy_long": t_reset_busy_long,
}
TESTS.update(SCHED_TESTS)
TESTS.update(HARQ_TESTS)


# RUNNER

def all_tests():
    """TESTS of this file and of every tests_*.py module beside it."""
    table = dict(TESTS)
    for path in sorted(Path(__file__).resolve().parent.glob("tests_*.py")):
        table.update(getattr(importlib.import_module(path.stem), "TESTS", {}))
    return table


def seed_of(name, build, z):
    # btn_fh runs the stimulus that btn_trx gets for the same test
    if build == "fh":
        build = "trx"
    return zlib.crc32(f"{name}-{build}-{z}".encode()) & 0x7FFFFFFF


def parse_config(config):
    """trx_z16, fh_z16 or rx2_z64_c2 as (build, Z, cores)."""
    parts = config.split("_")
    if (len(parts) not in (2, 3) or parts[0] not in ("trx", "rx2", "fh")
            or not parts[1].startswith("z")):
        raise ValueError(f"bad configuration {config}")
    cores = int(parts[2][1:]) if len(parts) == 3 else 8
    return parts[0], int(parts[1][1:]), cores


def run_one(name, config, binary, folder, init="2"):
    build, z, cores = parse_config(config)
    # The seed leaves out the core count, so a reduced build sees the same stimulus
    seed = seed_of(name, build, z)
    tb = Bench(build, z, seed, cores)
    test = all_tests()[name]
    test(tb)
    tb.write_files(folder)
    log = folder / "sim.log"
    # A test with init_states runs once per initial state and stops at the first failure
    count = getattr(test, "init_states", 0)
    states = range(1, count + 1) if count else [seed % 1000 + 1]
    for state in states:
        with open(log, "w") as out:
            proc = subprocess.run([str(binary), f"+test={folder}", f"+seed={seed}",
                                   f"+verilator+rand+reset+{init}", f"+verilator+seed+{state}"],
                                  stdout=out, stderr=subprocess.STDOUT, check=False)
        text = log.read_text(errors="replace")
        passed = proc.returncode == 0 and "TEST PASSED" in text
        if not passed:
            break
    figures = [ln[len("FIGURE "):] for ln in text.splitlines() if ln.startswith("FIGURE ")]
    errors = [ln for ln in text.splitlines() if ln.startswith("ERROR") or "%Error" in ln
              or "Assertion failed" in ln]
    if count:
        figures.append(f"initial_states_run {state if not passed else count}")
        if not passed:
            errors.insert(0, f"failed from initial state +verilator+seed+{state}")
    return passed, figures, errors


def run_task(root, config, name, init):
    start = time.time()
    binary = root / config / "obj" / "btn_top_tb"
    folder = root / config / "tests" / name
    if not binary.exists():
        ok, figures, errors = False, [], [f"no simulator binary {binary}"]
    elif name not in all_tests():
        ok, figures, errors = False, [], [f"no test named {name}"]
    else:
        try:
            ok, figures, errors = run_one(name, config, binary, folder, init)
        except Exception as exc:  # a test that cannot be generated fails
            ok, figures, errors = False, [], [f"generation failed: {exc!r}"]
    return ok, figures, errors, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--init", default="2",
                        help="initial state, 2 (random, the default) or 0 (zero, for diagnosis)")
    parser.add_argument("--jobs", type=int, default=1, help="simulations run at once")
    parser.add_argument("--run", nargs="+", action="append", required=True,
                        metavar="CONFIGS TEST",
                        help="comma-separated configs (trx_z16, fh_z16, trx_z16_c2) then tests")
    args = parser.parse_args()
    root = Path(args.build_dir)
    tasks = [(config, name) for group in args.run for config in group[0].split(",")
             for name in group[1:]]
    passed = failed = 0
    start = time.time()
    with ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_task, root, config, name, args.init)
                   for config, name in tasks]
        # Results are printed in list order, so logs compare line by line
        for (config, name), future in zip(tasks, futures):
            ok, figures, errors, seconds = future.result()
            passed += ok
            failed += not ok
            print(f"{'PASS' if ok else 'FAIL'} {config} {name} ({seconds:.0f} s)")
            for line in figures:
                print(f"    {line}")
            for line in errors[:6]:
                print(f"    {line}")
            sys.stdout.flush()
    print(f"{passed} passed, {failed} failed in {time.time() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
