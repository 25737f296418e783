import numpy as np

from gen_top import (COMMIT, COMMIT_STS, CORE_PARK, CORE_STS, CT_WSEL, GOV_LIM, GOV_STS, GOV_THR,
                     HDR_DROP, ING_ABORT, IRQ_STATUS, LBUF_OCC, MCS_ACTIVE, MCS_SHADOW, NO_BLOCK,
                     STAT_SNAP, code_addr, codes, ct_addr, mcs_word, stat_addr)

STAT_FRAMES = 0
STAT_PARITY_FAIL = 1
STAT_GOV_CUT = 3
STAT_ITER_1 = 5


# SETUP

def streams(tb):
    return [0, 1] if tb.build == "rx2" else [0]


def commit_streams(tb, wait=True):
    tb.write(COMMIT, sum(1 << s for s in streams(tb)))
    for s in streams(tb):
        tb.active[s] = list(tb.shadow[s])
        for e in range(16):
            word = tb.shadow[s][e]
            if word & 1 and (word >> 1 & 1) == tb.open_bank:
                tb.open_bank = None
    if wait:
        tb.poll(COMMIT_STS, 0, 3)


def governor_off(tb):
    for s in range(2):
        tb.write(GOV_THR[s], 0)


def order_words(code):
    lo = sum(code.order[i] << 4 * i for i in range(min(8, code.rows)))
    hi = sum(code.order[8 + i] << 4 * i for i in range(code.rows - 8))
    return lo, hi


def read_code(tb, n, code):
    tb.read(code_addr(n), code.rows | code.offset << 4 | 1 << 31)
    lo, hi = order_words(code)
    tb.read(code_addr(n, 4), lo, (1 << 4 * min(8, code.rows)) - 1)
    if code.rows > 8:
        tb.read(code_addr(n, 8), hi, (1 << 4 * (code.rows - 8)) - 1)
    for r in range(code.rows):
        for c in range(40):
            h = int(code.shifts[r, c])
            tb.read(ct_addr(n, r, c), h if h >= 0 else NO_BLOCK)


def awgn_frames(tb, count, entries, ebn0=(3.0, 5.0)):
    for p in range(tb.ports):
        for _ in range(count):
            tb.frame(p, int(tb.rng.choice(entries)), "awgn", float(tb.rng.uniform(*ebn0)))


# CODE TABLE WRITES AND READBACK

