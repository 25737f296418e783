from gen_top import (COMMIT_STS, CORE_PARK, CORE_STS, CT_WSEL, DISP_WEIGHT, HDR_DROP, ID,
                     ING_ABORT, IRQ_STATUS, LBUF_OCC, LEN_ERR, MCS_ACTIVE, MCS_SHADOW, ROB_OCC,
                     RSV_CORE, RSV_LBUF, RSV_ROB, STAT_SNAP, codes, mcs_word, stats)
from tests_codec import LENGTH_ERRORS, error_counters, model_counts, stat_begin
from top_tests import all_cores, commit_all, governor_off, id_value, load_rates, standard_setup

RATES = ("34", "45", "78", "910")


# SETUP

def skew_setup(tb, et=True):
    """Bank 0 holds family a at every rate (codes 0 to 3).

    The same entry names a long frame on stream 0 and a short one on stream 1,
    so a frame checked against the other stream's map fails at once.
    """
    z = tb.z
    governor_off(tb)
    tb.open(0)
    load_rates(tb, 0, "a")
    tb.close()
    tb.entry(0, 0, 0, 3)
    tb.entry(0, 1, 0, 2, punct=True)
    tb.entry(0, 2, 0, 0, max_iter=3)
    tb.entry(0, 3, 0, 1, shorten=8 * int(tb.rng.integers(1, z)))
    tb.entry(1, 0, 0, 0, shorten=16 * z, punct=True)
    tb.entry(1, 1, 0, 1, shorten=16 * z, punct=True)
    tb.entry(1, 2, 0, 3, shorten=16 * z, max_iter=2)
    tb.entry(1, 3, 0, 2, shorten=8 * int(tb.rng.integers(z, 2 * z + 1)), punct=True)
    commit_all(tb)
    tb.set_ctrl(et)


def cap_setup(tb):
    """Rate 3/4 for both streams: entry 0 full length, entry 1 shortened by 16Z and punctured."""
    governor_off(tb)
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", "34", tb.z))
    tb.close()
    for s in range(2):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 0, shorten=16 * tb.z, punct=True)
    commit_all(tb)
    tb.set_ctrl(True)


def clear_irq(tb):
    tb.write(IRQ_STATUS, 0xFF)


def ebn0(tb, low, high):
    return float(tb.rng.uniform(low, high))


# RATE AND LENGTH SKEW

def t_rx2_skew(tb, flood=60, sparse=12):
    """One port floods while the other sends now and then, with very different frame lengths.

    Stream 0 carries full-length frames at rates 9/10 to 3/4 and stream 1
    frames shortened by up to 16Z. Each round swaps which port floods, and
    the last floods both with the short stream at low Eb/N0, so its frames
    finish well after younger frames of the other stream.
    """
    skew_setup(tb)
    tb.backpressure(70, 0, 0)
    for flooded in (0, 1):
        other = 1 - flooded
        tb.note(f"port {flooded} back to back, port {other} sparse")
        tb.hold(flooded)
        for _ in range(flood):
            tb.frame(flooded, int(tb.rng.integers(0, 4)), "awgn", ebn0(tb, 3.0, 5.0))
        tb.release(flooded)
        tb.hold(other)
        for _ in range(sparse):
            kind = "random" if tb.rng.random() < 0.3 else "awgn"
            tb.frame(other, int(tb.rng.integers(0, 4)), kind, ebn0(tb, 1.5, 3.0),
                     gap=int(tb.rng.integers(20, 200)))
        tb.release(other)
        for p in range(2):
            tb.wait_sent(p)

    tb.note("both back to back, stream 1 at low Eb/N0")
    tb.backpressure(90, 200, 30)
    for p in range(2):
        tb.hold(p)
        for _ in range(flood):
            tb.frame(p, int(tb.rng.integers(0, 4)), "awgn",
                     ebn0(tb, 4.0, 6.0) if p == 0 else ebn0(tb, 1.0, 2.5))
    tb.release_all(range(2))
    tb.end(100000)
    for s in range(2):
        tb.cmd(f"LAT {s} 1000000")
    tb.cmd(f"PEAK rob_peak {ROB_OCC:x} 16 8 72")


# HEAD OF LINE

def t_rx2_hol(tb, rounds=4, blocked_frames=48, free_frames=80, window=600):
    """The oldest frame of one stream runs to the cap again and again while the other flows.

    One frame in four on the blocked port is of random LLRs at rate 3/4, so
    its stream's younger frames wait in the ROB behind it for about 4M x 8
    cycles. The free port sends clean frames back to back. Its frames need
    only the reserves that the blocked stream cannot take, so it must keep
    taking and delivering frames through the window, and the egress must
    never wait on the blocked stream's head.
    """
    cap_setup(tb)
    tb.backpressure(100, 0, 0)
    for r in range(rounds):
        blocked = r % 2
        free = 1 - blocked
        tb.note(f"stream {blocked} blocked at its head, stream {free} flowing")
        tb.hold_all(range(2))
        for i in range(blocked_frames):
            if i % 4 == 0:
                tb.frame(blocked, int(tb.rng.integers(0, 2)), "random")
            else:
                tb.frame(blocked, int(tb.rng.integers(0, 2)), "awgn", ebn0(tb, 4.5, 6.0))
        for _ in range(free_frames):
            tb.frame(free, int(tb.rng.integers(0, 2)), "awgn", ebn0(tb, 4.5, 6.0))
        tb.release_all(range(2))
        tb.idle(150)
        tb.cmd("GMARK")
        tb.cmd(f"MARK {free}")
        tb.idle(window)
        tb.cmd(f"STALLS {free} {window // 2}")
        tb.cmd(f"OUTSINCE {free} {window // 20} 100000")
        tb.cmd(f"INSINCE {free} {window // 20}")
        for p in range(2):
            tb.wait_sent(p, 100000)
        for s in range(2):
            tb.wait_out(s, 100000)
        tb.cmd(f"PRINT rob_occ_round{r} {ROB_OCC:x}")
    tb.end(100000)
    for s in range(2):
        tb.cmd(f"LAT {s} 1000000")


