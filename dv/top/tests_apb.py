from gen_top import (COMMIT, COMMIT_STS, CT_WSEL, CTRL, DISP_WEIGHT, GOV_LIM, GOV_STS, GOV_THR,
                     HARQ_FLUSH, HARQ_VALID, HDR_DROP, ID, ING_ABORT, IRQ_ENABLE, IRQ_STATUS,
                     LEN_ERR, MCS_ACTIVE, MCS_SHADOW, NO_BLOCK, RSV_CORE, RSV_LBUF, RSV_ROB,
                     STAT_SNAP, VERSION, VERSION_VALUE, WIN_CFG, WIN_MEAN, code_addr, codes,
                     ct_addr, mcs_word, stat_addr, stats)
from tests_codec import (SLOTS, codec_setup, commit_both, disable_governor, drain, finish,
                         irq_bits, model_statistics, rw_registers, stat_begin, stat_counters)
from top_tests import CORE_PARK, LBUF_OCC, id_value, load_rates, streams

ROB_DEPTH = 72
WIN_MEAN_LATENCY = 3


# REGISTER RULES

def field_limits(tb):
    """Fields as (low bit, width, lowest, highest) per address, every other bit reserved."""
    rsv_core = tb.cores * SLOTS // 2
    return {
        CTRL: [(0, 1, 0, 1)],
        IRQ_ENABLE: [(0, irq_bits(tb), 0, (1 << irq_bits(tb)) - 1)],
        CORE_PARK: [(0, tb.cores, 0, (1 << tb.cores) - 1)],
        GOV_THR[0]: [(8 * i, 5, 0, 16) for i in range(4)],
        GOV_THR[1]: [(8 * i, 5, 0, 16) for i in range(4)],
        GOV_LIM[0]: [(4 * i, 4, 0, 8) for i in range(4)] + [(16, 4, 0, 15)],
        GOV_LIM[1]: [(4 * i, 4, 0, 8) for i in range(4)] + [(16, 4, 0, 15)],
        DISP_WEIGHT: [(0, 4, 1, 15), (8, 4, 1, 15)],
        RSV_LBUF: [(0, 5, 0, 8), (8, 5, 0, 8)],
        RSV_CORE: [(0, 6, 0, rsv_core), (8, 6, 0, rsv_core)],
        RSV_ROB: [(0, 7, 0, ROB_DEPTH // 2), (8, 7, 0, ROB_DEPTH // 2)],
        WIN_CFG: [(0, 4, 0, 12), (8, 4, 0, 12)],
    }


def legal(fields, value):
    used = 0
    for low, width, lowest, highest in fields:
        mask = (1 << width) - 1
        used |= mask << low
        if not lowest <= (value >> low & mask) <= highest:
            return False
    return value & ~used & 0xFFFFFFFF == 0


def mcs_legal(tb, value):
    if value >> 21:
        return False
    if not value & 1:
        return True
    shorten = value >> 10 & 0x7FF
    max_iter = value >> 6 & 15
    return shorten % 8 == 0 and shorten <= 16 * tb.z and 1 <= max_iter <= 8


def random_word(tb, fields):
    """A field-sized value, sometimes past a limit and sometimes with one reserved bit set."""
    rng = tb.rng
    value = 0
    for low, width, lowest, highest in fields:
        top = (1 << width) - 1
        pick = int(rng.integers(lowest, highest + 1)) if rng.random() < 0.85 else \
            int(rng.integers(0, top + 1))
        value |= pick << low
    if rng.random() < 0.1:
        value |= 1 << int(rng.integers(0, 32))
    return value


def unmapped(tb):
    """Addresses outside the map that need no bank open, and holes inside the arrays."""
    if tb.fh:
        return [0x007C, 0x0078, 0x0088, 0x00FC, 0x0100, 0x01FC, 0x0480, 0x04FC, 0x0580, 0x05FC,
                0x0600, 0x0FFC, stat_addr(1, 0, 13), stat_addr(1, 7, 14), stat_addr(1, 15, 15),
                0x1800, 0x2000, 0x7FFC]
    return [0x007C, 0x0078, 0x00FC, 0x0100, 0x01FC, 0x0480, 0x04FC, 0x0580, 0x05FC, 0x0600,
            0x0FFC, stat_addr(0, 0, 13), stat_addr(0, 7, 14), stat_addr(1, 15, 15), 0x1800,
            0x2000, 0x7FFC]


# APB TESTS

def t_apb_strobe(tb):
    """Partial strobes and reserved bits on every register class change no state."""
    codec_setup(tb)
    disable_governor(tb)
    limits = field_limits(tb)

    tb.note("partial strobes on the plain registers")
    for addr, reset, value, _ in rw_registers(tb):
        tb.write(addr, value)
        for strb in range(15):
            tb.cmd(f"WS {addr:x} {reset:x} {strb:x} 1")
        tb.read(addr, value)
        tb.write(addr, reset)
        assert legal(limits[addr], value) and legal(limits[addr], reset)
    tb.read(CTRL, 0)
    tb.set_ctrl(True)
    disable_governor(tb)

    tb.note("W1C causes kept on a partial strobe or a reserved bit")
    tb.read(IRQ_STATUS, 0x30, 0x30)
    for strb in range(15):
        tb.cmd(f"WS {IRQ_STATUS:x} ff {strb:x} 1")
    tb.write(IRQ_STATUS, (2 << irq_bits(tb)) - 1, err=1)
    tb.write(IRQ_STATUS, 1 << 31 | 0x30, err=1)
    tb.read(IRQ_STATUS, 0x30, 0x30)
    tb.write(IRQ_ENABLE, 0x30)
    tb.cmd("IRQ 1")
    tb.write(IRQ_STATUS, 0x30)
    tb.cmd("IRQ 0")
    tb.read(IRQ_STATUS, 0)
    tb.write(IRQ_ENABLE, 0)

    tb.note("commit and bank select refused")
    tb.entry(0, 5, 0, 1, shorten=16, max_iter=3)
    before = tb.active[0][5]
    for strb in (1, 3, 7, 0xE):
        tb.cmd(f"WS {COMMIT:x} 1 {strb:x} 1")
    tb.write(COMMIT, 1 | 1 << 4, err=1)
    tb.idle(10)
    tb.read(COMMIT_STS, 0, 3)
    tb.read(COMMIT, 0)
    tb.read(MCS_ACTIVE + 4 * 5, before)
    tb.read(IRQ_STATUS, 0)
    tb.commit(0)
    tb.read(MCS_ACTIVE + 4 * 5, tb.shadow[0][5])
    tb.write(IRQ_STATUS, 0xFF)
    for strb in (1, 2, 4, 8, 0xE):
        tb.cmd(f"WS {CT_WSEL:x} 1 {strb:x} 1")
    tb.write(CT_WSEL, 1 | 1 << 8, err=1)
    tb.read(CT_WSEL, 2)
    tb.read(COMMIT_STS, 0, 3 << 4)

    tb.note("code table writes refused")
    tb.open(1)
    tb.cmd(f"WS {code_addr(2):x} 4 7 1")
    tb.read(code_addr(2), 0)
    tb.write(code_addr(2), 4 | 1 << 6, err=1)
    tb.read(code_addr(2), 0)
    tb.write(code_addr(2), 4 | 2 << 4 | 1 << 31)
    tb.read(code_addr(2), 4 | 2 << 4 | 1 << 31)
    tb.read(code_addr(2, 4), 0x3210)
    tb.cmd(f"WS {code_addr(2, 4):x} 0123 3 1")
    tb.write(code_addr(2, 4), 0x0124, err=1)
    tb.read(code_addr(2, 4), 0x3210)
    tb.write(code_addr(2, 8), 1 << 8, err=1)
    tb.read(code_addr(2, 8), 0)
    tb.cmd(f"WS {ct_addr(2, 0, 0):x} 3 e 1")
    tb.write(ct_addr(2, 0, 0), 3 | 1 << 7, err=1)
    tb.read(ct_addr(2, 0, 0), NO_BLOCK)
    tb.write(ct_addr(2, 0, 0), 3)
    tb.read(ct_addr(2, 0, 0), 3)
    tb.close()

    tb.note("shadow entry refused")
    word = tb.shadow[0][6]
    tb.cmd(f"WS {MCS_SHADOW + 4 * 6:x} {mcs_word(0, 2, 8, True, 2):x} 1 1")
    tb.write(MCS_SHADOW + 4 * 6, mcs_word(0, 2, 8, True, 2) | 1 << 21, err=1)
    tb.read(MCS_SHADOW + 4 * 6, word)

    tb.note("abort refused in the middle of a frame")
    tb.hold(0)
    tb.frame(0, 0, "awgn", 4.0, pause=(2, 400))
    tb.release(0)
    tb.idle(80)
    tb.cmd(f"WS {ING_ABORT:x} 1 1 1")
    tb.write(ING_ABORT, 1 | 1 << 2, err=1)
    tb.write(ING_ABORT, 1 << 31 | 1, err=1)
    if tb.build == "trx":
        tb.enc_hold()
        tb.enc_frame(0, pause=(1, 400))
        tb.enc_release()
        tb.idle(80)
        tb.cmd(f"WS {ING_ABORT:x} 2 2 1")
        tb.write(ING_ABORT, 2 | 1 << 4, err=1)
    drain(tb)
    tb.read(LEN_ERR[0], 0)
    tb.read(LEN_ERR[1], 0)

    # Process 0 holds the frame above, so a refused flush shows as a valid flag kept
    if tb.fh:
        tb.note("HARQ flush refused")
        tb.read_harq_valid()
        for strb in range(15):
            tb.cmd(f"WS {HARQ_FLUSH:x} ffff {strb:x} 1")
        tb.write(HARQ_FLUSH, 1 << 16 | 1, err=1)
        tb.write(HARQ_FLUSH, 1 << 31 | 0xFFFF, err=1)
        tb.read_harq_valid()
        tb.cmd(f"WS {HARQ_VALID:x} 0 f 1")
        tb.harq_flush(0xFFFF)
        tb.read_harq_valid()

    tb.note("snapshot refused")
    tb.cmd(f"WS {STAT_SNAP:x} 1 1 1")
    tb.cmd(f"WS {STAT_SNAP:x} 1 7 1")
    tb.write(STAT_SNAP, 3, err=1)
    tb.write(STAT_SNAP, 1 << 31 | 1, err=1)
    for s in range(2):
        for e in range(16):
            tb.read(stat_addr(s, e, stats.FRAMES), 0)
    tb.write(STAT_SNAP, 1)
    model_statistics(tb)
    tb.cmd(f"STATMIN 1 {stats.FRAMES}")
    tb.cmd("STATALL")
    tb.cmd(f"WS {STAT_SNAP:x} 1 e 1")
    model_statistics(tb)
    tb.write(STAT_SNAP, 1)
    for s in range(2):
        for e in range(16):
            tb.read(stat_addr(s, e, stats.FRAMES), 0)
    tb.cmd("STATALL")
    finish(tb)


def t_apb_address(tb):
    """Unaligned and unmapped addresses and writes to VERSION answer PSLVERR and change nothing.

    A refused read returns PRDATA 0.
    """
    codec_setup(tb)
    tb.write(IRQ_ENABLE, 0x5A)
    tb.write(IRQ_STATUS, 0xFF)
    regs = [ID, CTRL, CT_WSEL, COMMIT, COMMIT_STS, ING_ABORT, IRQ_STATUS, IRQ_ENABLE, GOV_THR[0],
            GOV_STS, WIN_CFG, WIN_MEAN[0], VERSION, STAT_SNAP, MCS_SHADOW, MCS_ACTIVE + 0x7C,
            stat_addr(0, 0, 0), stat_addr(1, 15, 12)]
    if tb.fh:
        regs += [HARQ_FLUSH, HARQ_VALID, stat_addr(0, 15, 15)]

    def unchanged():
        tb.read(CTRL, 1)
        tb.read(CT_WSEL, 2)
        tb.read(COMMIT_STS, 0, 3)
        tb.read(IRQ_ENABLE, 0x5A)
        tb.read(IRQ_STATUS, 0)
        tb.read(WIN_CFG, 6 | 6 << 8)
        for e in range(16):
            tb.read(MCS_ACTIVE + 4 * e, tb.active[0][e])

    tb.note("unaligned addresses")
    for addr in regs:
        for low in (1, 2, 3):
            tb.read(addr + low, 0, 0xFFFFFFFF, err=1)
            tb.write(addr + low, 1, err=1)
    unchanged()

    tb.note("holes in the map")
    for addr in unmapped(tb):
        tb.read(addr, 0, 0xFFFFFFFF, err=1)
        tb.write(addr, 0xFFFFFFFF, err=1)
    tb.read(stat_addr(1, 15, 12), 0)

    tb.note("VERSION is read-only")
    tb.read(VERSION, VERSION_VALUE)
    for data in (0, VERSION_VALUE, 0xFFFFFFFF):
        tb.write(VERSION, data, err=1)
    tb.cmd(f"WS {VERSION:x} {VERSION_VALUE:x} 3 1")
    tb.read(VERSION, VERSION_VALUE)
    unchanged()

    if tb.fh:
        tb.note("HARQ_VALID is read-only and HARQ_FLUSH reads 0")
        for data in (0, 1, 0xFFFF, 0xFFFFFFFF):
            tb.write(HARQ_VALID, data, err=1)
        tb.read(HARQ_VALID, 0)
        tb.read(HARQ_FLUSH, 0)
        tb.write(stat_addr(0, 15, 15), 0, err=1)
        tb.read(stat_addr(0, 15, 15), 0)
        unchanged()

    tb.note("a loaded code reads 0 with PSLVERR while no bank is open")
    tb.read(code_addr(0), 0, 0xFFFFFFFF, err=1)
    tb.read(ct_addr(0, 0, 0), 0, 0xFFFFFFFF, err=1)
    tb.read(ct_addr(3, 1, 39), 0, 0xFFFFFFFF, err=1)

    tb.note("code table holes with bank 1 open")
    tb.open(1)
    code = codes.load_code("a", "910", tb.z)
    tb.load(1, 0, code, absent=False)
    for n in (0, 7):
        tb.read(code_addr(n, 12), 0, 0xFFFFFFFF, err=1)
        tb.write(code_addr(n, 12), 0, err=1)
        for low in (1, 2, 3, 5, 9):
            tb.read(code_addr(n) + low, 0, 0xFFFFFFFF, err=1)
    for addr in (code_addr(8), code_addr(31, 12), 0x03FC):
        tb.read(addr, 0, 0xFFFFFFFF, err=1)
        tb.write(addr, 4, err=1)
    rows = code.rows
    for r, c in ((0, 40), (0, 63), (rows - 1, 40), (rows, 0), (9, 0), (10, 0), (15, 63)):
        tb.read(ct_addr(0, r, c), 0, 0xFFFFFFFF, err=1)
        tb.write(ct_addr(0, r, c), 1, err=1)
    for low in (1, 2, 3):
        tb.read(ct_addr(0, 0, 0) + low, 0, 0xFFFFFFFF, err=1)
        tb.write(ct_addr(0, 0, 0) + low, 1, err=1)
    for c in (0, 39):
        h = int(code.shifts[0, c])
        tb.read(ct_addr(0, 0, c), h if h >= 0 else NO_BLOCK)
    tb.read(ct_addr(1, 0, 0), 0, 0xFFFFFFFF, err=1)
    tb.close()
    tb.read(COMMIT_STS, 0, 3 << 4)
    tb.end()


def t_apb_random(tb, count=1500):
    """Random reads and writes, legal and not, with and without idle cycles between them."""
    limits = field_limits(tb)
    values = {addr: reset for addr, reset, _, _ in rw_registers(tb)}
    shadow = [[0] * 16 for _ in range(2)]
    wsel = 2
    rng = tb.rng
    holes = unmapped(tb)
    plain = list(limits)
    for _ in range(count):
        kind = rng.random()
        if kind < 0.45:
            addr = int(rng.choice(plain))
            write = rng.random() < 0.6
            if write:
                word = random_word(tb, limits[addr])
                strb = 0xF if rng.random() < 0.85 else int(rng.integers(0, 15))
                ok = strb == 0xF and legal(limits[addr], word)
                tb.cmd(f"WS {addr:x} {word:x} {strb:x} {int(not ok)}")
                if ok:
                    values[addr] = word
            else:
                tb.read(addr, values[addr])
        elif kind < 0.65:
            s = int(rng.integers(0, 2))
            e = int(rng.integers(0, 16))
            addr = MCS_SHADOW + 64 * s + 4 * e
            if rng.random() < 0.6:
                word = int(rng.integers(0, 1 << 21))
                if rng.random() < 0.5:
                    word = word & ~(7 << 10) & ~(15 << 6) | int(rng.integers(1, 9)) << 6
                    word = word & ~(0x7FF << 10) | 8 * int(rng.integers(0, 2 * tb.z + 1)) << 10
                if rng.random() < 0.05:
                    word |= 1 << int(rng.integers(21, 32))
                ok = mcs_legal(tb, word)
                tb.write(addr, word, err=int(not ok))
                if ok:
                    shadow[s][e] = word
            else:
                tb.read(addr, shadow[s][e])
                tb.read(MCS_ACTIVE + 64 * s + 4 * e, 0)
        elif kind < 0.75:
            if rng.random() < 0.5:
                sel = int(rng.integers(0, 4))
                tb.write(CT_WSEL, sel, err=int(sel == 3))
                if sel != 3:
                    wsel = sel
            else:
                tb.read(CT_WSEL, wsel)
        elif kind < 0.85:
            addr = int(rng.choice(holes)) if rng.random() < 0.5 else \
                int(rng.choice(plain)) + int(rng.integers(1, 4))
            if rng.random() < 0.5:
                tb.read(addr, 0, 0xFFFFFFFF, err=1)
            else:
                tb.write(addr, int(rng.integers(0, 1 << 32)), err=1)
        else:
            choice = int(rng.integers(0, 7 if tb.fh else 5))
            if choice == 0:
                tb.read(ID, id_value(tb))
            elif choice == 1:
                tb.read(GOV_STS, 8 | 8 << 8, 0xF0F)
            elif choice == 2:
                tb.read(COMMIT_STS, 1 << 4 + wsel if wsel < 2 else 0, 0x3333)
            elif choice == 3:
                s = int(rng.integers(0, 2))
                e = int(rng.integers(0, 16))
                tb.read(stat_addr(s, e, int(rng.integers(0, stat_counters(tb, s)))), 0)
            elif choice == 4:
                tb.read(IRQ_STATUS, 0)
            elif choice == 5:
                mask = int(rng.integers(0, 1 << 16))
                if rng.random() < 0.1:
                    mask |= 1 << int(rng.integers(16, 32))
                tb.harq_flush(mask, err=int(mask >> 16 != 0))
            elif rng.random() < 0.5:
                tb.read(HARQ_FLUSH, 0)
                tb.read_harq_valid()
            else:
                tb.write(HARQ_VALID, int(rng.integers(0, 1 << 32)), err=1)
        gap = int(rng.integers(0, 3)) if rng.random() < 0.3 else 0
        if gap:
            tb.idle(gap)
    tb.write(CORE_PARK, 0)
    tb.cmd("IRQ 0")
    tb.end()


def t_apb_reserved(tb):
    """Every bit of every writable register alone, against its field limits."""
    limits = field_limits(tb)
    for addr, reset, _, _ in rw_registers(tb):
        fields = limits[addr]
        current = reset
        for bit in range(32):
            word = reset ^ 1 << bit
            ok = legal(fields, word)
            tb.write(addr, word, err=int(not ok))
            if ok:
                current = word
            tb.read(addr, current)
        tb.write(addr, reset)
    tb.note("single bits of the write-only and W1C registers")
    for addr, allowed in ((CT_WSEL, (0, 1)), (COMMIT, (0, 1)), (ING_ABORT, (0, 1)),
                          (IRQ_STATUS, range(irq_bits(tb))), (STAT_SNAP, (0,))):
        for bit in range(32):
            tb.write(addr, 1 << bit, err=int(bit not in allowed))
        if addr == CT_WSEL:
            tb.write(CT_WSEL, 2)
    tb.poll(COMMIT_STS, 0, 3)
    if tb.fh:
        tb.note("single bits of HARQ_FLUSH and HARQ_VALID")
        for bit in range(32):
            tb.harq_flush(1 << bit, err=int(bit >= 16))
            tb.write(HARQ_VALID, 1 << bit, err=1)
        tb.read_harq_valid()
    tb.note("single bits of a shadow entry")
    base = mcs_word(0, 0, 0, False, 1)
    for bit in range(32):
        word = base ^ 1 << bit
        tb.write(MCS_SHADOW + 4, word, err=int(not mcs_legal(tb, word)))
    tb.write(MCS_SHADOW + 4, 8 << 10 | 1 << 6)
    tb.read(MCS_SHADOW + 4, 8 << 10 | 1 << 6)
    tb.write(MCS_SHADOW + 4, 3 << 10)
    tb.read(MCS_SHADOW + 4, 3 << 10)
    tb.write(MCS_SHADOW + 4, 0)
    tb.end()


# RATE MATCHING EDGES

def edge_settings(tb, loaded):
    """(code, S, punct) whose last beat on some port keeps one byte or is full."""
    z = tb.z
    out_w = 16 * z
    lanes = tb.lanes
    settings = []
    for n, code in enumerate(loaded):
        k = code.k
        for punct in (False, True):
            p = 2 * z if punct else 0
            total = 40 * z - p
            wanted = {0, 8, 16 * z, k % out_w, (k - 8) % out_w}
            for width in {8 * z, lanes}:
                for rest in (0, 8):
                    s = (total - rest) % width
                    wanted |= {s, s + width}
            for s in sorted(wanted):
                if 0 <= s <= 16 * z and s % 8 == 0:
                    settings.append((n, s, punct))
    return settings


CW_PATTERNS = [(0, 0), (2, 0x1), (3, 0x3), (8, 0x80), (5, 0x6), (7, 0x7E), (16, 0x00FF)]


def t_rate_edges(tb):
    """Entries at the beat edges of the LLR, egress, encoder and coded ports."""
    tb.open(0)
    loaded = load_rates(tb, 0, "a")
    tb.close()
    disable_governor(tb)
    tb.set_ctrl(True)
    settings = edge_settings(tb, loaded)
    tb.note(f"{len(settings)} settings")
    rounds = [settings[i:i + 16] for i in range(0, len(settings), 16)]
    for number, chunk in enumerate(rounds):
        for e in range(16):
            n, s, punct = chunk[e % len(chunk)]
            for stream in range(2):
                tb.entry(stream, e, 0, n, shorten=s, punct=punct, max_iter=1 + (e + number) % 8)
        commit_both(tb)
        if tb.build == "trx":
            length, mask = CW_PATTERNS[number % len(CW_PATTERNS)]
            tb.cmd(f"CWPAT {length} {mask:x}")
        tb.backpressure(100 if number % 2 == 0 else 60, 0, 0)
        gaps = number % 2 == 1
        tb.hold_all()
        if tb.build == "trx":
            tb.enc_hold()
        for e in range(16):
            for p in range(tb.ports):
                gap = int(tb.rng.integers(0, 6)) if gaps else 0
                tb.frame(p, e, "awgn", float(tb.rng.uniform(2.5, 5.0)), gap=gap)
            if tb.build == "trx":
                gap = int(tb.rng.integers(0, 6)) if gaps else 0
                tb.enc_frame(e, gap=gap, beat_gap=int(gaps and e % 3 == 0))
        tb.release_all()
        if tb.build == "trx":
            tb.enc_release()
        drain(tb, 60000)
    if tb.build == "trx":
        tb.cmd("CWPAT 0 0")
    tb.write(STAT_SNAP, 1)
    model_statistics(tb)
    tb.cmd("STATALL 1")
    for s in range(2):
        tb.read(LEN_ERR[s], 0)
    finish(tb, 60000)


# STATISTICS

def t_stat_window_cfg(tb):
    """Refused WIN_CFG writes keep the window, and an accepted one restarts it."""
    codec_setup(tb)
    disable_governor(tb)
    stat_begin(tb)
    tb.write(IRQ_STATUS, 0xFF)
    tb.write(IRQ_ENABLE, 0xC0)
    window_streams = streams(tb)
    windows = [stats.Window(), stats.Window()]
    delivered = [0, 0]

    def apply(log2n):
        word = log2n[0] | log2n[1] << 8
        tb.write(WIN_CFG, word)
        for s in range(2):
            windows[s].configure(log2n[s])

    def send(frames):
        for p in range(tb.ports):
            tb.hold(p)
            for _ in range(frames):
                tb.frame(p, int(tb.rng.integers(0, 13)), "awgn",
                         float(tb.rng.uniform(1.0, 4.0)))
            tb.release(p)
        drain(tb)
        tb.idle(WIN_MEAN_LATENCY + 2)
        completed = [False, False]
        for s in window_streams:
            counts = tb.iteration_counts(s)
            for it in counts[delivered[s]:]:
                completed[s] |= windows[s].deliver(it)
            delivered[s] = len(counts)
            tb.read(WIN_MEAN[s], windows[s].value)
        return completed

    apply((2, 2))
    tb.note("half a window, then refused writes")
    send(2)
    tb.write(WIN_CFG, 13 | 2 << 8, err=1)
    tb.write(WIN_CFG, 2 | 2 << 8 | 1 << 12, err=1)
    tb.cmd(f"WS {WIN_CFG:x} 202 7 1")
    tb.cmd(f"WS {WIN_CFG:x} 0 1 1")
    tb.read(WIN_CFG, 2 | 2 << 8)
    tb.write(STAT_SNAP, 1)
    model_statistics(tb)
    tb.cmd("STATALL")
    tb.note("the window completes with the frames from before")
    done = send(2)
    for s in window_streams:
        tb.read(WIN_MEAN[s], 1 << 16, 0xFFFF0000)
    tb.read(IRQ_STATUS, sum(int(done[s]) << 6 + s for s in range(2)), 0xC0)
    tb.cmd("IRQ 1")
    tb.write(IRQ_STATUS, 0xC0)
    tb.cmd("IRQ 0")

    tb.note("an accepted write of the same value restarts the window")
    send(3)
    apply((2, 2))
    done = send(3)
    tb.read(IRQ_STATUS, 0, 0xC0)
    tb.cmd("IRQ 0")
    for s in window_streams:
        tb.read(WIN_MEAN[s], 1 << 16, 0xFFFF0000)
    done = send(1)
    tb.read(IRQ_STATUS, sum(int(done[s]) << 6 + s for s in range(2)), 0xC0)
    for s in window_streams:
        tb.read(WIN_MEAN[s], 2 << 16, 0xFFFF0000)

    tb.note("one-frame windows")
    apply((0, 0))
    send(5)
    for s in window_streams:
        tb.read(WIN_MEAN[s], 7 << 16, 0xFFFF0000)

    if tb.build == "trx":
        tb.note("encoder frames leave the stream 1 window alone")
        tb.write(IRQ_STATUS, 0xFF)
        tb.enc_hold()
        for e in range(6):
            tb.enc_frame(e)
        tb.enc_release()
        drain(tb)
        tb.idle(10)
        tb.read(WIN_MEAN[1], 0)
        tb.read(IRQ_STATUS, 0, 0x80)
    tb.write(STAT_SNAP, 1)
    tb.cmd("STATALL 1")
    tb.cmd("WINSUM")
    finish(tb)


# The last coded beat of a one-beat frame follows its input beat by 13 to 16 cycles (measured)
SNAP_CODED_OFFSETS = [-1, 0] + list(range(8, 26))


def t_stat_snap_coded(tb):
    """STAT_SNAP swept across the coded output of one encoder frame, each interval checked."""
    tb.open(0)
    load_rates(tb, 0, "a", ("34",))
    tb.close()
    tb.entry(1, 3, 0, 0, shorten=16 * tb.z, punct=True)
    tb.entry(1, 4, 0, 0)
    commit_both(tb)
    stat_begin(tb)
    encoder = tb.ports
    for entry in (3, 4):
        for offset in SNAP_CODED_OFFSETS:
            tb.enc_hold()
            tb.cmd(f"GATE {encoder} {tb.enc_count} {int(entry == 4)}")
            tb.enc_frame(entry)
            tb.enc_release()
            tb.cmd(f"APBIN {encoder} {offset} {STAT_SNAP:x} 1 0 20000")
            tb.enc_wait_sent()
            tb.cw_wait()
            tb.cmd("STATALL")
    tb.write(STAT_SNAP, 1)
    tb.cmd("STATALL")
    tb.read(stat_addr(1, 3, stats.FRAMES), 0)
    tb.cmd(f"STATDONE {2 * len(SNAP_CODED_OFFSETS) + 1}")
    finish(tb)


def t_abort_after_last(tb):
    """ING_ABORT after a TLAST, while the frame is decoded or coded, does nothing."""
    codec_setup(tb)
    disable_governor(tb)
    for p in range(tb.ports):
        stream = tb.port_stream(p)
        for entry in (0, 7, 12):
            tb.hold(p)
            tb.frame(p, entry, "awgn", 3.0)
            tb.release(p)
            tb.wait_sent(p)
            tb.write(ING_ABORT, 1 << stream)
            tb.wait_out(stream)
            tb.write(ING_ABORT, 1 << stream)
        tb.read(LEN_ERR[stream], 0)
    if tb.build == "trx":
        tb.cmd("CWBP 5")
        for entry in (0, 7, 12, 15):
            tb.enc_hold()
            tb.enc_frame(entry)
            tb.enc_release()
            tb.enc_wait_sent()
            tb.write(ING_ABORT, 2)
            tb.write(ING_ABORT, 3)
            tb.cw_wait()
        tb.cmd("CWBP 100")
        tb.read(LEN_ERR[1], 0)
    tb.read(IRQ_STATUS, 0, 0xF)
    finish(tb)


# CODE TABLE

def t_code_table_full(tb):
    """All sixteen codes of both banks loaded, read back and used by every entry of every stream."""
    disable_governor(tb)
    rates = ("34", "45", "78", "910")
    loaded = [[None] * 8 for _ in range(2)]
    for bank in range(2):
        tb.open(bank)
        for n in range(8):
            family = "ab"[(n + bank) % 2]
            code = codes.load_code(family, rates[(n + 3 * bank) % 4], tb.z)
            code = code.with_offset((n + bank) % 4)
            tb.load(bank, n, code, order=n != 5, shuffle=n % 2 == 1, absent=n == 2)
            loaded[bank][n] = tb.banks[bank][n]
        tb.note(f"bank {bank} read back after every code is written")
        for n in range(8):
            code = loaded[bank][n]
            tb.read(code_addr(n), code.rows | code.offset << 4 | 1 << 31)
            lo = sum(code.order[i] << 4 * i for i in range(min(8, code.rows)))
            hi = sum(code.order[8 + i] << 4 * i for i in range(code.rows - 8))
            tb.read(code_addr(n, 4), lo)
            tb.read(code_addr(n, 8), hi)
            for r in range(code.rows):
                for c in (0, int(tb.rng.integers(1, 39)), 39):
                    h = int(code.shifts[r, c])
                    tb.read(ct_addr(n, r, c), h if h >= 0 else NO_BLOCK)
        tb.close()
    tb.read(COMMIT_STS, 0, 0x3333)
    for s in range(2):
        for e in range(16):
            bank, n = e // 8, e % 8
            shorten = 8 * int(tb.rng.integers(0, 2 * tb.z + 1)) if e % 3 else 0
            tb.entry(s, e, bank, n, shorten=shorten, punct=e % 4 == 1,
                     max_iter=int(tb.rng.integers(2, 9)))
    commit_both(tb)
    tb.read(COMMIT_STS, 3 << 8, 0x3333)
    for s in range(2):
        for e in range(16):
            tb.read(MCS_ACTIVE + 64 * s + 4 * e, tb.active[s][e])
    tb.set_ctrl(True)
    for p in range(tb.ports):
        tb.hold(p)
        for e in range(16):
            for _ in range(2):
                tb.frame(p, e, "awgn", float(tb.rng.uniform(2.0, 5.0)))
        tb.release(p)
    if tb.build == "trx":
        tb.cmd("CWBP 70")
        tb.enc_hold()
        for e in range(16):
            tb.enc_frame(e)
            tb.enc_frame(e, info=None, gap=3)
        tb.enc_release()
    drain(tb, 60000)
    tb.write(CT_WSEL, 0, err=1)
    tb.write(CT_WSEL, 1, err=1)
    tb.write(STAT_SNAP, 1)
    model_statistics(tb)
    tb.cmd("STATALL 1")
    finish(tb, 60000)


def t_stat_win_burst(tb):
    """WIN_CFG and STAT_SNAP writes swept through a burst of one-beat deliveries."""
    tb.open(0)
    load_rates(tb, 0, "a", ("34",))
    tb.close()
    for s in range(2):
        tb.entry(s, 0, 0, 0, shorten=16 * tb.z, max_iter=int(tb.rng.integers(3, 9)))
    commit_both(tb)
    disable_governor(tb)
    tb.set_ctrl(True)
    stat_begin(tb)
    for delay in range(10):
        log2n = delay % 3
        tb.write(WIN_CFG, log2n | (2 - log2n) << 8)
        tb.cmd("HOLD 1")
        for p in range(tb.ports):
            tb.hold(p)
            for _ in range(7):
                tb.frame(p, 0, "awgn", float(tb.rng.uniform(1.5, 4.0)))
            tb.release(p)
            tb.wait_sent(p)
        tb.idle(400)
        tb.cmd("HOLD 0")
        if delay // 2:
            tb.idle(delay // 2)
        if delay % 2:
            tb.write(STAT_SNAP, 1)
        tb.write(WIN_CFG, (log2n + 1) | (3 - log2n) << 8)
        for s in streams(tb):
            tb.read(WIN_MEAN[s], 0, 0)
        for s in streams(tb):
            tb.wait_out(s)
        tb.idle(WIN_MEAN_LATENCY + 2)
        for s in streams(tb):
            tb.read(WIN_MEAN[s], 0, 0)
        if delay % 2:
            tb.cmd("STATALL")
        tb.write(STAT_SNAP, 1)
        tb.cmd("STATALL")
        tb.write(STAT_SNAP, 1)
        tb.cmd("STATALL")
    tb.cmd("WINSUM")
    tb.cmd("STATDONE 20")
    tb.end()


def t_ct_row_count(tb):
    """The 32-block limit of a row across rewrites and removals, and ROWS clearing the rows."""
    z = tb.z
    tb.open(1)
    tb.write(code_addr(0), 4)
    shift = {}

    def put(c, h, err=0, r=0):
        tb.write(ct_addr(0, r, c), h, err=err)
        if not err:
            shift[(r, c)] = h

    tb.note("row 0 filled to 32 blocks")
    for c in range(32):
        put(c, c % z)
    put(32, 1, err=1)
    put(5, (shift[(0, 5)] + 3) % z)
    put(33, 1, err=1)
    put(36, 2, err=1)
    tb.note("a removal frees a place, a second removal of the same block changes nothing")
    put(5, NO_BLOCK)
    put(5, NO_BLOCK)
    put(33, 7)
    put(34, 1, err=1)
    put(40, NO_BLOCK, err=1)
    put(5, 0, err=1)
    put(33, NO_BLOCK)
    put(36, 4)
    put(37, 4, err=1)
    tb.note("shift range and the staircase")
    for c in range(33):
        tb.write(ct_addr(0, 1, c), z, err=1)
        tb.write(ct_addr(0, 1, c), 0x7E, err=1)
    put(36, 0, r=1)
    put(37, z - 1, r=1)
    put(36, 0, err=1, r=2)
    put(37, 0, r=2)
    put(38, 0, r=2)
    put(39, 0, err=1, r=2)
    put(38, 0, r=3)
    put(39, 0, r=3)
    put(38, 0, err=1, r=1)
    for (r, c), h in sorted(shift.items()):
        tb.read(ct_addr(0, r, c), h)
    tb.read(ct_addr(0, 0, 34), NO_BLOCK)
    tb.read(ct_addr(0, 0, 35), NO_BLOCK)

    tb.note("a ROWS write clears every block of its rows")
    tb.write(code_addr(0, 4), 0x0123)
    tb.read(code_addr(0, 4), 0x0123)
    tb.write(code_addr(0), 10 | 1 << 4)
    tb.read(code_addr(0), 10 | 1 << 4 | 1 << 31)
    tb.read(code_addr(0, 4), 0x76543210)
    tb.read(code_addr(0, 8), 0x98)
    for (r, c) in sorted(shift):
        tb.read(ct_addr(0, r, c), NO_BLOCK)
    for r in (4, 9):
        tb.read(ct_addr(0, r, 0), NO_BLOCK)
    for c in list(range(30)) + [38, 39]:
        put(c, (c + 1) % z, r=9)
    put(30, 0, err=1, r=9)
    put(37, 0, err=1, r=9)
    tb.write(code_addr(0), 4)
    tb.read(ct_addr(0, 9, 0), 0, 0xFFFFFFFF, err=1)
    tb.read(ct_addr(0, 0, 0), NO_BLOCK)
    tb.write(code_addr(0), 10)
    tb.read(ct_addr(0, 9, 0), NO_BLOCK)
    tb.close()
    tb.end()


def t_enc_w3(tb):
    """The encoder on a code with 32-block rows and on a sparse code."""
    tb.open(0)
    tb.load(0, 0, codes.load_code("w3", "910", tb.z))
    tb.load(0, 1, codes.load_code("sparse", "34", tb.z))
    tb.close()
    for n in range(2):
        for i, (shorten, punct) in enumerate(((0, False), (0, True), (8 * tb.z, True),
                                              (16 * tb.z, False), (16 * tb.z, True))):
            tb.entry(1, 5 * n + i, 0, n, shorten=shorten, punct=punct)
    commit_both(tb)
    tb.enc_hold()
    for rnd in range(3):
        for e in range(10):
            tb.enc_frame(e, gap=rnd)
    tb.enc_release()
    tb.cmd("CWPAT 3 5")
    tb.enc_wait_sent(60000)
    tb.cw_wait(60000)
    tb.cmd("CWPAT 0 0")
    tb.write(STAT_SNAP, 1)
    model_statistics(tb)
    finish(tb)


def t_ct_random(tb, count=1500):
    """Random code-table writes and reads back to back over eight codes, legal and not."""
    z = tb.z
    rng = tb.rng
    rows = [0] * 8
    table = {}

    def staircase_ok(m, r, c):
        j = c - (40 - m)
        if j < 0:
            return True
        if j == m - 1:
            return r == m - 1
        return r in (j, j + 1)

    tb.open(1)
    for _ in range(count):
        n = int(rng.integers(0, 8))
        kind = rng.random()
        if kind < 0.04 or rows[n] == 0:
            m = int(rng.integers(3, 12))
            ok = 4 <= m <= 10
            tb.write(code_addr(n), m | int(rng.integers(0, 4)) << 4, err=int(not ok))
            if ok:
                rows[n] = m
                for key in [key for key in table if key[0] == n]:
                    del table[key]
            continue
        m = rows[n]
        r = int(rng.integers(0, m + 1)) if rng.random() < 0.1 else int(rng.integers(0, m))
        c = int(rng.integers(0, 42)) if rng.random() < 0.1 else int(rng.integers(0, 40))
        if c >= 40 - m and rng.random() < 0.5:
            r = min(m - 1, max(0, c - (40 - m) + int(rng.integers(0, 2))))
        if kind < 0.6:
            h = NO_BLOCK if rng.random() < 0.2 else \
                int(rng.integers(0, z + 2)) if rng.random() < 0.9 else 0x7E
            ok = r < m and c < 40 and (h < z or h == NO_BLOCK)
            if ok and h != NO_BLOCK and (n, r, c) not in table:
                ok = staircase_ok(m, r, c) and \
                    sum(1 for key in table if key[:2] == (n, r)) < 32
            tb.write(ct_addr(n, r, c), h, err=int(not ok))
            if ok:
                if h == NO_BLOCK:
                    table.pop((n, r, c), None)
                else:
                    table[(n, r, c)] = h
        else:
            ok = r < m and c < 40
            tb.read(ct_addr(n, r, c), table.get((n, r, c), NO_BLOCK) if ok else 0,
                    err=int(not ok))
    for (n, r, c), h in sorted(table.items())[:200]:
        tb.read(ct_addr(n, r, c), h)
    tb.close()
    tb.end()


def t_stat_enc_stall(tb):
    """Encoder input stalls behind a held coded output, bad headers included."""
    codec_setup(tb)
    disable_governor(tb)
    for e in (13, 14, 15):
        tb.invalidate(1, e)
    commit_both(tb)
    tb.write(STAT_SNAP, 1)
    tb.cmd("STATALL")
    # The encoder takes many frames before its input stalls behind a held output
    drops = 0
    for rnd in range(3):
        tb.cmd("CWHOLD 1")
        tb.enc_hold()
        for _ in range(48):
            kind = tb.rng.random()
            if kind < 0.15:
                tb.enc_frame(int(tb.rng.integers(0, 16)), stream=0)
                drops += 1
            elif kind < 0.25:
                tb.enc_frame(int(tb.rng.integers(13, 16)))
                drops += 1
            else:
                tb.enc_frame(int(tb.rng.integers(0, 13)), gap=int(tb.rng.integers(0, 3)) * rnd)
        tb.enc_release()
        tb.idle(600 + 100 * rnd)
        tb.cmd("CWHOLD 0")
        tb.enc_wait_sent()
        tb.cw_wait()
        tb.write(STAT_SNAP, 1)
        tb.cmd("STATALL")
        tb.cmd(f"STATMIN 100 {stats.BACKPRESSURE}")
    tb.read(HDR_DROP[1], drops)
    tb.read(HDR_DROP[0], 0)
    tb.cmd("STATDONE 4")
    finish(tb)


def t_bank_active(tb):
    """Bank activity from the active and pending shadow maps, and references, against CT_WSEL."""
    codec_setup(tb)
    disable_governor(tb)
    tb.open(1)
    tb.load(1, 0, codes.load_code("b", "78", tb.z))
    tb.close()
    tb.read(COMMIT_STS, 1 << 8, 0x3333)

    tb.note("a shadow entry alone leaves bank 1 inactive")
    tb.entry(0, 3, 1, 0, shorten=8, max_iter=4)
    tb.read(COMMIT_STS, 1 << 8, 0x3333)
    tb.open(1)
    tb.read(COMMIT_STS, 1 << 5 | 1 << 8, 0x3333)
    tb.close()

    tb.note("a pending commit makes bank 1 active, the frame in progress holds bank 0")
    tb.hold(0)
    tb.frame(0, 0, "awgn", 4.0, pause=(2, 400))
    tb.release(0)
    tb.idle(60)
    tb.read(COMMIT_STS, 1 << 8 | 1 << 12, 0x3333)
    tb.write(COMMIT, 1)
    tb.active[0] = list(tb.shadow[0])
    tb.read(COMMIT_STS, 1 | 3 << 8 | 1 << 12, 0x3333)
    tb.write(CT_WSEL, 1, err=1)
    tb.write(CT_WSEL, 0, err=1)
    tb.read(CT_WSEL, 2)
    tb.wait_sent(0)
    tb.poll(COMMIT_STS, 0, 1)
    tb.frame(0, 3, "awgn", 4.0)
    tb.wait_sent(0)

    tb.note("bank 0 left by every entry stays referenced until its frames are through")
    for s in range(2):
        for e in range(16):
            if e == 3:
                tb.entry(s, e, 1, 0)
            else:
                tb.invalidate(s, e)
    commit_both(tb)
    tb.read(COMMIT_STS, 2 << 8, 0x0300)
    drain(tb)
    tb.idle(20)
    tb.read(COMMIT_STS, 2 << 8, 0x3333)
    tb.open(0)
    tb.write(code_addr(0), 4)
    tb.close()
    tb.write(CT_WSEL, 1, err=1)
    finish(tb)


def t_abort_both(tb):
    """One ING_ABORT write closes the frames of both streams, and lands both pending commits."""
    codec_setup(tb)
    disable_governor(tb)
    total = [0, 0]
    for rnd in range(4):
        tb.note(f"round {rnd}")
        tb.write(IRQ_STATUS, 0xFF)
        entry = int(tb.rng.integers(0, 4))
        for p in range(tb.ports):
            tb.hold(p)
            tb.frame(p, entry, "awgn", 4.0, error="abort")
            tb.release(p)
        if tb.build == "trx":
            tb.enc_hold()
            tb.enc_frame(entry, error="abort")
            tb.enc_release()
        for p in range(tb.ports):
            tb.wait_sent(p)
        tb.enc_wait_sent()
        tb.idle(10)
        tb.read(IRQ_STATUS, 0, 0xC)
        if rnd % 2:
            for s in range(2):
                tb.entry(s, 4, 0, int(tb.rng.integers(0, 4)), max_iter=int(tb.rng.integers(1, 9)))
            tb.write(COMMIT, 3)
            tb.idle(10)
            tb.read(COMMIT_STS, 3, 3)
            for s in range(2):
                tb.active[s] = list(tb.shadow[s])
        tb.write(ING_ABORT, 3)
        tb.read(COMMIT_STS, 0, 3)
        for s in range(2):
            total[s] += 1
        for p in range(tb.ports):
            tb.frame(p, 4, "awgn", 4.0)
        if tb.build == "trx":
            tb.enc_frame(4)
        drain(tb)
        tb.read(IRQ_STATUS, 0xC | (0x30 if rnd % 2 else 0), 0x3C)
        for s in range(2):
            tb.read(LEN_ERR[s], total[s])
    tb.write(STAT_SNAP, 1)
    model_statistics(tb)
    finish(tb)


def t_ct_load_busy(tb):
    """Bank 1 is loaded while the encoder and decoder run on bank 0, then used by both."""
    codec_setup(tb)
    disable_governor(tb)
    for rnd in range(2):
        bank = rnd % 2
        other = 1 - bank
        tb.note(f"bank {other} loaded under traffic on bank {bank}")
        tb.backpressure(10, 0, 0)
        if tb.build == "trx":
            tb.cmd("CWBP 20")
        for p in range(tb.ports):
            tb.hold(p)
            for _ in range(100):
                tb.frame(p, int(tb.rng.integers(0, 16)), "awgn", float(tb.rng.uniform(2.0, 5.0)))
            tb.release(p)
        if tb.build == "trx":
            tb.enc_hold()
            for _ in range(120):
                tb.enc_frame(int(tb.rng.integers(0, 16)))
            tb.enc_release()
        tb.idle(30)
        tb.open(other)
        family = "ab"[other]
        loaded = []
        for n, rate in enumerate(("910", "78", "45", "34")):
            code = codes.load_code(family, rate, tb.z).with_offset((n + rnd) % 4)
            tb.load(other, n, code, shuffle=True)
            loaded.append(code)
        for n, code in enumerate(loaded):
            tb.read(code_addr(n), code.rows | code.offset << 4 | 1 << 31)
            for r in range(code.rows):
                c = int(tb.rng.integers(0, 40))
                h = int(code.shifts[r, c])
                tb.read(ct_addr(n, r, c), h if h >= 0 else NO_BLOCK)
        tb.close()
        tb.cmd(f"PRINT ct_load_end_lbuf {LBUF_OCC:x}")
        drain(tb, 60000)
        tb.backpressure(100, 0, 0)
        if tb.build == "trx":
            tb.cmd("CWBP 100")
        for s in range(2):
            for e in range(16):
                tb.entry(s, e, other, e % 4, shorten=8 * int(tb.rng.integers(0, 2 * tb.z + 1)),
                         punct=bool(e & 4), max_iter=int(tb.rng.integers(2, 9)))
        commit_both(tb)
    for p in range(tb.ports):
        tb.hold(p)
        for _ in range(24):
            tb.frame(p, int(tb.rng.integers(0, 16)), "awgn", float(tb.rng.uniform(2.0, 5.0)))
        tb.release(p)
    if tb.build == "trx":
        tb.enc_hold()
        for _ in range(32):
            tb.enc_frame(int(tb.rng.integers(0, 16)))
        tb.enc_release()
    drain(tb, 60000)
    tb.write(STAT_SNAP, 1)
    model_statistics(tb)
    finish(tb, 60000)


def t_commit_close(tb):
    """A commit closes the open bank only when a valid entry of its map names it."""
    codec_setup(tb)
    tb.open(1)
    tb.load(1, 2, codes.load_code("a", "45", tb.z))
    tb.write(MCS_SHADOW + 4 * 7, mcs_word(1, 2, valid=False))
    tb.write(MCS_SHADOW + 64 + 4 * 8, mcs_word(1, 2, valid=False))
    tb.write(COMMIT, 3)
    tb.poll(COMMIT_STS, 0, 3)
    tb.read(CT_WSEL, 1)
    tb.read(COMMIT_STS, 1 << 5 | 1 << 8, 0x3333)
    tb.read(MCS_ACTIVE + 4 * 7, mcs_word(1, 2, valid=False))
    tb.write(code_addr(2), 5)
    tb.write(code_addr(2), 4)
    tb.load(1, 2, codes.load_code("a", "910", tb.z))
    for s in range(2):
        tb.shadow[s][7 + s] = mcs_word(1, 2, valid=False)
        tb.active[s][7 + s] = mcs_word(1, 2, valid=False)

    tb.note("a valid entry of stream 1 closes the bank for both")
    tb.entry(1, 9, 1, 2, max_iter=3)
    tb.commit(1)
    tb.read(CT_WSEL, 2)
    tb.read(COMMIT_STS, 3 << 8, 0x3333)
    tb.write(code_addr(2), 4, err=1)
    tb.write(CT_WSEL, 1, err=1)
    if tb.build == "trx":
        tb.enc_hold()
        for _ in range(3):
            tb.enc_frame(9)
        tb.enc_release()
    else:
        tb.hold(1)
        for _ in range(3):
            tb.frame(1, 9, "awgn", 4.0)
        tb.release(1)
    finish(tb)


# INTERRUPT

def t_irq_commit_meet(tb):
    """A commit landing at a held TLAST against the W1C write of its cause."""
    codec_setup(tb)
    disable_governor(tb)
    inputs = list(range(tb.ports)) + ([1] if tb.build == "trx" else [])
    for index, port in enumerate(inputs):
        encoder = tb.build == "trx" and index == 1
        stream = 1 if encoder else tb.port_stream(port)
        bit = 1 << 4 + stream
        for offset in (-2, -1, 0, 1, 2):
            tb.note(f"stream {stream}: W1C {offset} cycles from the TLAST that lands the commit")
            tb.write(IRQ_STATUS, 0xFF)
            tb.write(IRQ_ENABLE, bit)
            if encoder:
                tb.enc_hold()
                tb.cmd(f"GATE {port} {tb.enc_count} 1")
                tb.enc_frame(0)
                tb.enc_release()
            else:
                tb.hold(port)
                tb.cmd(f"GATE {port} {tb.frame_count[port]} 1")
                tb.frame(port, 0, "awgn", 4.0)
                tb.release(port)
            tb.idle(30)
            tb.write(COMMIT, 1 << stream)
            tb.read(COMMIT_STS, 1 << stream, 1 << stream)
            if offset == 0:
                tb.read(COMMIT, 1 << stream, 3)
                tb.write(MCS_SHADOW + 64 * stream + 4 * 9, tb.shadow[stream][9], err=1)
                tb.write(MCS_SHADOW + 64 * stream, 0, err=1)
                tb.write(MCS_SHADOW + 64 * (1 - stream) + 4 * 9, tb.shadow[1 - stream][9])
                tb.write(CT_WSEL, 0, err=1)
                tb.write(CT_WSEL, 1)
                tb.read(CT_WSEL, 1)
                tb.write(CT_WSEL, 2)
                tb.read(MCS_SHADOW + 64 * stream, tb.shadow[stream][0])
            tb.cmd(f"APBIN {port} {offset} {IRQ_STATUS:x} {bit:x} 0 20000")
            tb.idle(4)
            tb.read(COMMIT_STS, 0, 1 << stream)
            tb.read(IRQ_STATUS, bit if offset <= 0 else 0, bit)
            tb.cmd(f"IRQ {int(offset <= 0)}")
            if encoder:
                tb.enc_wait_sent()
            else:
                tb.wait_sent(port)
    tb.write(IRQ_ENABLE, 0)
    finish(tb)


TESTS = {
    "apb_strobe": t_apb_strobe,
    "apb_address": t_apb_address,
    "apb_random": t_apb_random,
    "apb_reserved": t_apb_reserved,
    "rate_edges": t_rate_edges,
    "stat_window_cfg": t_stat_window_cfg,
    "irq_commit_meet": t_irq_commit_meet,
    "stat_snap_coded": t_stat_snap_coded,
    "abort_after_last": t_abort_after_last,
    "code_table_full": t_code_table_full,
    "stat_win_burst": t_stat_win_burst,
    "ct_row_count": t_ct_row_count,
    "enc_w3": t_enc_w3,
    "ct_random": t_ct_random,
    "ct_random_long": lambda tb: t_ct_random(tb, 8000),
    "apb_random_long": lambda tb: t_apb_random(tb, 8000),
    "stat_enc_stall": t_stat_enc_stall,
    "bank_active": t_bank_active,
    "abort_both": t_abort_both,
    "ct_load_busy": t_ct_load_busy,
    "commit_close": t_commit_close,
}