def t_prog_ct_errs(tb):
    """Refused code-table writes change nothing, and the row block count follows every write.

    Code 0 is then decoded, so a refused write that reached the table shows
    in the data as well as in the readback.
    """
    governor_off(tb)
    z = tb.z
    code = codes.load_code("a", "34", z)
    tb.open(0)
    tb.load(0, 0, code)

    tb.note("refused CODE writes keep the code")
    for word in (11, 3, 0, code.rows | 1 << 6, code.rows | 1 << 30, code.rows | 1 << 8):
        tb.write(code_addr(0), word, err=1)
    tb.cmd(f"WS {code_addr(0):x} {code.rows | code.offset << 4:x} 1 1")
    lo, hi = order_words(code)
    tb.write(code_addr(0, 8), hi | 10 << 4, err=1)
    tb.write(code_addr(0, 8), hi | 1 << 8, err=1)
    tb.write(code_addr(0, 4), (lo & ~0xF) | 12, err=1)
    tb.cmd(f"WS {code_addr(0, 4):x} 0 e 1")

    tb.note("refused CT_DATA writes keep the block")
    used = [(r, c) for r in range(code.rows) for c in range(40) if code.shifts[r, c] >= 0]
    for r, c in used[:6]:
        tb.write(ct_addr(0, r, c), 0x80 | int(code.shifts[r, c]), err=1)
        tb.write(ct_addr(0, r, c), 0xFF, err=1)
        tb.write(ct_addr(0, r, c), z, err=1)
        tb.cmd(f"WS {ct_addr(0, r, c):x} {(int(code.shifts[r, c]) + 1) % z:x} 1 1")
    for r in (10, 11, 15):
        tb.write(ct_addr(0, r, 0), 1, err=1)
        tb.read(ct_addr(0, r, 0), 0, 0, err=1)
    for c in (40, 41, 63):
        tb.write(ct_addr(0, 0, c), 1, err=1)
    read_code(tb, 0, code)

    tb.note("order of a code with nine rows, layer 9 ignored")
    tb.write(code_addr(2, 8), 0, err=1)
    tb.write(code_addr(2), 9)
    tb.write(code_addr(2, 8), 8 | 0xF << 4)
    tb.read(code_addr(2, 8), 8, 0xF)
    tb.write(code_addr(2, 8), 9, err=1)
    tb.read(code_addr(2, 8), 8, 0xF)
    tb.write(code_addr(2, 4), 0x76543210)
    tb.read(code_addr(2, 4), 0x76543210)

    tb.note("a VALID bit in a ROWS write is ignored and the write clears the code")
    tb.write(code_addr(1), 4 | 2 << 4 | 1 << 31)
    tb.read(code_addr(1), 4 | 2 << 4 | 1 << 31)
    tb.read(code_addr(1, 4), 0x3210, 0xFFFF)

    tb.note("row block counts: rewrites, absent blocks and a ROWS rewrite")
    for c in range(32):
        tb.write(ct_addr(1, 0, c), c % z)
    tb.write(ct_addr(1, 0, 32), 1, err=1)
    tb.write(ct_addr(1, 0, 36), 1, err=1)
    tb.write(ct_addr(1, 0, 5), 7 % z)
    tb.write(ct_addr(1, 0, 5), 7 % z)
    tb.write(ct_addr(1, 0, 33), 1, err=1)
    tb.write(ct_addr(1, 0, 5), NO_BLOCK)
    tb.write(ct_addr(1, 0, 5), NO_BLOCK)
    tb.write(ct_addr(1, 0, 34), NO_BLOCK)
    tb.write(ct_addr(1, 0, 36), 3)
    tb.write(ct_addr(1, 0, 33), 1, err=1)
    tb.read(ct_addr(1, 0, 5), NO_BLOCK)
    tb.read(ct_addr(1, 0, 36), 3)
    tb.read(ct_addr(1, 0, 33), NO_BLOCK)
    for c in range(31):
        tb.write(ct_addr(1, 1, c), (c + 1) % z)
    for _ in range(3):
        tb.write(ct_addr(1, 1, 0), 1 % z)
        tb.write(ct_addr(1, 1, 35), NO_BLOCK)
    tb.write(ct_addr(1, 1, 36), 2)
    tb.write(ct_addr(1, 1, 37), 2, err=1)
    tb.write(ct_addr(1, 1, 31), 2, err=1)
    tb.write(ct_addr(1, 2, 36), 2, err=1)
    tb.write(ct_addr(1, 3, 39), 2)
    tb.write(ct_addr(1, 2, 39), 2, err=1)
    tb.write(code_addr(1), 4 | 1 << 4)
    for c in (0, 5, 31, 36):
        tb.read(ct_addr(1, 0, c), NO_BLOCK)
    for c in range(32):
        tb.write(ct_addr(1, 0, c), (c + 3) % z)
    tb.write(ct_addr(1, 0, 35), 1, err=1)
    tb.write(ct_addr(1, 0, 34), NO_BLOCK)
    tb.write(ct_addr(1, 0, 38), NO_BLOCK)
    tb.write(ct_addr(1, 0, 35), 1, err=1)
    for c in range(32):
        tb.read(ct_addr(1, 0, c), (c + 3) % z)

    tb.note("CT_WSEL 3 keeps the open bank")
    tb.write(CT_WSEL, 3, err=1)
    tb.read(CT_WSEL, 0)
    tb.write(CT_WSEL, 0)
    tb.read(CT_WSEL, 0)
    read_code(tb, 0, code)
    tb.close()

    tb.note("frames of the code after the refused writes")
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 0, shorten=8 * z, punct=True)
    commit_streams(tb)
    tb.set_ctrl(True)
    tb.backpressure(80, 0, 0)
    tb.hold_all()
    awgn_frames(tb, 12, [0, 1], (2.5, 4.0))
    tb.release_all()
    tb.end()


def t_prog_wsel_switch(tb):
    """CT_WSEL of the other bank while one is open moves the open bank, and codes stay per bank."""
    z = tb.z
    code = codes.load_code("a", "910", z)
    tb.open(0)
    tb.load(0, 0, code)
    tb.open(1)
    tb.read(CT_WSEL, 1)
    tb.read(COMMIT_STS, 1 << 5, 0x30)
    tb.read(code_addr(0), 0)
    tb.read(ct_addr(0, 0, 0), 0, 0, err=1)
    other = codes.load_code("b", "78", z)
    tb.load(1, 0, other)
    tb.open(0)
    tb.read(COMMIT_STS, 1 << 4, 0x30)
    read_code(tb, 0, code)
    tb.close()
    tb.read(COMMIT_STS, 0, 0x30)
    tb.open(1)
    read_code(tb, 0, other)
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 1, 0)
    commit_streams(tb)
    tb.set_ctrl(True)
    tb.hold_all()
    awgn_frames(tb, 10, [0, 1], (3.0, 5.0))
    tb.release_all()
    tb.end()