# EGRESS HELD FOR ONE STREAM

def t_rx2_egress_hold(tb, rounds=3):
    """The egress is held while one stream takes 60 ROB entries, then the other stream starts.

    The second stream takes the last 12 entries and its further frames wait
    in the buffer. Once the egress runs again, frames of both streams are
    ready, so delivery must alternate for 24 frames, and each stream stays
    in order.
    """
    cap_setup(tb)
    for r in range(rounds):
        first = r % 2
        second = 1 - first
        count = 8 + 6 * r
        tb.note(f"egress held, 60 frames of stream {first}, then {count} of stream {second}")
        tb.cmd("HOLD 1")
        tb.hold(first)
        for _ in range(60):
            tb.frame(first, int(tb.rng.integers(0, 2)), "awgn", ebn0(tb, 4.0, 6.0))
        tb.release(first)
        tb.wait_sent(first)
        tb.idle(800)
        tb.read(ROB_OCC, 60, 0xFF)
        tb.hold(second)
        for _ in range(count):
            tb.frame(second, int(tb.rng.integers(0, 2)), "awgn", ebn0(tb, 4.0, 6.0))
        tb.release(second)
        tb.wait_sent(second)
        tb.idle(800)
        tb.read(ROB_OCC, 60 + min(count, 12), 0xFF)
        tb.cmd("ORDER_MARK")
        tb.backpressure(70, 0, 0)
        tb.cmd("HOLD 0")
        tb.wait_out(second, 100000)
        tb.cmd(f"ALT {2 * min(count, 12)}")
        tb.wait_sent(first, 100000)
        tb.wait_out(first, 100000)
        tb.backpressure(100, 0, 0)
    tb.end(100000)


def t_rx2_alt_one_beat(tb, rounds=3):
    """Two one-beat frames of each stream wait at a held egress, so delivery must alternate.

    In each round the first stream's frames are decoded 400 cycles before the
    second stream's, and the egress is released 400 cycles after that, so
    both streams have a frame ready at every boundary until one runs out.
    The rounds change the stream that comes first and the frames delivered
    before, which move the frames to other cores and ROB entries.
    """
    cap_setup(tb)
    for r in range(rounds):
        first = r % 2
        before = r // 2 % 4
        tb.note(f"round {r}: stream {first} first, {before} frames of stream {1 - first} before")
        if before:
            tb.hold(1 - first)
            for _ in range(before):
                tb.frame(1 - first, 1, "awgn", 5.0)
            tb.release(1 - first)
            tb.wait_out(1 - first)
        tb.cmd("HOLD 1")
        for p in (first, 1 - first):
            tb.hold(p)
            for _ in range(2):
                tb.frame(p, 1, "awgn", 5.0)
            tb.release(p)
            tb.wait_sent(p)
            tb.idle(400)
        tb.cmd("ORDER_MARK")
        tb.cmd("HOLD 0")
        for s in range(2):
            tb.wait_out(s)
        tb.cmd("ALT 4")
    tb.end()


# BUFFER RESERVES

def t_rx2_rsv_fill(tb):
    """Buffer slots split by the reserves while every core is parked.

    Each case gives RSV_LBUF of both streams, the state of each port (flood,
    idle, or one frame paused in mid-frame) and the LBUF_OCC split the rules
    allow once every flooding port waits. A paused frame holds its slot, and
    its port keeps its reserve for the next frame. An idle port leaves its
    reserve to the other stream.
    """
    cap_setup(tb)
    tb.backpressure(100, 0, 0)
    cases = [((8, 8), ("flood", "flood"), (8, 8)),
             ((4, 4), ("flood", "idle"), (16, 0)),
             ((4, 4), ("flood", "paused"), (12, 1)),
             ((2, 6), ("paused", "flood"), (1, 14)),
             ((0, 0), ("flood", "paused"), (15, 1)),
             ((8, 3), ("paused", "flood"), (1, 8))]
    for (r0, r1), kinds, (u0, u1) in cases:
        tb.note(f"reserves {r0} and {r1}, ports {kinds[0]} and {kinds[1]}")
        tb.write(RSV_LBUF, r0 | r1 << 8)
        tb.write(CORE_PARK, all_cores(tb))
        tb.poll(CORE_STS, all_cores(tb), 0xFF, 2000)
        for p in range(2):
            if kinds[p] == "paused":
                tb.hold(p)
                tb.frame(p, 0, "awgn", 5.0, pause=(2, 1500))
                tb.release(p)
        tb.idle(30)
        for p in range(2):
            if kinds[p] == "flood":
                tb.hold(p)
                for _ in range(20):
                    tb.frame(p, int(tb.rng.integers(0, 2)), "awgn", 5.0)
                tb.release(p)
        for p in range(2):
            if kinds[p] == "flood":
                tb.cmd(f"WAIT_STALL {p} 2000")
        tb.idle(100)
        tb.read(LBUF_OCC, u0 | u1 << 8, 0x1F1F)
        tb.write(CORE_PARK, 0)
        for p in range(2):
            tb.wait_sent(p, 20000)
        for s in range(2):
            tb.wait_out(s, 20000)
    tb.end()