def t_prog_cfg_bank(tb):
    """A code counts as configured only in the bank its ROWS write went to.

    Entries name codes that exist only in the other bank, and a code whose
    only ROWS write was refused. Their frames are dropped for the header and
    take no bank reference, also while such a frame is paused on the port.
    """
    governor_off(tb)
    z = tb.z
    tb.open(0)
    tb.load(0, 4, codes.load_code("a", "910", z))
    tb.close()
    tb.open(1)
    tb.load(1, 5, codes.load_code("b", "78", z))
    tb.write(code_addr(6), 11, err=1)
    tb.read(code_addr(6), 0)
    tb.read(code_addr(4), 0)
    tb.close()
    every = streams(tb) + ([1] if tb.build == "trx" else [])
    for s in every:
        tb.entry(s, 0, 0, 4)
        tb.entry(s, 1, 1, 4)
        tb.entry(s, 2, 0, 5)
        tb.entry(s, 3, 1, 5, shorten=16, punct=True)
        tb.entry(s, 4, 1, 6)
    tb.write(COMMIT, 3)
    for s in range(2):
        tb.active[s] = list(tb.shadow[s])
    tb.poll(COMMIT_STS, 0, 3)
    tb.set_ctrl(True)
    drops = [0, 0]
    for port in range(tb.ports):
        own = tb.port_stream(port)
        tb.note(f"port {port}: a paused frame of a code missing from its bank")
        tb.hold(port)
        tb.frame(port, 1, "random", pause=(1, 400))
        tb.release(port)
        tb.idle(80)
        tb.read(COMMIT_STS, 0x3 << 8, 0x3333)
        tb.wait_sent(port)
        drops[own] += 1
        tb.hold(port)
        for entry in (0, 2, 3, 4, 1, 0, 3, 2):
            tb.frame(port, entry, "awgn", 4.0)
            drops[own] += int(entry in (1, 2, 4))
        tb.release(port)
        tb.wait_sent(port)
        tb.wait_out(own)
    if tb.build == "trx":
        tb.note("the same entries on the encoder input")
        tb.enc_hold()
        for entry in (0, 1, 3, 2, 4, 0):
            tb.enc_frame(entry)
            drops[1] += int(entry in (1, 2, 4))
        tb.enc_release()
        tb.enc_end()
    tb.end()
    for s in range(2):
        tb.read(HDR_DROP[s], drops[s])
    tb.poll(COMMIT_STS, 0x3 << 8, 0x3333, 2000)


# COMMITS