# WEIGHTED ROUND ROBIN WITH UNEQUAL FRAMES

def t_rx2_wrr_skew(tb, settings=((4, 1, 720, 150), (1, 2, 280, 600)), settle=600, window=3000):
    """Weighted round robin with short frames on stream 0 and full-length frames on stream 1.

    Both streams run random LLRs at rate 3/4 to the cap with half the cores
    parked, so the cores are the bottleneck at about one frame in 20 cycles,
    which either port alone can feed, and the buffer stays full. The core
    and ROB reserves are 0 and the buffer reserves 8, as in wrr_share, so
    the weights alone decide. Each setting gives W_0, W_1 and the shares in
    per mille that streams 0 and 1 must reach over the window.

    Frames at the cap stop in bursts, and a burst of turns drains the
    favoured stream's eight buffer slots faster than its port refills them,
    so it is passed over. Full-length frames refill in 10 cycles and short
    ones in 6, which is why the weight of 15 goes to the short stream. With
    W_1 of 15 on the full-length stream, stream 1 got 126 of 144 frames.
    """
    cap_setup(tb)
    tb.backpressure(100, 0, 0)
    tb.write(RSV_LBUF, 8 | 8 << 8)
    tb.write(RSV_CORE, 0)
    tb.write(RSV_ROB, 0)
    tb.write(CORE_PARK, all_cores(tb) & ~((1 << (tb.cores // 2)) - 1))

    # Frames for one dispatch in 16 cycles, so no stream runs dry
    need = [0.0, 0.0]
    for w0, w1, _, _ in settings:
        for s, w in enumerate((w0, w1)):
            need[s] += (settle + window) / 16 * w / (w0 + w1)
    w0, w1 = settings[0][:2]
    tb.write(DISP_WEIGHT, w0 | w1 << 8)
    for p in range(2):
        tb.hold(p)
        for _ in range(int(1.2 * need[p]) + 24):
            tb.frame(p, 1 - p, "random")
        tb.release(p)
    for k, (w0, w1, share0, share1) in enumerate(settings):
        if k:
            tb.write(DISP_WEIGHT, w0 | w1 << 8)
        tb.idle(settle)
        tb.cmd("GMARK")
        tb.idle(window)
        tb.cmd(f"PRINT lbuf_occ_weights_{w0}_{w1} {LBUF_OCC:x}")
        tb.cmd(f"SHARE 0 {share0}")
        tb.cmd(f"SHARE 1 {share1}")
    tb.write(DISP_WEIGHT, 1 | 1 << 8)
    tb.write(CORE_PARK, 0)
    tb.end(400000)


def t_rx2_wrr_skew_long(tb):
    t_rx2_wrr_skew(tb, ((4, 1, 720, 150), (15, 1, 880, 40), (1, 3, 200, 700), (1, 2, 280, 600)),
                   settle=800, window=6000)


# COMMITS UNDER THE OTHER STREAM'S LOAD

def t_rx2_commit_load(tb, commits=16, rewrites=3):
    """One stream commits every second frame, and rewrites its idle bank, while the other floods.

    Stream 0 commits first and stream 1 floods, then the roles swap. The
    loaded stream keeps entries 0 to 3 in bank 0. Entry 0 of the committing
    stream switches between a bank 0 code and a bank 1 code, with commits
    landing at the TLAST of every second frame of back-to-back traffic. Then
    the committing stream sends groups with its port idle between them, and
    bank 1 is opened and rewritten with a new code whenever the stream has
    left it and its frames have drained.
    """
    z = tb.z
    governor_off(tb)
    tb.open(0)
    load_rates(tb, 0, "a")
    tb.close()
    tb.open(1)
    tb.load(1, 5, codes.load_code("b", "78", z))
    tb.close()
    # Unequal lengths keep the TLASTs of the two ports apart
    for s in range(2):
        for e, shorten in enumerate((0, 8 * z, 16 * z, 4 * z)):
            tb.entry(s, e, 0, e, shorten=shorten, punct=bool(e & 1))
    commit_all(tb)
    tb.set_ctrl(True)
    tb.backpressure(85, 0, 0)
    bank1 = 5

    for committer in (0, 1):
        loaded = 1 - committer
        cport, lport = committer, loaded
        maps = [(0, 3), (1, bank1)]
        tb.note(f"stream {committer} commits every second frame, stream {loaded} floods")

        tb.entry(committer, 0, *maps[0])
        tb.commit(committer)

        # Back to back on both ports, commit i lands at the TLAST of frame 2i + 1
        base = tb.frame_count[cport]
        tb.hold(lport)
        for _ in range(2 * commits + 20):
            tb.frame(lport, int(tb.rng.integers(0, 4)), "awgn", ebn0(tb, 3.0, 5.0))
        tb.hold(cport)
        for i in range(commits + 1):
            tb.active[committer][0] = mcs_word(*maps[i % 2])
            for _ in range(2):
                tb.frame(cport, 0, "awgn", ebn0(tb, 3.5, 5.0))
        tb.release(lport)
        tb.release(cport)
        for i in range(commits):
            tb.write(MCS_SHADOW + 64 * committer, mcs_word(*maps[(i + 1) % 2]))
            tb.cmd(f"COMMIT_AT {1 << committer} {base + 2 * i + 1} 20000 0")
            tb.cmd(f"WAIT_LAST {committer} {base + 2 * i + 1} 20000")
        tb.shadow[committer][0] = mcs_word(*maps[commits % 2])
        tb.active[committer][0] = tb.shadow[committer][0]
        tb.wait_sent(cport)
        if commits % 2:
            tb.entry(committer, 0, *maps[0])
            tb.commit(committer)

        # Groups with the port idle between them, bank 1 rewritten while not in use
        for k in range(rewrites):
            tb.hold(lport)
            for _ in range(40):
                tb.frame(lport, int(tb.rng.integers(0, 4)), "awgn", ebn0(tb, 3.0, 5.0))
            tb.release(lport)
            tb.poll(COMMIT_STS, 0, 1 << 9 | 1 << 13, 20000)
            tb.open(1)
            tb.read(COMMIT_STS, 1 << 5, 0x3 << 4)
            bank1 = int(tb.rng.integers(0, 8))
            family = str(tb.rng.choice(["a", "b"]))
            tb.load(1, bank1, codes.load_code(family, str(tb.rng.choice(RATES)), z))
            tb.close()
            maps = [(0, 3), (1, bank1)]
            shorten = 8 * int(tb.rng.integers(0, 2 * z + 1))
            punct = bool(tb.rng.integers(0, 2))
            tb.entry(committer, 0, 1, bank1, shorten=shorten, punct=punct)
            tb.commit(committer)
            tb.hold(cport)
            for _ in range(4):
                tb.frame(cport, 0, "awgn", ebn0(tb, 3.5, 5.0))
            tb.release(cport)
            tb.wait_sent(cport)
            tb.read(CT_WSEL, 2)
            tb.write(CT_WSEL, 1, err=1)
            tb.entry(committer, 0, *maps[0])
            tb.commit(committer)
            tb.hold(cport)
            for _ in range(2):
                tb.frame(cport, 0, "awgn", ebn0(tb, 3.5, 5.0))
            tb.release(cport)
            tb.wait_sent(cport)
        tb.wait_sent(lport, 100000)
        for s in range(2):
            tb.wait_out(s, 100000)
    tb.end(100000)
    tb.read(IRQ_STATUS, 0x30, 0x30)


def t_rx2_commit_port(tb, rounds=2):
    """A commit waits for the boundary of its own stream's port and never the other port's.

    With the stream's port paused in mid-frame and the other port ending a
    frame every few cycles, the commit must stay pending until the paused
    frame's TLAST, and the next frame uses the new map. With the stream's
    port idle and the other port paused in mid-frame, it must land at once.
    """
    small_setup(tb)
    tb.backpressure(90, 0, 0)
    for r in range(rounds):
        for own in (0, 1):
            other = 1 - own
            code = tb.lookup(own, 0)[1].code
            tb.note(f"stream {own} commits in mid-frame, port {other} floods")
            tb.hold(other)
            for _ in range(40):
                tb.frame(other, int(tb.rng.integers(0, 2)), "awgn", ebn0(tb, 3.5, 5.0))
            tb.release(other)
            tb.hold(own)
            tb.frame(own, 0, "awgn", 4.0, pause=(int(tb.rng.integers(1, 5)), 400))
            tb.release(own)
            tb.idle(100)
            tb.entry(own, 0, 0, 1 - code)
            tb.commit(own, wait=False)
            tb.idle(120)
            tb.read(COMMIT_STS, 1 << own, 0x3)
            tb.hold(own)
            tb.frame(own, 0, "awgn", 4.0)
            tb.frame(own, 1, "awgn", 4.0)
            tb.release(own)
            tb.poll(COMMIT_STS, 0, 1 << own, 400)
            for p in range(2):
                tb.wait_sent(p)

            tb.note(f"stream {own} commits with its port idle, port {other} paused in mid-frame")
            tb.hold(other)
            tb.frame(other, 0, "awgn", 4.0, pause=(int(tb.rng.integers(1, 5)), 300))
            tb.release(other)
            tb.idle(100)
            tb.entry(own, 0, 0, code)
            tb.commit(own, wait=False)
            tb.poll(COMMIT_STS, 0, 1 << own, 30)
            tb.hold(own)
            for _ in range(3):
                tb.frame(own, int(tb.rng.integers(0, 2)), "awgn", 4.0)
            tb.release(own)
            for p in range(2):
                tb.wait_sent(p)
            for s in range(2):
                tb.wait_out(s)

    tb.note("one COMMIT write for both streams, port 0 paused in mid-frame, port 1 idle")
    tb.hold(0)
    tb.frame(0, 0, "awgn", 4.0, pause=(2, 400))
    tb.release(0)
    tb.idle(100)
    for s in range(2):
        tb.entry(s, 0, 0, 1 - tb.lookup(s, 0)[1].code)
    commit_all_nowait(tb)
    tb.idle(60)
    tb.read(COMMIT_STS, 1, 0x3)
    for p in range(2):
        tb.hold(p)
        tb.frame(p, 0, "awgn", 4.0)
        tb.release(p)
    tb.poll(COMMIT_STS, 0, 0x3, 600)
    tb.end()


def t_rx2_commit_slot(tb):
    """A commit of a stream whose first beat waits for a buffer slot taken by the other stream.

    With every core parked and no buffer reserve, the other port fills the
    buffer, and the stream's first beat then waits with TREADY low. Its
    commit must stay pending, that frame keeps the old map, and the commit
    lands at its TLAST once the cores are unparked.
    """
    small_setup(tb)
    tb.backpressure(100, 0, 0)
    tb.write(RSV_LBUF, 0)
    for own in (0, 1):
        other = 1 - own
        tb.note(f"stream {own} waits for a slot held by stream {other}, then commits")
        tb.write(CORE_PARK, all_cores(tb))
        tb.poll(CORE_STS, all_cores(tb), 0xFF, 2000)
        tb.hold(other)
        for _ in range(18):
            tb.frame(other, int(tb.rng.integers(0, 2)), "awgn", 5.0)
        tb.release(other)
        tb.cmd(f"WAIT_STALL {other} 2000")
        tb.hold(own)
        tb.frame(own, 0, "awgn", 4.0)
        tb.release(own)
        tb.cmd(f"WAIT_STALL {own} 200")
        tb.entry(own, 0, 0, 1 - tb.lookup(own, 0)[1].code)
        tb.commit(own, wait=False)
        tb.idle(200)
        tb.read(COMMIT_STS, 1 << own, 0x3)
        tb.hold(own)
        tb.frame(own, 0, "awgn", 4.0)
        tb.frame(own, 1, "awgn", 4.0)
        tb.release(own)
        tb.write(CORE_PARK, 0)
        tb.poll(COMMIT_STS, 0, 0x3, 2000)
        for p in range(2):
            tb.wait_sent(p)
        for s in range(2):
            tb.wait_out(s)
    tb.end()


def commit_all_nowait(tb):
    tb.write(0x000C, 3)
    for s in range(2):
        tb.active[s] = list(tb.shadow[s])


# LENGTH ERRORS ON ONE STREAM

def t_rx2_len_one(tb, rounds=2, good_frames=40):
    """Length, TKEEP and abort errors on one port while the other sends clean frames.

    LEN_ERR, HDR_DROP and IRQ_STATUS must move for the faulty stream only,
    and the other stream's frames must be unaffected. The abort is written
    while the other port is in the middle of its flood.
    """
    standard_setup(tb)
    clear_irq(tb)
    counts = [0, 0]
    tb.backpressure(75, 0, 0)
    for bad in (0, 1):
        good = 1 - bad
        tb.note(f"length errors on port {bad} only")
        tb.hold(good)
        for _ in range(good_frames):
            tb.frame(good, int(tb.rng.integers(0, 16)), "awgn", ebn0(tb, 3.0, 5.0))
        tb.hold(bad)
        for _ in range(rounds):
            for kind in LENGTH_ERRORS:
                entry = int(tb.rng.integers(0, 4 if kind == "early" else 16))
                tb.frame(bad, entry, "awgn", ebn0(tb, 3.0, 5.0), error=kind)
                tb.frame(bad, int(tb.rng.integers(0, 16)), "awgn", ebn0(tb, 3.0, 5.0))
                counts[bad] += 1
        tb.frame(bad, int(tb.rng.integers(0, 4)), "awgn", 4.0, error="abort")
        counts[bad] += 1
        tb.release(good)
        tb.release(bad)
        tb.wait_sent(bad)
        tb.idle(int(tb.rng.integers(0, 8)))
        tb.write(ING_ABORT, 1 << bad)
        tb.hold(bad)
        tb.frame(bad, int(tb.rng.integers(0, 16)), "awgn", 4.0)
        tb.release(bad)
        for p in range(2):
            tb.wait_sent(p)
        for s in range(2):
            tb.wait_out(s, 100000)
        for s in range(2):
            tb.read(LEN_ERR[s], counts[s])
            tb.read(HDR_DROP[s], 0)
        tb.read(IRQ_STATUS, 1 << (2 + bad), 0xF)
        clear_irq(tb)
    tb.end()


def t_rx2_abort_split(tb, rounds=2):
    """ING_ABORT of one stream, or of both in one write, never touches the other port's frame.

    A frame stopped without TLAST on one port is closed by its own bit while
    the other port is paused in mid-frame, and that frame then ends
    normally. An abort bit of an idle port has no effect on the other port's
    frame. Both bits in one write close both ports' frames.
    """
    small_setup(tb)
    clear_irq(tb)
    counts = [0, 0]
    tb.backpressure(80, 0, 0)
    for r in range(rounds):
        for own in (0, 1):
            other = 1 - own
            tb.note(f"abort of stream {own}, port {other} paused in mid-frame")
            tb.hold(other)
            tb.frame(other, int(tb.rng.integers(0, 2)), "awgn", 4.0,
                     pause=(int(tb.rng.integers(1, 5)), 300))
            tb.release(other)
            tb.hold(own)
            tb.frame(own, 0, "awgn", 4.0, error="abort", cut=int(tb.rng.integers(1, 5)))
            counts[own] += 1
            tb.release(own)
            tb.wait_sent(own)
            tb.idle(int(tb.rng.integers(0, 40)))
            tb.write(ING_ABORT, 1 << own)
            tb.hold(own)
            tb.frame(own, int(tb.rng.integers(0, 2)), "awgn", 4.0)
            tb.release(own)
            for p in range(2):
                tb.wait_sent(p)
            for s in range(2):
                tb.wait_out(s)
            tb.read(LEN_ERR[own], counts[own])
            tb.read(LEN_ERR[other], counts[other])

            tb.note(f"abort bit of idle stream {own}, port {other} paused in mid-frame")
            tb.hold(other)
            tb.frame(other, int(tb.rng.integers(0, 2)), "awgn", 4.0,
                     pause=(int(tb.rng.integers(1, 5)), 200))
            tb.release(other)
            tb.idle(60)
            tb.write(ING_ABORT, 1 << own)
            tb.wait_sent(other)
            tb.wait_out(other)
            tb.read(LEN_ERR[other], counts[other])

        tb.note("both streams aborted in one write")
        for p in range(2):
            tb.hold(p)
            tb.frame(p, 0, "awgn", 4.0, error="abort", cut=int(tb.rng.integers(1, 5)))
            counts[p] += 1
            tb.release(p)
        for p in range(2):
            tb.wait_sent(p)
        tb.idle(int(tb.rng.integers(0, 20)))
        tb.write(ING_ABORT, 3)
        for p in range(2):
            tb.hold(p)
            tb.frame(p, int(tb.rng.integers(0, 2)), "awgn", 4.0)
            tb.release(p)
        for s in range(2):
            tb.wait_out(s)
        for s in range(2):
            tb.read(LEN_ERR[s], counts[s])
            tb.read(HDR_DROP[s], 0)
    tb.end()


def t_rx2_et_split(tb, rounds=2):
    """CTRL.ET_EN is sampled per frame at its header, whatever the other port is doing.

    A frame whose header was taken before a CTRL write keeps the old setting
    while it is paused in mid-frame, and the other port's next frame takes
    the new one. Frames near 3.5 dB with MAX_ITER 8 stop early with early
    termination and run eight iterations without it, so a frame with the
    wrong setting fails its status check.
    """
    small_setup(tb)
    tb.backpressure(90, 0, 0)
    for r in range(rounds):
        for own in (0, 1):
            other = 1 - own
            tb.note(f"CTRL written while port {own} is paused in mid-frame")
            tb.hold(own)
            tb.frame(own, 0, "awgn", 3.5, pause=(2, 300))
            tb.release(own)
            tb.idle(40)
            tb.set_ctrl(not tb.et)
            tb.hold(own)
            tb.frame(own, 0, "awgn", 3.5)
            tb.release(own)
            tb.hold(other)
            for _ in range(4):
                tb.frame(other, 0, "awgn", 3.5)
            tb.release(other)
            for p in range(2):
                tb.wait_sent(p)
            for s in range(2):
                tb.wait_out(s)
    tb.end()


# STATISTICS PER STREAM

def t_rx2_stat_split(tb, frames=(50, 20)):
    """The same entries on both streams name different codes, with unequal traffic and errors.

    Stream 0 is heavy and clean, stream 1 light with length errors and bad
    headers. Every counter of both streams, but BACKPRESSURE, must match the
    model, and the snapshots the bench's own counts.
    """
    stat_begin(tb)
    skew_setup(tb)
    for s in range(2):
        tb.invalidate(s, 15)
    tb.entry(0, 14, 0, 0, max_iter=1)
    commit_all(tb)
    tb.backpressure(80, 300, 60)
    snapshots = 0
    for half in range(2):
        tb.hold_all(range(2))
        for _ in range(frames[0]):
            entry = int(tb.rng.choice([0, 1, 2, 3, 14]))
            tb.frame(0, entry, "awgn", ebn0(tb, 2.0, 5.0))
        for _ in range(frames[1]):
            pick = tb.rng.random()
            if pick < 0.15:
                tb.frame(1, 15, "random")
            elif pick < 0.35:
                kind = str(tb.rng.choice(LENGTH_ERRORS))
                tb.frame(1, int(tb.rng.integers(0, 4)), "awgn", ebn0(tb, 1.5, 3.0), error=kind,
                         gap=int(tb.rng.integers(0, 30)))
            else:
                tb.frame(1, int(tb.rng.integers(0, 4)), "awgn", ebn0(tb, 1.5, 3.0),
                         gap=int(tb.rng.integers(0, 30)))
        tb.release_all(range(2))
        tb.idle(400)
        tb.write(STAT_SNAP, 1)
        tb.cmd("STATALL 1")
        snapshots += 1
        for p in range(2):
            tb.wait_sent(p)
        for s in range(2):
            tb.wait_out(s, 100000)
        tb.write(STAT_SNAP, 1)
        tb.cmd("STATALL 1")
        snapshots += 1
    tb.end()
    counters = [k for k in range(stats.COUNTERS) if k != stats.BACKPRESSURE]
    model_counts(tb, counters)
    error_counters(tb)
    tb.cmd(f"STATDONE {snapshots}")


# RESET AT AWKWARD MOMENTS

def small_setup(tb):
    governor_off(tb)
    tb.open(0)
    load_rates(tb, 0, "a", ("910", "34"))
    tb.close()
    for s in range(2):
        tb.entry(s, 0, 0, s)
        tb.entry(s, 1, 0, 1 - s, shorten=16 * tb.z, punct=True)
    commit_all(tb)
    tb.set_ctrl(True)


def after_reset(tb, frames=8):
    """Reset values that traffic moves, then a short run on both ports."""
    tb.read(ID, id_value(tb))
    for addr, value, mask in [(COMMIT_STS, 0, 0xFFFFFFFF), (CT_WSEL, 2, 0xFFFFFFFF),
                              (CORE_PARK, 0, 0xFFFFFFFF), (LEN_ERR[0], 0, 0xFFFFFFFF),
                              (LEN_ERR[1], 0, 0xFFFFFFFF), (HDR_DROP[0], 0, 0xFFFFFFFF),
                              (HDR_DROP[1], 0, 0xFFFFFFFF), (IRQ_STATUS, 0, 0xFFFFFFFF),
                              (LBUF_OCC, 0, 0x1F1F), (ROB_OCC, 0, 0xFF),
                              (MCS_ACTIVE, 0, 0xFFFFFFFF), (MCS_ACTIVE + 64, 0, 0xFFFFFFFF),
                              (MCS_SHADOW + 64, 0, 0xFFFFFFFF)]:
        tb.read(addr, value, mask)
    small_setup(tb)
    tb.backpressure(80, 0, 0)
    for p in range(2):
        tb.hold(p)
        for _ in range(frames):
            tb.frame(p, int(tb.rng.integers(0, 2)), "awgn", ebn0(tb, 3.0, 5.0))
    tb.release_all(range(2))
    for p in range(2):
        tb.wait_sent(p)
    for s in range(2):
        tb.wait_out(s, 100000)


def t_rx2_reset_odd(tb):
    """Reset with each stream caught in a different state.

    Port 0 paused in mid-frame with port 1 idle, port 1 in mid-frame with its
    commit pending while port 0 floods, port 1's first beat waiting for a
    buffer slot with every core parked, an ING_ABORT of stream 0 in the
    cycle before reset, and the egress in mid-frame with one stream's frames
    held behind the other's.
    """
    small_setup(tb)

    tb.note("port 0 paused in mid-frame, port 1 idle")
    tb.hold(0)
    tb.frame(0, 0, "awgn", 4.0)
    tb.frame(0, 0, "awgn", 4.0, pause=(3, 300))
    tb.release(0)
    tb.idle(120)
    tb.reset(3)
    after_reset(tb)

    tb.note("port 1 in mid-frame with its commit pending, port 0 flooding")
    tb.hold(0)
    for _ in range(40):
        tb.frame(0, int(tb.rng.integers(0, 2)), "awgn", 4.0)
    tb.release(0)
    tb.hold(1)
    tb.frame(1, 0, "awgn", 4.0, beat_gap=40)
    tb.release(1)
    tb.idle(60)
    tb.entry(1, 2, 0, 0)
    tb.write(0x000C, 2)
    tb.idle(30)
    tb.read(COMMIT_STS, 2, 3)
    tb.reset(2)
    after_reset(tb)

    tb.note("port 1 waiting for a buffer slot with every core parked")
    tb.write(CORE_PARK, all_cores(tb))
    tb.hold(0)
    for _ in range(10):
        tb.frame(0, 0, "awgn", 4.0)
    tb.release(0)
    tb.hold(1)
    for _ in range(10):
        tb.frame(1, 1, "awgn", 4.0)
    tb.release(1)
    tb.cmd("WAIT_STALL 1 4000")
    tb.idle(int(tb.rng.integers(1, 20)))
    tb.reset(4)
    after_reset(tb)

    tb.note("ING_ABORT of stream 0 right before reset, port 1 in mid-frame")
    tb.hold(0)
    tb.frame(0, 0, "awgn", 4.0, error="abort", cut=4)
    tb.release(0)
    tb.hold(1)
    for _ in range(20):
        tb.frame(1, 0, "awgn", 4.0)
    tb.release(1)
    tb.wait_sent(0)
    tb.idle(5)
    tb.write(ING_ABORT, 1)
    tb.reset(1)
    after_reset(tb)

    tb.note("egress in mid-frame, stream 1 held behind stream 0")
    tb.backpressure(20, 0, 0)
    for p in range(2):
        tb.hold(p)
        for _ in range(20):
            tb.frame(p, 0, "awgn", 4.5)
    tb.release_all(range(2))
    tb.cmd("WAIT_OUT 0 3 20000")
    tb.idle(int(tb.rng.integers(0, 9)))
    tb.reset(2)
    after_reset(tb)
    tb.end()


# RANDOM MIXES

def t_rx2_mix(tb, chunks=4, frames=24):
    """Random weights, reserves, codes, entries, errors, gaps, egress stalls and parks.

    Between chunks both ports are idle, new codes go into the bank that no
    map names, and every entry is remapped with one commit of both streams.
    """
    z = tb.z
    rng = tb.rng
    governor_off(tb)
    tb.write(DISP_WEIGHT, int(rng.integers(1, 16)) | int(rng.integers(1, 16)) << 8)
    tb.write(RSV_LBUF, int(rng.integers(0, 9)) | int(rng.integers(0, 9)) << 8)
    tb.write(RSV_CORE, int(rng.integers(0, 17)) | int(rng.integers(0, 17)) << 8)
    tb.write(RSV_ROB, int(rng.integers(0, 37)) | int(rng.integers(0, 37)) << 8)
    bank = 0
    loaded = [[], []]
    for k in range(chunks):
        tb.note(f"chunk {k} on bank {bank}")
        tb.poll(COMMIT_STS, 0, 1 << (8 + bank) | 1 << (12 + bank), 40000)
        tb.open(bank)
        loaded[bank] = []
        for n in rng.permutation(8)[:3]:
            family = str(rng.choice(["a", "b"]))
            tb.load(bank, int(n), codes.load_code(family, str(rng.choice(RATES)), z))
            loaded[bank].append(int(n))
        tb.close()
        for s in range(2):
            for e in range(16):
                if rng.random() < 0.1:
                    tb.invalidate(s, e)
                    continue
                shorten = 8 * int(rng.integers(0, 2 * z + 1)) if rng.random() < 0.5 else 0
                if rng.random() < 0.2:
                    shorten = 16 * z
                tb.entry(s, e, bank, int(rng.choice(loaded[bank])), shorten=shorten,
                         punct=bool(rng.integers(0, 2)), max_iter=int(rng.integers(1, 9)))
        commit_all(tb)
        tb.set_ctrl(bool(rng.integers(0, 2)))
        tb.backpressure(int(rng.integers(30, 101)), int(rng.choice([0, 150, 400])),
                        int(rng.integers(10, 80)))
        weights = (rng.uniform(0.2, 1.0), rng.uniform(0.2, 1.0))
        for p in range(2):
            tb.hold(p)
            count = max(4, int(frames * weights[p]))
            for _ in range(count):
                entry = int(rng.integers(0, 16))
                pick = rng.random()
                error = None
                kind = "awgn"
                if pick < 0.08:
                    error = str(rng.choice(["late", "keep_mid", "keep_last", "keep_extra"]))
                elif pick < 0.12:
                    tb.frame(p, entry, "random", stream=1 - p)
                    continue
                elif pick < 0.2:
                    kind = "random"
                gap = int(rng.integers(0, 40)) if rng.random() < 0.3 else 0
                beat_gap = int(rng.integers(0, 3)) if rng.random() < 0.1 else 0
                tb.frame(p, entry, kind, ebn0(tb, 1.5, 5.5), error=error, gap=gap,
                         beat_gap=beat_gap)
        tb.release_all(range(2))
        if rng.random() < 0.5:
            tb.idle(int(rng.integers(50, 300)))
            tb.write(CORE_PARK, int(rng.integers(1, 1 << tb.cores)) & all_cores(tb))
            tb.idle(int(rng.integers(100, 600)))
            tb.write(CORE_PARK, 0)
        for p in range(2):
            tb.wait_sent(p, 200000)
        for s in range(2):
            tb.wait_out(s, 200000)
        bank = 1 - bank
    tb.end(200000)
    error_counters(tb)


def t_rx2_mix_a(tb):
    t_rx2_mix(tb)


def t_rx2_mix_b(tb):
    t_rx2_mix(tb)


def t_rx2_mix_c(tb):
    t_rx2_mix(tb)


def t_rx2_mix_long(tb):
    t_rx2_mix(tb, chunks=16, frames=60)


TESTS = {
    "rx2_skew": t_rx2_skew,
    "rx2_hol": t_rx2_hol,
    "rx2_egress_hold": t_rx2_egress_hold,
    "rx2_alt_one_beat": t_rx2_alt_one_beat,
    "rx2_rsv_fill": t_rx2_rsv_fill,
    "rx2_wrr_skew": t_rx2_wrr_skew,
    "rx2_wrr_skew_long": t_rx2_wrr_skew_long,
    "rx2_commit_load": t_rx2_commit_load,
    "rx2_commit_port": t_rx2_commit_port,
    "rx2_commit_slot": t_rx2_commit_slot,
    "rx2_len_one": t_rx2_len_one,
    "rx2_abort_split": t_rx2_abort_split,
    "rx2_et_split": t_rx2_et_split,
    "rx2_stat_split": t_rx2_stat_split,
    "rx2_reset_odd": t_rx2_reset_odd,
    "rx2_mix_a": t_rx2_mix_a,
    "rx2_mix_b": t_rx2_mix_b,
    "rx2_mix_c": t_rx2_mix_c,
    "rx2_mix_long": t_rx2_mix_long,
}