def t_prog_commit_pend(tb):
    """Accesses while a commit waits for the end of a paused frame.

    The shadow map names the open bank, so the COMMIT write closes it at once.
    A second COMMIT write and a zero write leave one landing, and the bank the
    pending map names cannot be opened.
    """
    governor_off(tb)
    z = tb.z
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", "910", z))
    tb.load(0, 1, codes.load_code("a", "45", z))
    tb.close()
    for s in range(2):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 1, shorten=16, punct=True)
    tb.write(COMMIT, 3)
    tb.active = [list(tb.shadow[0]), list(tb.shadow[1])]
    tb.poll(COMMIT_STS, 0, 3)
    tb.set_ctrl(True)
    tb.write(IRQ_STATUS, 0xFF)

    tb.note("an invalid entry naming the open bank leaves it open")
    tb.open(1)
    tb.load(1, 2, codes.load_code("b", "78", z))
    for s in range(2):
        tb.write(MCS_SHADOW + 64 * s + 4 * 5, 0x2)
        tb.shadow[s][5] = 0x2
    tb.write(COMMIT, 3)
    tb.active = [list(tb.shadow[0]), list(tb.shadow[1])]
    tb.poll(COMMIT_STS, 0, 3)
    tb.read(CT_WSEL, 1)
    tb.read(COMMIT_STS, 1 << 5 | 1 << 8, 0x3333)
    tb.write(IRQ_STATUS, 0x30)

    port = 0
    stream = tb.port_stream(port)
    other = 1 - stream
    tb.note(f"stream {stream} pauses in a frame, then both streams commit in one write")
    tb.entry(stream, 0, 1, 2, max_iter=6)
    tb.entry(other, 3, 0, 1)
    tb.hold(port)
    tb.frame(port, 0, "awgn", 4.0, pause=(2, 900))
    tb.release(port)
    tb.idle(30)
    tb.write(COMMIT, 3)
    tb.open_bank = None
    tb.active[other] = list(tb.shadow[other])
    tb.read(CT_WSEL, 2)
    tb.read(COMMIT_STS, 1 << stream | 3 << 8 | 1 << 12, 0x3333)
    tb.read(COMMIT, 1 << stream)
    tb.read(IRQ_STATUS, 1 << (4 + other), 0x30)
    tb.read(MCS_ACTIVE + 64 * other + 12, mcs_word(0, 1))
    tb.read(MCS_ACTIVE + 64 * stream, mcs_word(0, 0))

    tb.note("accesses while the commit is pending")
    tb.write(COMMIT, 1 << stream)
    tb.write(COMMIT, 0)
    tb.read(COMMIT_STS, 1 << stream, 0x3)
    tb.write(MCS_SHADOW + 64 * stream + 4, mcs_word(1, 2), err=1)
    tb.write(MCS_SHADOW + 64 * stream + 8, 0, err=1)
    tb.read(MCS_SHADOW + 64 * stream + 4, tb.shadow[stream][1])
    tb.write(MCS_SHADOW + 64 * other + 8, mcs_word(0, 0))
    tb.shadow[other][2] = mcs_word(0, 0)
    tb.write(CT_WSEL, 1, err=1)
    tb.write(CT_WSEL, 0, err=1)
    tb.read(CT_WSEL, 2)
    tb.write(ct_addr(2, 0, 0), 1, err=1)
    tb.write(code_addr(2), 4, err=1)
    tb.read(IRQ_STATUS, 0, 1 << (4 + stream))

    tb.note("the paused frame ends and the commit lands once")
    tb.wait_sent(port)
    tb.active[stream] = list(tb.shadow[stream])
    tb.poll(COMMIT_STS, 0, 1 << stream, 400)
    tb.read(IRQ_STATUS, 1 << (4 + stream), 1 << (4 + stream))
    tb.read(MCS_ACTIVE + 64 * stream, mcs_word(1, 2, max_iter=6))
    tb.write(IRQ_STATUS, 0x30)
    tb.hold(port)
    for _ in range(6):
        tb.frame(port, int(tb.rng.integers(0, 2)), "awgn", 3.5)
    tb.release(port)
    tb.wait_sent(port)
    tb.idle(100)
    tb.read(IRQ_STATUS, 0, 0x30)
    tb.read(COMMIT, 0)
    tb.end()
    tb.poll(COMMIT_STS, 0x3 << 8, 0x3333, 2000)


def t_prog_code_swap(tb, rounds=4, frames=40):
    """Code 3 of the idle bank is rewritten and read back while frames of code 3 of the other
    bank decode, then the entries switch to it."""
    governor_off(tb)
    z = tb.z
    tb.open(0)
    tb.load(0, 3, codes.load_code("a", "34", z))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 3)
        tb.entry(s, 1, 0, 3, shorten=8 * z, punct=True, max_iter=5)
    commit_streams(tb)
    tb.set_ctrl(False)
    tb.backpressure(85, 0, 0)
    bank = 0
    picks = [("b", "45"), ("a", "910"), ("b", "34"), ("a", "78")]
    for k in range(rounds):
        for p in range(tb.ports):
            tb.hold(p)
            for i in range(frames):
                kind = "random" if i % 5 == 0 else "awgn"
                tb.frame(p, int(tb.rng.integers(0, 2)), kind, float(tb.rng.uniform(2.5, 4.5)),
                         gap=int(tb.rng.integers(20, 70)))
            tb.release(p)
        idle = 1 - bank
        tb.poll(COMMIT_STS, 0, 1 << (8 + idle) | 1 << (12 + idle), 20000)
        family, rate = picks[k % len(picks)]
        new = codes.load_code(family, rate, z)
        tb.note(f"round {k}: code 3 of bank {idle} rewritten as {family} {rate} under traffic")
        tb.open(idle)
        tb.load(idle, 3, new, shuffle=True)
        read_code(tb, 3, new)
        tb.close()
        for s in streams(tb):
            tb.entry(s, 0, idle, 3)
            tb.entry(s, 1, idle, 3, shorten=8 * int(tb.rng.integers(0, 2 * z + 1)),
                     punct=bool(tb.rng.integers(0, 2)), max_iter=int(tb.rng.integers(2, 9)))
        for p in range(tb.ports):
            tb.wait_sent(p)
        commit_streams(tb)
        bank = idle
    tb.hold_all()
    awgn_frames(tb, 6, [0, 1])
    tb.release_all()
    tb.end(60000)


def t_prog_enc_reload(tb):
    """TRX: a code rewritten with fewer rows and other blocks reaches the encoder's own copy.

    Both streams then commit in one write while each input is paused in a
    frame, and each commit lands at its own input's TLAST.
    """
    from top_tests import disjoint_code

    governor_off(tb)
    z = tb.z
    old = codes.load_code("a", "34", z)
    tb.open(0)
    tb.load(0, 0, old)
    tb.close()
    tb.open(1)
    tb.load(1, 1, codes.load_code("b", "910", z))
    tb.close()
    for s in range(2):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 0, shorten=8 * z, punct=True)
    tb.write(COMMIT, 3)
    tb.active = [list(tb.shadow[0]), list(tb.shadow[1])]
    tb.poll(COMMIT_STS, 0, 3)
    tb.set_ctrl(True)
    tb.cmd("CWBP 80")
    tb.backpressure(80, 0, 0)

    def both(count):
        tb.hold(0)
        tb.enc_hold()
        for _ in range(count):
            entry = int(tb.rng.integers(0, 2))
            tb.frame(0, entry, "awgn", float(tb.rng.uniform(3.0, 5.0)))
            tb.enc_frame(entry)
        tb.release(0)
        tb.enc_release()
        tb.wait_sent(0)
        tb.wait_out(0)
        tb.enc_wait_sent()
        tb.cw_wait()

    both(6)
    tb.note("bank 0 left, code 0 rewritten with four rows")
    for s in range(2):
        tb.entry(s, 0, 1, 1)
        tb.entry(s, 1, 1, 1, punct=True)
    tb.write(COMMIT, 3)
    tb.active = [list(tb.shadow[0]), list(tb.shadow[1])]
    tb.poll(COMMIT_STS, 0, 3)
    tb.poll(COMMIT_STS, 0x2 << 8, 0x3333, 2000)
    new = disjoint_code(tb, old)
    tb.open(0)
    tb.load(0, 0, new, shuffle=True)
    tb.close()
    both(3)

    tb.note("both streams commit in one write while each input is paused in a frame")
    for s in range(2):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 0, shorten=16, punct=True, max_iter=5)
    tb.hold(0)
    tb.enc_hold()
    tb.frame(0, 0, "awgn", 4.0, pause=(2, 300))
    tb.enc_frame(0, pause=(1, 700))
    tb.release(0)
    tb.enc_release()
    tb.idle(60)
    tb.write(COMMIT, 3)
    tb.read(COMMIT, 3)
    tb.read(COMMIT_STS, 0x3 | 0x3 << 8 | 0x2 << 12, 0x3333)
    tb.active = [list(tb.shadow[0]), list(tb.shadow[1])]
    tb.wait_sent(0)
    tb.poll(COMMIT, 2, 3, 300)
    tb.enc_wait_sent()
    tb.poll(COMMIT, 0, 3, 300)
    both(8)
    tb.enc_end()
    tb.end()
    tb.poll(COMMIT_STS, 0x1 << 8, 0x3333, 2000)


def t_prog_ref_leak(tb, chunks=6, frames=24):
    """Both banks in use at once with every error kind, aborts and parks, then neither is held.

    Entries of both banks are mixed frame by frame. Once every frame has
    left, the maps are cleared, and both banks must read neither active nor
    referenced and open for writing.
    """
    governor_off(tb)
    z = tb.z
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", "910", z))
    tb.load(0, 1, codes.load_code("a", "45", z))
    tb.close()
    tb.open(1)
    tb.load(1, 0, codes.load_code("b", "910", z))
    tb.load(1, 2, codes.load_code("b", "78", z))
    tb.close()
    for s in range(2):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 1, 0)
        tb.entry(s, 2, 0, 1, shorten=8 * z, punct=True, max_iter=4)
        tb.entry(s, 3, 1, 2, shorten=16 * z, max_iter=3)
        tb.entry(s, 4, 1, 2, punct=True)
    tb.write(COMMIT, 3)
    tb.active = [list(tb.shadow[0]), list(tb.shadow[1])]
    tb.poll(COMMIT_STS, 0, 3)
    tb.set_ctrl(True)
    tb.backpressure(70, 300, 60)
    tb.cmd("CWBP 70")
    kinds = [None] * 6 + ["early", "late", "keep_mid", "keep_last", "keep_extra"]
    every = (1 << tb.cores) - 1
    for k in range(chunks):
        for p in range(tb.ports):
            own = tb.port_stream(p)
            tb.hold(p)
            for _ in range(frames):
                pick = tb.rng.random()
                if pick < 0.1:
                    tb.frame(p, 9, "random")
                elif pick < 0.15:
                    tb.frame(p, 0, "random", stream=1 - own)
                else:
                    error = kinds[int(tb.rng.integers(0, len(kinds)))]
                    kind = "random" if tb.rng.random() < 0.15 else "awgn"
                    tb.frame(p, int(tb.rng.integers(0, 5)), kind, float(tb.rng.uniform(2.5, 5.0)),
                             error=error, gap=int(tb.rng.integers(0, 4)))
            tb.frame(p, int(tb.rng.integers(0, 5)), "awgn", 4.0, error="abort")
            tb.release(p)
        if tb.build == "trx":
            tb.enc_hold()
            for _ in range(frames // 2):
                pick = tb.rng.random()
                if pick < 0.1:
                    tb.enc_frame(9)
                else:
                    error = kinds[int(tb.rng.integers(0, len(kinds)))]
                    tb.enc_frame(int(tb.rng.integers(0, 5)), error=error)
            tb.enc_release()
        tb.idle(int(tb.rng.integers(50, 200)))
        mask = int(tb.rng.integers(0, every))
        tb.write(CORE_PARK, mask)
        for p in range(tb.ports):
            tb.wait_sent(p)
            tb.write(ING_ABORT, 1 << tb.port_stream(p))
        tb.write(CORE_PARK, 0)
        if tb.build == "trx":
            tb.enc_wait_sent()
    if tb.build == "trx":
        tb.enc_end()
    tb.end(100000)

    tb.note("maps cleared, neither bank active or referenced")
    for s in range(2):
        for e in range(5):
            tb.invalidate(s, e)
    tb.write(COMMIT, 3)
    tb.active = [list(tb.shadow[0]), list(tb.shadow[1])]
    tb.poll(COMMIT_STS, 0, 0x3333, 2000)
    tb.open(0)
    tb.read(CT_WSEL, 0)
    tb.open(1)
    tb.read(CT_WSEL, 1)
    tb.close()


def t_prog_commit_both(tb, rounds=3):
    """RX2: both streams commit in one write while both ports are paused in frames.

    Each commit lands at its own port's TLAST, the ports ending in either
    order, and the next frames of each port use the new map.
    """
    governor_off(tb)
    z = tb.z
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", "910", z))
    tb.close()
    tb.open(1)
    tb.load(1, 0, codes.load_code("b", "78", z))
    tb.close()
    for s in range(2):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 0, shorten=64, punct=True)
    commit_streams(tb)
    tb.set_ctrl(True)
    tb.backpressure(80, 0, 0)
    bank = 0
    for k in range(rounds):
        pauses = (300, 700) if k % 2 == 0 else (700, 300)
        first = 0 if pauses[0] < pauses[1] else 1
        tb.note(f"round {k}: port {first} ends its paused frame first")
        for s in range(2):
            tb.wait_out(s)
        tb.poll(COMMIT_STS, 0, 0x3000, 2000)
        for p in range(2):
            tb.hold(p)
            tb.frame(p, int(tb.rng.integers(0, 2)), "awgn", 4.0, pause=(3, pauses[p]))
            tb.release(p)
        tb.idle(60)
        bank = 1 - bank
        for s in range(2):
            tb.entry(s, 0, bank, 0)
            tb.entry(s, 1, bank, 0, shorten=8 * int(tb.rng.integers(0, 2 * z + 1)), punct=True)
        tb.write(COMMIT, 3)
        tb.active = [list(tb.shadow[0]), list(tb.shadow[1])]
        tb.read(COMMIT, 3)
        tb.read(COMMIT_STS, 0x3 | 0x3 << 8 | 1 << (12 + 1 - bank), 0x3333)
        tb.wait_sent(first)
        tb.poll(COMMIT, 1 << (1 - first), 3, 300)
        tb.wait_sent(1 - first)
        tb.poll(COMMIT, 0, 3, 300)
        for p in range(2):
            tb.hold(p)
            for _ in range(4):
                tb.frame(p, int(tb.rng.integers(0, 2)), "awgn", 4.0)
            tb.release(p)
        for p in range(2):
            tb.wait_sent(p)
    tb.end()
    tb.poll(COMMIT_STS, 1 << (8 + bank), 0x3333, 2000)


# PARKING

def t_prog_park_one(tb, frames=400):
    """Every core but one is parked in turn under load, then all are unparked."""
    governor_off(tb)
    z = tb.z
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", "910", z))
    tb.load(0, 1, codes.load_code("a", "34", z))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 1, max_iter=4)
        tb.entry(s, 2, 0, 1, shorten=16 * z, punct=True)
    commit_streams(tb)
    tb.set_ctrl(True)
    tb.backpressure(90, 0, 0)
    every = (1 << tb.cores) - 1
    for p in range(tb.ports):
        tb.hold(p)
        for i in range(frames):
            kind = "random" if i % 17 == 0 else "awgn"
            tb.frame(p, int(tb.rng.integers(0, 3)), kind, float(tb.rng.uniform(3.0, 5.0)))
        tb.release(p)
    keeps = [int(c) for c in tb.rng.permutation(tb.cores)[:4]]
    for keep in keeps:
        mask = every & ~(1 << keep)
        tb.note(f"every core but core {keep} parked")
        tb.idle(int(tb.rng.integers(10, 60)))
        tb.write(CORE_PARK, mask)
        tb.cmd(f"PARKCHK 3 {mask:x}")
        tb.poll(CORE_STS, mask, 0xFF, 6000)
        tb.cmd(f"CORES 60 {1 << keep}")
        tb.cmd(f"PARKCHK 2 {mask:x}")
    tb.note("park bits cleared and set again before the cores drain")
    mask = every & ~(1 << keeps[0])
    tb.write(CORE_PARK, 0)
    tb.idle(int(tb.rng.integers(5, 30)))
    tb.write(CORE_PARK, mask)
    tb.cmd(f"PARKCHK 4 {mask:x}")
    tb.poll(CORE_STS, mask, 0xFF, 6000)
    tb.cmd(f"CORES 60 {1 << keeps[0]}")
    tb.note("unparked under load")
    tb.write(CORE_PARK, 0)
    tb.cmd("PARKCHK 2 0")
    tb.poll(CORE_STS, 0, 0xFF, 200)
    tb.end(100000)
    tb.read(CORE_STS, 0)


# GOVERNOR

def drain(tb):
    """Every frame queued so far has been sent and delivered."""
    for p in range(tb.ports):
        tb.wait_sent(p)
    for s in streams(tb):
        tb.wait_out(s, 100000)


def pinned_counts(results, limit):
    """Counters of frames decoded under a fixed limit, from (MAX_ITER, result) pairs."""
    counts = np.zeros(13, np.int64)
    for max_iter, r in results:
        cap = min(max_iter, max(2, limit))
        iterations = min(r.iterations, cap)
        cut = r.iterations > cap
        counts[STAT_FRAMES] += 1
        counts[STAT_PARITY_FAIL] += int(cut or not r.parity_ok)
        counts[STAT_GOV_CUT] += int(cut)
        counts[STAT_ITER_1 + iterations - 1] += 1
    return counts


def t_prog_gov_pin(tb, frames=24, fillers=None):
    """Batches decoded under a known iteration limit, whose statistics must match the model.

    Step 0 has threshold 1 and hysteresis 2, so it is left only when the
    stream's buffer is empty. Each batch waits behind parked cores until the
    step is entered, and random filler frames on entry 4 follow it, so the
    buffer stays occupied until every counted frame has been delivered. The
    counters of entries 0 to 3 must then equal the model's counts under the
    cap max(2, L_0), and once the buffer is empty GOV_STS must read 8 within
    a few cycles. GOV_LIM is rewritten with the buffer empty and under load,
    hysteresis 0 under load keeps the step, and clearing the threshold under
    load returns the limit to 8.
    """
    z = tb.z
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", "34", z))
    tb.close()
    caps = {0: 8, 1: 3, 2: 2, 3: 1}
    filler = 4
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 0, max_iter=3)
        tb.entry(s, 2, 0, 0, shorten=8 * z, punct=True, max_iter=2)
        tb.entry(s, 3, 0, 0, shorten=16, max_iter=1)
        tb.entry(s, filler, 0, 0)
    commit_streams(tb)
    tb.set_ctrl(True)
    tb.history = True
    tb.backpressure(100, 0, 0)
    own = streams(tb)
    every = (1 << tb.cores) - 1
    occupancy = sum(0x1F << 8 * s for s in own)
    # The fillers must keep arriving until the counted frames are delivered and
    # the writes under load are done. At Z = 16 about 50 were needed on the TRX
    # port and 30 on an RX2 port, and three times that is sent.
    fillers = fillers or (150 if tb.ports == 1 else 90)

    def lim_word(limit, hyst=2):
        return limit | 8 << 4 | 8 << 8 | 8 << 12 | hyst << 16

    def sts(values):
        return sum(values[s] << 8 * s for s in own), sum(0xF << 8 * s for s in own)

    def batch(limits, label, under_load=None):
        tb.note(f"batch at limits {limits} ({label})")
        tb.write(CORE_PARK, every)
        tb.poll(CORE_STS, every, 0xFF, 4000)
        tb.write(STAT_SNAP, 1)
        results = {(s, e): [] for s in own for e in caps}
        counted = {}
        for p in range(tb.ports):
            tb.hold(p)
            for i in range(frames):
                kind = "random" if i % 4 == 1 else "awgn"
                entry = 0 if i % 2 else int(tb.rng.integers(1, 4))
                result = tb.frame(p, entry, kind, float(tb.rng.uniform(3.0, 5.5)))
                results[(tb.port_stream(p), entry)].append((caps[entry], result))
            counted[tb.port_stream(p)] = tb.exp_count[tb.port_stream(p)]
            for _ in range(fillers):
                tb.frame(p, filler, "random")
        tb.release_all()

        # Step entered while the frames wait
        tb.idle(150)
        value, mask = sts(limits)
        tb.poll(GOV_STS, value, mask, 4000)
        tb.cmd(f"PRINT lbuf_occ_parked {LBUF_OCC:x}")
        tb.write(CORE_PARK, 0)
        for s in own:
            tb.cmd(f"WAIT_IDX {s} {counted[s]} 30000")
        tb.cmd(f"PRINT lbuf_occ_after_counted {LBUF_OCC:x}")
        tb.read(GOV_STS, value, mask)
        if under_load:
            under_load()

        # Empty buffer leaves the step
        for p in range(tb.ports):
            tb.wait_sent(p)
        tb.poll(LBUF_OCC, 0, occupancy, 20000)
        tb.idle(3)
        tb.cmd(f"GOVSAMPLE 4 0 2 {sum(1 << s for s in own)}")

        drain(tb)
        tb.write(STAT_SNAP, 1)
        for (s, e), frames_of in results.items():
            counts = pinned_counts(frames_of, limits[s])
            for k in range(13):
                if k == 2 or k == 4:
                    continue
                tb.read(stat_addr(s, e, k), int(counts[k]))
        for s in own:
            tb.read(stat_addr(s, filler, STAT_FRAMES), fillers)

    limits = {0: 3, 1: 5}
    for s in own:
        tb.write(GOV_LIM[s], lim_word(limits[s]))
        tb.write(GOV_THR[s], 1)
    batch(limits, "first entry")

    tb.note("GOV_LIM rewritten with the buffer empty, no step is entered")
    limits = {0: 0, 1: 6}
    for s in own:
        tb.write(GOV_LIM[s], lim_word(limits[s]))
    value, mask = sts({0: 8, 1: 8})
    # The limit is applied in the cycle after the access cycle and shows in
    # GOV_STS one cycle later, so a read after one idle cycle would see a step
    tb.idle(1)
    tb.read(GOV_STS, value, mask)

    def rewrite_limits(new_limits):
        tb.note("GOV_LIM rewritten under load")
        for s in own:
            tb.write(GOV_LIM[s], lim_word(new_limits[s]))
        value, mask = sts(new_limits)
        tb.idle(1)
        tb.read(GOV_STS, value, mask)

    def hyst_and_clear(limits):
        tb.note("hysteresis 0 under load keeps the step")
        for s in own:
            tb.write(GOV_LIM[s], lim_word(limits[s], hyst=0))
        value, mask = sts(limits)
        tb.idle(1)
        tb.read(GOV_STS, value, mask)
        for s in own:
            tb.write(GOV_LIM[s], lim_word(limits[s]))
        tb.note("threshold cleared under load, the limit returns to 8")
        for s in own:
            tb.write(GOV_THR[s], 0)
        value, mask = sts({0: 8, 1: 8})
        tb.idle(1)
        tb.read(GOV_STS, value, mask)

    next_limits = {0: 4, 1: 3}
    batch(limits, "limits 0 and 6", lambda: rewrite_limits(next_limits))
    batch(next_limits, "limits 4 and 3", lambda: hyst_and_clear(next_limits))
    batch({s: 8 for s in own}, "no step")
    tb.end()


TESTS = {
    "prog_ct_errs": t_prog_ct_errs,
    "prog_wsel_switch": t_prog_wsel_switch,
    "prog_cfg_bank": t_prog_cfg_bank,
    "prog_commit_pend": t_prog_commit_pend,
    "prog_code_swap": t_prog_code_swap,
    "prog_enc_reload": t_prog_enc_reload,
    "prog_ref_leak": t_prog_ref_leak,
    "prog_commit_both": t_prog_commit_both,
    "prog_park_one": t_prog_park_one,
    "prog_gov_pin": t_prog_gov_pin,
}
