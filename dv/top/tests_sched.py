import argparse
import sys

import numpy as np

from gen_top import (COMMIT, COMMIT_STS, CORE_PARK, CORE_STS, CT_WSEL, HDR_DROP, LBUF_OCC,
                     MCS_SHADOW, ROB_OCC, STAT_SNAP, channel, codes, fixed, mcs_word)

# REGISTERS
GOV_THR = (0x0040, 0x0044)
GOV_LIM = (0x0048, 0x004C)
GOV_STS = 0x0050
DISP_WEIGHT = 0x0054
RSV_LBUF = 0x0058
RSV_CORE = 0x005C
RSV_ROB = 0x0060

# Rate 3/4 Eb/N0 in dB at which the model averages at most 3.5 iterations, per Z
TARGET_EBN0 = {64: 3.95, 16: 3.75, 4: 3.75}
# Lower Eb/N0 at which full load needs more core slots than there are
OVERLOAD_EBN0 = {64: 3.2, 16: 3.0, 4: 3.0}

# Rate 3/4 Eb/N0 of about 3 mean iterations, which full load carries with slots to spare
LIGHT_EBN0 = {64: 4.2, 16: 4.0, 4: 4.0}
ROB_DEPTH = 72

# Boundaries of iteration n are taken to lie 0 to 24 cycles after the last LLR
# plus 4Mn, from the completion bound and the latency measured at rate 9/10
BOUNDARY_SLACK = 24


# SETUP

def streams(tb):
    return [0, 1] if tb.build == "rx2" else [0]


def commit_streams(tb):
    mask = sum(1 << s for s in streams(tb))
    tb.write(0x000C, mask)
    for s in streams(tb):
        tb.active[s] = list(tb.shadow[s])
    tb.poll(COMMIT_STS, 0, 3)


def one_code(tb, rate="34", max_iter=8, et=True):
    """Family a at one rate as code 0 of bank 0, entry 0 of every stream."""
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", rate, tb.z))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0, max_iter=max_iter)
    commit_streams(tb)
    tb.set_ctrl(et)
    tb.history = True
    tb.cmd("GOV 1")


def gov_thr(t0=0, t1=0, t2=0, t3=0):
    return t0 | t1 << 8 | t2 << 16 | t3 << 24


def gov_lim(l0=6, l1=4, l2=3, l3=2, hyst=2):
    return l0 | l1 << 4 | l2 << 8 | l3 << 12 | hyst << 16


def all_cores(tb):
    return (1 << tb.cores) - 1


def awgn_block(tb, port, count, ebn0, entry=0):
    """Frames of one Eb/N0 and the model's iteration counts."""
    return [tb.frame(port, entry, "awgn", ebn0).iterations for _ in range(count)]


def model_figure(tb, name, iterations):
    tb.cmd(f"FIG model_{name}_mean_iterations {np.mean(iterations):.3f} over {len(iterations)}")


def held_awgn_load(tb, count, ebn0, step=0.0):
    """count frames a port at ebn0 (less step for each later port), sent back to back."""
    for p in range(tb.ports):
        tb.hold(p)
        iterations = awgn_block(tb, p, count, ebn0 - step * p)
        model_figure(tb, f"stream{p}", iterations)
    tb.release_all()


def frame_with_limit(tb, port, entry, limit):
    """A random-LLR frame whose expected result has the limit seen at each boundary.

    The expectation carries no history, so the frame must stop exactly where
    the model stops under that limit.
    """
    own = tb.port_stream(port)
    code, ent = tb.lookup(own, entry)
    llrs = tb.llrs_for(code, ent, "random", 0.0)
    keep = len(tb.exp[own])
    count = tb.exp_count[own]
    tb.frame(port, entry, llrs=llrs)
    del tb.exp[own][keep:]
    tb.exp_count[own] = count
    frame_llrs = fixed.insert(code, llrs, ent.shorten, ent.punct)
    result = fixed.decode(code, frame_llrs, ent.max_iter, tb.et, ent.shorten, ent.punct,
                          limit=limit)
    tb._expect(own, entry, result, code, ent, False)
    return result


# GOVERNOR

def t_gov_load(tb, frames=300):
    """Rate 3/4 at the 3.5-iteration point on every port, back to back, egress ready.

    The governor keeps its reset settings.
    """
    one_code(tb)
    tb.backpressure(100, 0, 0)
    held_awgn_load(tb, frames, TARGET_EBN0[tb.z])
    tb.cmd("GMARK")
    tb.end(100000)
    for p in range(tb.ports):
        tb.cmd(f"TPUT {p} 0")
    for s in streams(tb):
        tb.cmd(f"GCUT {s} 0 99")
        tb.cmd(f"LAT {s} 1000000")
    tb.cmd(f"PEAK lbuf_peak {LBUF_OCC:x} 16 5 16")


def t_gov_load_long(tb):
    t_gov_load(tb, 2000)


def t_gov_overload(tb, frames=300):
    """Rate 3/4 below the 3.5-iteration point: frames are cut, each one bit-exact."""
    one_code(tb)
    # The RX2 streams share 16 slots, so at the reset thresholds only one of
    # them can reach step 0. Lower thresholds let both enter a step.
    rx2_thresholds(tb)
    tb.backpressure(100, 0, 0)
    held_awgn_load(tb, frames, OVERLOAD_EBN0[tb.z])
    tb.cmd("GMARK")
    tb.idle(1500)
    tb.cmd(f"PRINT lbuf_occ_under_overload {LBUF_OCC:x}")
    tb.cmd(f"PRINT gov_sts_under_overload {GOV_STS:x}")
    tb.cmd(f"GOVSAMPLE 100 {stream_mask(tb)} 4 0")
    tb.end(200000)
    for s in streams(tb):
        tb.cmd(f"GCUT {s} 1 10000")
    for p in range(tb.ports):
        tb.cmd(f"TPUT {p} 1000000")
    cut_statistics(tb, frames * tb.ports, tb.ports)


def boundaries_after(rel_low, rel_high, layers):
    """Every boundary that can come first after a limit change seen rel_low to
    rel_high cycles after a frame's last LLR."""
    period = 4 * layers
    seen = set()
    for rel in range(rel_low, rel_high + 1):
        for slack in range(BOUNDARY_SLACK + 1):
            n = 1
            while period * n + slack < rel:
                n += 1
            seen.add(n)
    return seen


def t_gov_inflight(tb):
    """A limit lowered by a GOV_THR write reaches frames already in the cores.

    Every core slot and load stage takes a frame of random LLRs (early
    termination off, MAX_ITER 8) and one more frame waits in the buffer. Every
    core is parked, so the waiting frame stays, and the step is then enabled
    with a threshold of 1. A frame whose stopping point is clear from its
    timing must stop exactly there.
    """
    # An RX2 port fills the slots too slowly to keep a frame waiting
    assert tb.build == "trx"
    one_code(tb, et=False)
    code = codes.load_code("a", "34", tb.z)
    slots = 4 * tb.cores
    spacing = 5
    tb.write(GOV_THR[0], 0)
    tb.backpressure(100, 0, 0)
    checked = 0
    # The staged frames arrive after the slots' frames, so the step comes
    # that much earlier after the last LLR
    staged = spacing * tb.cores
    for limit, idle in ((2, 150 - staged), (5, 60 - staged)):
        tb.hold(0)
        # Seen from the last LLR of the waiting frame, the write lands 2 to 4
        # cycles after the idle and the limit reaches the cores within three more
        change = (idle + 2, idle + 8)
        for k in range(slots):
            behind = spacing * (slots + tb.cores - k)
            firsts = boundaries_after(change[0] + behind, change[1] + behind, code.rows)
            stops = {min(8, max(n, limit, 2)) for n in firsts}
            if len(stops) > 1:
                tb.frame(0, 0, "random")
            else:
                n = min(firsts)
                frame_with_limit(tb, 0, 0, [8] * (n - 1) + [limit])
                checked += 1
        for _ in range(tb.cores + 1):
            tb.frame(0, 0, "random")
        tb.release(0)
        tb.wait_sent(0)

        # Parked cores keep the waiting frame in the buffer, because an empty
        # buffer would leave the step before the later slots reach a boundary
        tb.write(CORE_PARK, all_cores(tb))
        tb.write(GOV_LIM[0], gov_lim(l0=limit))
        tb.idle(idle - 4)
        tb.write(GOV_THR[0], gov_thr(1))
        tb.idle(4)
        tb.read(GOV_STS, limit, 0xF)
        tb.idle(400)
        tb.write(GOV_THR[0], 0)
        tb.idle(4)
        tb.read(GOV_STS, 8, 0xF)
        tb.write(CORE_PARK, 0)
        tb.wait_out(0, 60000)
    tb.cmd(f"FIG frames_checked_at_exact_boundary {checked}")
    tb.end()


def t_gov_hyst(tb):
    """Step 0 entered at T0 and left only once the occupancy plus H is below T0.

    Six frames wait in the buffer behind parked cores, so the occupancy stays
    at 6 while GOV_THR0 is moved around it with H = 2.
    """
    one_code(tb)
    every = all_cores(tb)
    tb.write(CORE_PARK, every)
    tb.poll(CORE_STS, every, 0xFF, 4000)
    tb.write(GOV_LIM[0], gov_lim(l0=3, hyst=2))
    tb.write(GOV_THR[0], gov_thr(4))
    tb.hold(0)
    awgn_block(tb, 0, 6, 5.0)
    tb.release(0)
    tb.wait_sent(0)
    tb.poll(LBUF_OCC, 6, 0x1F, 4000)
    tb.idle(4)
    tb.read(GOV_STS, 3, 0xF)

    # occupancy 6 and H = 2 against T0 of 7, 8 and 9, then back to 6
    tb.note("threshold moved above the occupancy")
    for threshold, limit in ((7, 3), (8, 3), (9, 8), (7, 8), (6, 3)):
        tb.write(GOV_THR[0], gov_thr(threshold))
        tb.idle(4)
        tb.read(GOV_STS, limit, 0xF)

    tb.note("no hysteresis")
    tb.write(GOV_LIM[0], gov_lim(l0=3, hyst=0))
    tb.write(GOV_THR[0], gov_thr(7))
    tb.idle(4)
    tb.read(GOV_STS, 8, 0xF)

    # The frames run at the full limit, so each result is the plain model's
    tb.write(GOV_THR[0], 0)
    tb.write(CORE_PARK, 0)
    tb.poll(CORE_STS, 0, 0xFF, 200)
    tb.end(100000)


def gov_sts(tb, limit):
    """GOV_STS value and mask with every stream of the build at one limit."""
    own = streams(tb)
    return sum(limit << 8 * s for s in own), sum(0xF << 8 * s for s in own)


def occupancy(tb, slots):
    """LBUF_OCC value and mask with every stream of the build holding the same slots."""
    own = streams(tb)
    return sum(slots << 8 * s for s in own), sum(0x1F << 8 * s for s in own)


def drain_to_full_limit(tb, count, limit):
    """count frames a port wait behind parked cores at the limit, then the cores drain them.

    The limit must be back at 8 once the buffer is empty, and a frame of
    random LLRs with early termination off must then run all 8 iterations.
    """
    every = all_cores(tb)
    tb.write(CORE_PARK, every)
    tb.poll(CORE_STS, every, 0xFF, 4000)
    tb.hold_all()
    for p in range(tb.ports):
        awgn_block(tb, p, count, 5.0)
    tb.release_all()
    for p in range(tb.ports):
        tb.wait_sent(p, 4000)
    tb.idle(120)
    tb.read(LBUF_OCC, *occupancy(tb, count))
    tb.read(GOV_STS, *gov_sts(tb, limit))

    tb.note("cores unparked, buffer drained")
    tb.write(CORE_PARK, 0)
    tb.poll(LBUF_OCC, *occupancy(tb, 0), 4000)
    tb.poll(GOV_STS, *gov_sts(tb, 8), 8)
    for s in streams(tb):
        tb.wait_out(s, 4000)

    # With no history lines the bench accepts no early stop, so a frame
    # capped below 8 iterations fails its status check
    tb.note("frame at MAX_ITER")
    tb.set_ctrl(False)
    tb.history = False
    for p in range(tb.ports):
        result = tb.frame(p, 0, "random")
        assert result.iterations == 8 and not result.gov_cut
    for s in streams(tb):
        tb.wait_out(s, 4000)
    tb.set_ctrl(True)
    tb.history = True


def t_gov_empty_release(tb):
    """An empty buffer leaves every step, also one whose threshold is at or below H.

    Four rate 9/10 frames a stream wait behind parked cores with T_0 = 1,
    L_0 = 3 and H = 2. Then five wait with the reset limits and H under
    thresholds of 2, 4, 6 and 8, which enters steps 0 and 1. Each time
    GOV_STS must return to 8 once the cores have emptied the buffer.
    """
    one_code(tb, "910")
    for s in streams(tb):
        tb.write(GOV_THR[s], gov_thr(1))
        tb.write(GOV_LIM[s], gov_lim(3, 0, 0, 0, 2))
    drain_to_full_limit(tb, 4, 3)

    tb.note("reset limits, step 0 at threshold 2")
    for s in streams(tb):
        tb.write(GOV_THR[s], gov_thr(2, 4, 6, 8))
        tb.write(GOV_LIM[s], gov_lim())
    drain_to_full_limit(tb, 5, 4)
    tb.end(20000)


def t_gov_stall(tb, frames=None):
    """The 3.5-iteration point at full load: egress stalls of 300 and 600 cycles leave the limit at 8.

    The longer stall fills the buffer. The backlog after a stall waits for
    core slots, so cuts after the release are allowed and only printed.
    """
    one_code(tb)
    tb.backpressure(100, 0, 0)
    frames = frames or 700 // tb.ports
    held_awgn_load(tb, frames, TARGET_EBN0[tb.z])
    tb.idle(400)
    for stall in (300, 600):
        tb.cmd("GMARK")
        tb.cmd("HOLD 1")
        tb.idle(stall - 10)
        tb.read(GOV_STS, *gov_sts(tb, 8))
        tb.cmd(f"PRINT lbuf_occ_end_of_{stall}_stall {LBUF_OCC:x}")
        tb.cmd(f"PRINT rob_occ_end_of_{stall}_stall {ROB_OCC:x}")
        if stall == 600:
            tb.cmd("LBUFSUM 16")
        tb.cmd("HOLD 0")
        tb.idle(800)
        for s in streams(tb):
            tb.cmd(f"GCUT {s} 0 10000")
    tb.end(100000)


# RX2 DISPATCH POLICY

def t_gov_rx2_mix(tb, frames=400):
    """Stream 1 of random LLRs at full rate cannot push stream 0 at the 3.5-iteration point into cuts."""
    assert tb.build == "rx2"
    one_code(tb)
    tb.backpressure(100, 0, 0)
    tb.hold_all(range(2))
    iterations = awgn_block(tb, 0, frames, TARGET_EBN0[tb.z])
    model_figure(tb, "stream0", iterations)
    for _ in range(frames):
        tb.frame(1, 0, "random")
    tb.release_all(range(2))
    tb.cmd("GMARK")
    tb.end(200000)
    tb.cmd("GCUT 0 0 99")
    tb.cmd("GCUT 1 1 10000")
    tb.cmd("LAT 0 1000000")


def t_wrr_share(tb, light=250, heavy=600):
    """Weighted round robin between a stream at the cap and a light stream, weights changed in flight."""
    assert tb.build == "rx2"
    one_code(tb)
    tb.backpressure(100, 0, 0)

    tb.note("stream 0 at the cap, stream 1 at high SNR, weights 1 and 1")
    tb.hold_all(range(2))
    for _ in range(light):
        tb.frame(0, 0, "random")
    awgn_block(tb, 1, light, 5.0)
    tb.release_all(range(2))
    tb.idle(500)
    tb.cmd("GMARK")
    tb.cmd("MARK 1")
    tb.idle(2000)
    tb.cmd("STALLS 1 1000000")
    tb.cmd("INSINCE 1 0")
    tb.cmd("GCUT 1 0 0")
    for p in range(2):
        tb.wait_sent(p)
    tb.cmd("LAT 1 1000")

    # Core-slot and ROB reserves hand units to the light stream whatever its
    # turn, so they are cleared to leave the weights in charge. The buffer
    # reserves go to 8, so the heavy stream keeps frames waiting in the buffer.
    tb.note("governor off and both streams at the cap, weights 3 and 1, then 1 and 3")
    tb.write(GOV_THR[0], 0)
    tb.write(GOV_THR[1], 0)
    tb.write(RSV_LBUF, 8 | 8 << 8)
    tb.write(RSV_CORE, 0)
    tb.write(RSV_ROB, 0)
    tb.write(DISP_WEIGHT, 3 | 1 << 8)
    for p in range(2):
        tb.hold(p)
        for _ in range(heavy):
            tb.frame(p, 0, "random")
        tb.release(p)
    tb.idle(1000)
    tb.cmd("GMARK")
    tb.idle(3000)
    tb.cmd(f"PRINT lbuf_occ_weights_3_1 {LBUF_OCC:x}")
    tb.cmd("SHARE 0 700")
    tb.cmd("SHARE 1 200")
    tb.write(DISP_WEIGHT, 1 | 3 << 8)
    tb.idle(1000)
    tb.cmd("GMARK")
    tb.idle(3000)
    tb.cmd(f"PRINT lbuf_occ_weights_1_3 {LBUF_OCC:x}")
    tb.cmd("SHARE 1 700")
    tb.cmd("SHARE 0 200")
    tb.write(DISP_WEIGHT, 1 | 1 << 8)
    tb.end(400000)


def t_rsv_park(tb, frames=500):
    """Core-slot reserves of 16 on both streams with four, then seven, cores parked under load."""
    assert tb.build == "rx2"
    one_code(tb)
    tb.write(RSV_CORE, 16 | 16 << 8)
    tb.read(RSV_CORE, 16 | 16 << 8)
    tb.backpressure(100, 0, 0)
    tb.hold_all(range(2))
    awgn_block(tb, 0, frames, TARGET_EBN0[tb.z])
    awgn_block(tb, 1, frames, OVERLOAD_EBN0[tb.z])
    tb.release_all(range(2))
    tb.idle(500)
    for mask, window, least in ((0xF0, 2000, 20), (0xFE, 2000, 5)):
        tb.write(CORE_PARK, mask & all_cores(tb))
        tb.idle(400)
        tb.cmd("GMARK")
        tb.idle(window)
        for s in range(2):
            tb.cmd(f"OUTSINCE {s} {least} 100000")
            tb.cmd(f"INSINCE {s} {least}")
    tb.write(CORE_PARK, 0)
    tb.end(400000)


# PARKING

def t_park_oldest(tb, younger=120):
    """A core is parked while it holds the oldest frame of stream 0.

    The oldest frame runs to the cap at rate 3/4 while younger rate 9/10
    frames decode in the other cores and wait behind it in the ROB. In RX2,
    stream 1 frames held at the egress fill the ROB first, so the ROB and
    the buffer are full while the parked core still holds the frame.
    """
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", "34", tb.z))
    tb.load(0, 1, codes.load_code("a", "910", tb.z))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 1)
    commit_streams(tb)
    tb.set_ctrl(True)
    tb.history = True
    tb.cmd("GOV 1")
    tb.backpressure(100, 0, 0)
    rx2 = tb.build == "rx2"
    if rx2:
        tb.cmd("HOLD 1")
        awgn_block(tb, 1, 40, 5.0, entry=1)
        tb.wait_sent(1)
    tb.poll(CORE_STS, 0, 0xFF << 16, 4000)

    tb.note("oldest frame alone, then its core parked")
    tb.frame(0, 0, "random")
    tb.wait_sent(0)
    tb.idle(20)
    tb.cmd("PARKBUSY")
    for p in range(tb.ports):
        tb.hold(p)
        awgn_block(tb, p, younger, 5.0, entry=1)
        tb.release(p)
    tb.idle(250)
    tb.cmd(f"PRINT rob_occ_while_oldest_parked {ROB_OCC:x}")
    tb.cmd(f"PRINT lbuf_occ_while_oldest_parked {LBUF_OCC:x}")
    if rx2:
        tb.read(ROB_OCC, 72, 0xFF)
        tb.cmd("HOLD 0")
    tb.cmd("PARKDONE 4000")
    tb.write(CORE_PARK, 0)
    tb.end(100000)
    tb.read(CORE_STS, 0)


def t_park_all(tb, frames=None, rounds=3):
    """Every core parked under full load stops dispatch with no loss, unparking resumes it."""
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", "34", tb.z))
    tb.load(0, 1, codes.load_code("a", "910", tb.z))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
        tb.entry(s, 1, 0, 1, shorten=8 * tb.z, punct=True)
    commit_streams(tb)
    tb.set_ctrl(True)
    tb.history = True
    tb.cmd("GOV 1")
    tb.backpressure(90, 0, 0)
    frames = frames or 200 * rounds // tb.ports
    for p in range(tb.ports):
        tb.hold(p)
        for _ in range(frames):
            tb.frame(p, int(tb.rng.integers(0, 2)), "awgn", float(tb.rng.uniform(3.5, 5.0)))
        tb.release(p)
    every = all_cores(tb)
    for _ in range(rounds):
        tb.idle(int(tb.rng.integers(200, 600)))
        tb.write(CORE_PARK, every)
        tb.poll(CORE_STS, every, 0xFF, 4000)
        tb.idle(100)
        tb.cmd("GMARK")
        tb.idle(500)
        for s in streams(tb):
            tb.cmd(f"OUTSINCE {s} 0 0")
        for p in range(tb.ports):
            tb.cmd(f"INSINCE {p} 0 0")
        tb.cmd("LBUFSUM 16")
        tb.write(CORE_PARK, 0)
        tb.poll(CORE_STS, 0, 0xFF, 200)
        # A stream's oldest frame may run to the cap of 4 x 10 x 8 cycles before its stream delivers
        tb.idle(500)
        for s in streams(tb):
            tb.cmd(f"OUTSINCE {s} 1 100000")
    tb.end(100000)


# RECONFIGURATION

def t_reconfig(tb, commits=60, park_every=6):
    """Commits every third frame on every stream while each core in turn is parked.

    Rate 9/10, early termination off, MAX_ITER 8, back to back, egress ready.
    Entry 0 switches between family a in bank 0 and family b in bank 1, so a
    frame decoded or encoded with the other code fails its comparison. In
    TRX the encoder stream commits too, every third encoder frame. Its
    frames go in groups of three released every other decoder commit, and
    its commit goes with the decoder's COMMIT write while its input is
    between groups, so it lands at once.
    """
    maps = [(0, 0), (1, 1)]
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", "910", tb.z))
    tb.close()
    tb.open(1)
    tb.load(1, 1, codes.load_code("b", "910", tb.z))
    tb.close()
    encoder = tb.build == "trx"
    for s in range(2) if encoder else streams(tb):
        tb.entry(s, 0, *maps[0])
    tb.write(COMMIT, 3)
    for s in range(2):
        tb.active[s] = list(tb.shadow[s])
    tb.poll(COMMIT_STS, 0, 3)
    tb.set_ctrl(False)
    tb.history = False
    tb.backpressure(100, 0, 0)
    mask = sum(1 << s for s in streams(tb))

    # Encoder group g uses map g mod 2, because its commit lands before group g + 1 starts
    groups = []
    if encoder:
        for g in range(commits // 2 + 1):
            groups.append(tb.enc_hold())
            tb.active[1][0] = mcs_word(*maps[g % 2])
            for _ in range(3):
                tb.enc_frame(0)
        tb.cmd(f"EGO {groups[0]}")

    # Frames 3i to 3i + 2 use map i mod 2, because commit i lands at the TLAST of frame 3i + 2
    tb.hold_all()
    for i in range(commits + 1):
        for s in streams(tb):
            tb.active[s][0] = mcs_word(*maps[i % 2])
        for p in range(tb.ports):
            for _ in range(3):
                tb.frame(p, 0, "awgn", 4.0)
    tb.cmd("GMARK")
    tb.release_all()

    for i in range(commits):
        if i % park_every == 0:
            core = (i // park_every) % (tb.cores + 1)
            tb.write(CORE_PARK, 1 << core if core < tb.cores else 0)
        for s in streams(tb):
            tb.write(MCS_SHADOW + 64 * s, mcs_word(*maps[(i + 1) % 2]))
        extra = 0
        if encoder and i % 2:
            g = i // 2
            tb.cmd(f"EWAIT {3 * (g + 1)} 20000")
            tb.write(MCS_SHADOW + 64, mcs_word(*maps[(g + 1) % 2]))
            extra = 2
        tb.cmd(f"COMMIT_AT {mask} {3 * i + 2} 20000 {extra}")
        for p in range(tb.ports):
            tb.cmd(f"WAIT_LAST {p} {3 * i + 2} 20000")
        if extra:
            tb.cmd(f"EGO {groups[g + 1]}")
    tb.write(CORE_PARK, 0)
    if encoder:
        tb.enc_end(100000)
        tb.cmd(f"FIG encoder_commits {commits // 2}")
    tb.end(100000)
    for p in range(tb.ports):
        tb.cmd(f"TPUT {p} 1000000")
    # Every frame runs its eight iterations, so the governor must not step with one core parked
    for s in streams(tb):
        tb.cmd(f"GCUT {s} 0 0")
        tb.cmd(f"LAT {s} 400")


def t_reconfig_long(tb):
    t_reconfig(tb, commits=300, park_every=12)


def t_commit_full(tb, frames=None):
    """A commit lands while every core slot holds a frame of the old code and the egress is held."""
    slots = 4 * tb.cores
    frames = frames or slots + 8
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", "34", tb.z))
    tb.close()
    tb.open(1)
    tb.load(1, 0, codes.load_code("b", "78", tb.z))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
    commit_streams(tb)
    tb.set_ctrl(False)
    tb.history = False
    # The full buffer waits for core slots on purpose, so the governor is
    # switched off to keep every frame in its core up to MAX_ITER
    for s in streams(tb):
        tb.write(GOV_THR[s], 0)
    tb.backpressure(100, 0, 0)
    tb.cmd("HOLD 1")
    per_port = -(-frames // tb.ports)
    for p in range(tb.ports):
        tb.hold(p)
        for _ in range(per_port):
            tb.frame(p, 0, "random")
        tb.release(p)
    for p in range(tb.ports):
        tb.wait_sent(p)
    tb.poll(CORE_STS, all_cores(tb) << 16, 0xFF << 16, 4000)

    tb.note("commit with every slot busy and the egress held")
    for s in streams(tb):
        tb.entry(s, 0, 1, 0)
    commit_streams(tb)
    tb.read(COMMIT_STS, 0x2 << 8 | 0x1 << 12, 0x3 << 8 | 0x3 << 12)
    tb.write(CT_WSEL, 0, err=1)
    for p in range(tb.ports):
        tb.hold(p)
        for _ in range(6):
            tb.frame(p, 0, "awgn", 3.5)
        tb.release(p)
    tb.idle(200)
    tb.cmd("HOLD 0")
    tb.end(100000)
    tb.poll(COMMIT_STS, 0x2 << 8, 0x3 << 8 | 0x3 << 12, 2000)
    tb.open(0)
    tb.close()


def t_mixed_core(tb, pairs=12):
    """RX2: a maximally shortened, punctured frame shares a core with a full-length frame."""
    assert tb.build == "rx2"
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", "34", tb.z))
    tb.load(0, 1, codes.load_code("a", "910", tb.z))
    tb.close()
    tb.entry(0, 0, 0, 0, shorten=16 * tb.z, punct=True)
    tb.entry(1, 0, 0, 1)
    tb.entry(0, 1, 0, 1, shorten=16 * tb.z, punct=True)
    tb.entry(1, 1, 0, 0)
    commit_streams(tb)
    tb.set_ctrl(True)
    tb.history = True
    tb.backpressure(80, 0, 0)
    tb.write(CORE_PARK, all_cores(tb) & ~1)
    for p in range(2):
        tb.hold(p)
        for _ in range(pairs):
            tb.frame(p, int(tb.rng.integers(0, 2)), "awgn", float(tb.rng.uniform(2.5, 4.5)))
        tb.release(p)
    tb.cmd(f"CORES 200 1")
    tb.end(100000)
    tb.write(CORE_PARK, 0)


# SLOT TURNOVER

def stream_mask(tb):
    return sum(1 << s for s in streams(tb))


def rx2_thresholds(tb):
    """In RX2 each stream holds about half the buffer, so thresholds of 4 to 10 bring every step in reach."""
    if tb.build == "rx2":
        for s in streams(tb):
            tb.write(GOV_THR[s], gov_thr(4, 6, 8, 10))


def cut_statistics(tb, least_frames, least_cuts=0):
    """FRAMES and GOV_CUT of every set read against the egress counts of the bench."""
    tb.write(STAT_SNAP, 1)
    tb.cmd("STATPART 0 3")
    tb.cmd(f"STATMIN {least_frames} 0")
    if least_cuts:
        tb.cmd(f"STATMIN {least_cuts} 3")


def t_gov_sink(tb, frames=600):
    """Rate 3/4 at the target point with the egress ready one cycle in three.

    The egress is the bottleneck, so the ROB and the buffer fill while cores
    stand idle. The governor must never leave 8.
    """
    one_code(tb)
    rx2_thresholds(tb)
    # A stall of two cycles in every three leaves one beat in three
    tb.backpressure(100, 3, 2)
    per_port = frames // tb.ports
    held_awgn_load(tb, per_port, TARGET_EBN0[tb.z])
    tb.cmd("GMARK")
    tb.idle(600)
    tb.cmd(f"GOVSAMPLE {per_port * tb.ports // 6} 0 20 {stream_mask(tb)}")
    tb.end(400000)
    tb.read(ROB_OCC, ROB_DEPTH << 16, 0xFF << 16)
    tb.read(LBUF_OCC, 16 << 16, 0x1F << 16)
    for s in streams(tb):
        tb.cmd(f"GCUT {s} 0 0")
    cut_statistics(tb, per_port * tb.ports)


def t_gov_sink_long(tb):
    t_gov_sink(tb, 2000)


def t_gov_egress_stall(tb, frames=600, stalls=(2000, 1000)):
    """Full load at about three mean iterations with long egress stalls: no frame is cut.

    Each stall fills the ROB and the buffer and lets the cores drain, so
    GOV_STS must read 8 throughout. After the release the load path runs
    faster than the ports, and the backlog is gone before the cores fill.
    """
    one_code(tb)
    rx2_thresholds(tb)
    tb.backpressure(100, 0, 0)
    per_port = frames // tb.ports
    held_awgn_load(tb, per_port, LIGHT_EBN0[tb.z])
    tb.cmd("GMARK")
    tb.idle(500)
    for stall in stalls:
        tb.cmd("HOLD 1")
        tb.cmd(f"GOVSAMPLE {stall // 25} 0 20 {stream_mask(tb)}")
        tb.cmd(f"PRINT lbuf_occ_end_of_{stall}_stall {LBUF_OCC:x}")
        tb.read(ROB_OCC, ROB_DEPTH, 0xFF)
        # A slot's frame and the staged one behind it can each run to the
        # cap, so only a stall of over twice 4 x M x 8 cycles leaves every
        # core idle
        if stall > 2 * 4 * 10 * 8:
            tb.read(CORE_STS, 0, 0xFF << 16)
        tb.cmd("HOLD 0")
        tb.cmd(f"GOVSAMPLE 40 0 10 {stream_mask(tb)}")
        tb.idle(600)
    tb.end(200000)
    tb.read(LBUF_OCC, 16 << 16, 0x1F << 16)
    for s in streams(tb):
        tb.cmd(f"GCUT {s} 0 0")
    for p in range(tb.ports):
        tb.cmd(f"TPUT {p} 1000000")
    cut_statistics(tb, per_port * tb.ports)


def t_gov_egress_stall_long(tb):
    t_gov_egress_stall(tb, 2000, (3000, 600, 2000, 300))


def t_gov_rx2_both(tb, frames=300):
    """RX2: both streams below the overload point. Each stream steps its own limit and is cut."""
    assert tb.build == "rx2"
    one_code(tb)
    rx2_thresholds(tb)
    tb.backpressure(100, 0, 0)
    held_awgn_load(tb, frames, OVERLOAD_EBN0[tb.z], 0.2)
    tb.cmd("GMARK")
    tb.idle(800)
    tb.cmd("GOVSAMPLE 300 3 4 0")
    tb.end(400000)
    for s in streams(tb):
        tb.cmd(f"GCUT {s} 1 10000")
    cut_statistics(tb, 2 * frames, 2)


def staircase(count, period, spacing=3):
    """MAX_ITER of each frame so that frames dispatched spacing cycles apart stop together.

    A frame dispatched k spacings after the first and running n iterations of
    period cycles stops near spacing * k + period * n, so n falls by one every
    period / spacing frames.
    """
    return [max(1, 8 - (spacing * k) // period) for k in range(count)]


def t_turn_burst(tb, rounds=6):
    """Frames that stop within a few cycles of each other on every core.

    Rate 9/10 shortened by 16Z arrives one frame every three cycles. Early
    termination is off, so each frame runs exactly MAX_ITER iterations
    (entry e has MAX_ITER e + 1). First frames of two iterations follow
    each other, then rounds whose MAX_ITER falls with the arrival so that
    about 40 frames stop in one 16-cycle window, then every core is parked
    while the buffer fills and unparked at once.
    """
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", "910", tb.z))
    tb.close()
    for s in streams(tb):
        for e in range(8):
            tb.entry(s, e, 0, 0, shorten=16 * tb.z, max_iter=e + 1)
    commit_streams(tb)
    tb.set_ctrl(False)
    tb.history = False
    for s in streams(tb):
        tb.write(GOV_THR[s], 0)
    tb.backpressure(100, 0, 0)
    code = codes.load_code("a", "910", tb.z)
    period = 4 * code.rows

    tb.note("frames of two iterations back to back")
    for p in range(tb.ports):
        tb.hold(p)
        for _ in range(120 // tb.ports):
            tb.frame(p, 1, "awgn", 4.0)
    tb.release_all()
    for p in range(tb.ports):
        tb.wait_sent(p)
    for s in streams(tb):
        tb.wait_out(s, 40000)

    tb.note("stops aligned across every core")
    for r in range(rounds):
        counts = staircase(40 + 4 * (r % 3), period)
        tb.hold_all()
        for k, n in enumerate(counts):
            port = k % tb.ports
            tb.frame(port, n - 1, "awgn", 4.0)
        tb.release_all()
        for p in range(tb.ports):
            tb.wait_sent(p)
        if r % 2:
            tb.idle(int(tb.rng.integers(0, 40)))
        else:
            for s in streams(tb):
                tb.wait_out(s, 40000)

    tb.note("every core unparked at once with the buffer full")
    # The last round may still have frames in the buffer, which would leave no slot for the 16th
    tb.poll(LBUF_OCC, 0, 0x1F1F, 4000)
    every = all_cores(tb)
    tb.write(CORE_PARK, every)
    tb.poll(CORE_STS, every, 0xFF, 4000)
    for p in range(tb.ports):
        tb.hold(p)
        for _ in range(16 // tb.ports):
            tb.frame(p, 1, "awgn", 4.0)
        tb.release(p)
    for p in range(tb.ports):
        tb.wait_sent(p, 4000)
    tb.cmd("LBUFSUM 16")
    tb.write(CORE_PARK, 0)
    tb.end(100000)
    for s in streams(tb):
        tb.cmd(f"LAT {s} 1000")


def random_setup(tb):
    """Rate 3/4 with early termination off and the governor off, so random LLRs hold a slot 8 iterations."""
    tb.open(0)
    tb.load(0, 0, codes.load_code("a", "34", tb.z))
    tb.close()
    for s in streams(tb):
        tb.entry(s, 0, 0, 0)
    commit_streams(tb)
    tb.set_ctrl(False)
    tb.history = False
    for s in streams(tb):
        tb.write(GOV_THR[s], 0)


def t_park_staged(tb):
    """Every core is parked while each of its slots runs a frame and its stage holds one more.

    Frames of random LLRs at rate 3/4 run 8 iterations, about 330 cycles.
    The first 4 x NUM_CORES fill the slots and the next NUM_CORES the load
    stages, and 16 more wait in the buffer. Every core is then parked. The
    staged frames must still run there, so 300 cycles later the slots'
    first frames have stopped but no core may show parked. Exactly the
    frames of the slots and stages are delivered while parked.
    """
    random_setup(tb)
    tb.backpressure(100, 0, 0)
    held = 5 * tb.cores
    per_port = (held + 16) // tb.ports
    for p in range(tb.ports):
        tb.hold(p)
        for _ in range(per_port):
            tb.frame(p, 0, "random")
    tb.cmd("GMARK")
    tb.release_all()
    for p in range(tb.ports):
        tb.cmd(f"WAIT_SRC {p} {held // tb.ports} 20000")
    tb.idle(30)
    every = all_cores(tb)
    tb.write(CORE_PARK, every)
    tb.read(CORE_STS, every << 16, 0xFF00FF)
    tb.idle(300)
    tb.note("the staged frames still run")
    tb.read(CORE_STS, every << 16, 0xFF00FF)
    tb.cmd(f"PARKCHK 20 {every:x}")
    tb.poll(CORE_STS, every, 0xFF, 4000)
    # The last results may still be in the ROB when the cores read parked
    tb.cmd("LBUFSUM 16")
    tb.idle(200)
    tb.cmd(f"OUTSINCE 2 {held} {held}")
    tb.write(CORE_PARK, 0)
    tb.end(100000)
    tb.read(CORE_STS, 0)


def t_park_rotate(tb, frames=None, rounds=1):
    """CORE_PARK set and cleared on every core in turn, on pairs and on all cores, under full load.

    Rate 3/4 at the target point with a frame of random LLRs in every 16,
    governor at its reset settings. A core parked under full load holds
    frames once it has been unparked for 250 cycles, so it must read busy
    and not parked right after the write, and parked once it has drained. A park bit cleared and set again before the
    core drains leaves the core busy.
    """
    one_code(tb)
    tb.backpressure(95, 0, 0)
    every = all_cores(tb)
    steps = rounds * (2 * tb.cores + 2)
    frames = frames or 110 * steps
    per_port = frames // tb.ports
    for p in range(tb.ports):
        tb.hold(p)
        for i in range(per_port):
            if i % 16 == 3:
                tb.frame(p, 0, "random")
            else:
                tb.frame(p, 0, "awgn", TARGET_EBN0[tb.z])
    tb.release_all()
    tb.idle(600)
    masks = []
    for r in range(rounds):
        masks += [1 << c for c in range(tb.cores)]
        masks += [(3 << c) & every | (c == tb.cores - 1) for c in range(0, tb.cores, 1)]
        masks += [every, every ^ (1 << r % tb.cores)]
    for mask in masks:
        tb.write(CORE_PARK, mask)
        tb.read(CORE_STS, mask << 16, mask | mask << 16)
        if bin(mask).count("1") == 1:
            tb.write(CORE_PARK, 0)
            tb.idle(int(tb.rng.integers(5, 30)))
            tb.write(CORE_PARK, mask)
            tb.read(CORE_STS, mask << 16, mask | mask << 16)
        tb.cmd(f"PARKCHK {int(tb.rng.integers(2, 6))} {mask:x}")
        tb.poll(CORE_STS, mask, 0xFF, 6000)
        tb.cmd(f"PARKCHK 2 {mask:x}")
        tb.write(CORE_PARK, 0)
        tb.poll(CORE_STS, 0, 0xFF, 200)
        # Unparked cores fill again before the next mask, which expects them busy
        tb.idle(int(tb.rng.integers(250, 350)))
    tb.end(200000)
    tb.read(CORE_STS, 0)
    tb.cmd("PARKSUM")


def t_park_rotate_long(tb):
    t_park_rotate(tb, rounds=6)


def t_reset_staged(tb, rounds=4):
    """Reset with every slot and stage busy or with many slots stopping, then traffic from the first cycle.

    Even rounds fill the slots, the stages and the buffer with frames of
    random LLRs (early termination off) and reset once the buffer is full.
    Odd rounds reset within the burst of stops of a turn_burst round, while
    frames sit in result stages and unload. Frames are offered from the
    first cycle after each reset, meet an empty map and are dropped. The
    code is then loaded again and a full-rate burst must decode bit-exact.
    """
    every = all_cores(tb)
    code910 = codes.load_code("a", "910", tb.z)
    period = 4 * code910.rows
    for r in range(rounds):
        tb.note(f"round {r}")
        if r:
            tb.reset(3)
        if r % 2 == 0:
            random_setup(tb)
            tb.cmd("HOLD 1")
            for p in range(tb.ports):
                tb.hold(p)
                for _ in range((6 * tb.cores + 24) // tb.ports):
                    tb.frame(p, 0, "random")
            tb.release_all()
            tb.poll(LBUF_OCC, 16 << 16, 0x1F << 16, 20000)
            tb.read(CORE_STS, every << 16, 0xFF << 16)
            tb.idle(20)
        else:
            tb.open(0)
            tb.load(0, 0, code910)
            tb.close()
            for s in streams(tb):
                for e in range(8):
                    tb.entry(s, e, 0, 0, shorten=16 * tb.z, max_iter=e + 1)
            commit_streams(tb)
            tb.set_ctrl(False)
            tb.history = False
            for s in streams(tb):
                tb.write(GOV_THR[s], 0)
            tb.backpressure(100, 0, 0)
            tb.hold_all()
            for k, n in enumerate(staircase(44, period)):
                tb.frame(k % tb.ports, n - 1, "awgn", 4.0)
            tb.release_all()
            tb.idle(8 * period + 20 * r)
        first = tb.hold_all()
        tb.release_all(tokens=first)
        tb.reset(3)
        tb.cmd("HOLD 0")
        tb.backpressure(100, 0, 0)
        tb.idle(2)
        for p in range(tb.ports):
            tb.cmd(f"FIRST {p}")
        dropped = 3
        for p in range(tb.ports):
            for _ in range(dropped):
                tb.frame(p, 0, "random", token=first[p])
        for p in range(tb.ports):
            tb.wait_sent(p)
        for s in streams(tb):
            tb.read(HDR_DROP[s], dropped)
        for addr in (CORE_STS, ROB_OCC):
            tb.read(addr, 0, 0xFF)
        tb.read(LBUF_OCC, 0, 0x1F1F)

        tb.note("traffic after the reset")
        one_code(tb)
        tb.backpressure(90, 0, 0)
        for p in range(tb.ports):
            tb.hold(p)
            for i in range(60 // tb.ports):
                if i % 10 == 5:
                    tb.frame(p, 0, "random")
                else:
                    tb.frame(p, 0, "awgn", float(tb.rng.uniform(3.5, 5.0)))
        tb.release_all()
        for s in streams(tb):
            tb.wait_out(s, 60000)
    tb.end(100000)


SCHED_TESTS = {
    "gov_load": t_gov_load,
    "gov_load_long": t_gov_load_long,
    "gov_overload": t_gov_overload,
    "gov_inflight": t_gov_inflight,
    "gov_stall": t_gov_stall,
    "gov_hyst": t_gov_hyst,
    "gov_empty_release": t_gov_empty_release,
    "gov_rx2_mix": t_gov_rx2_mix,
    "wrr_share": t_wrr_share,
    "rsv_park": t_rsv_park,
    "park_oldest": t_park_oldest,
    "park_all": t_park_all,
    "reconfig": t_reconfig,
    "reconfig_long": t_reconfig_long,
    "commit_full": t_commit_full,
    "mixed_core": t_mixed_core,
    "gov_sink": t_gov_sink,
    "gov_sink_long": t_gov_sink_long,
    "gov_egress_stall": t_gov_egress_stall,
    "gov_egress_stall_long": t_gov_egress_stall_long,
    "gov_rx2_both": t_gov_rx2_both,
    "turn_burst": t_turn_burst,
    "park_staged": t_park_staged,
    "park_rotate": t_park_rotate,
    "park_rotate_long": t_park_rotate_long,
    "reset_staged": t_reset_staged,
}


# EB/N0 OF THE GOVERNOR TARGET

def sweep(z, points, frames=5000, seed=7):
    """Mean model iterations at rate 3/4 (family a), early termination on, MAX_ITER 8."""
    code = codes.load_code("a", "34", z)
    for ebn0 in points:
        rng = np.random.default_rng(seed)
        counts = []
        for _ in range(frames // 500):
            info = rng.integers(0, 2, (500, code.k), dtype=np.uint8)
            words = fixed.encode_batch(code, info)
            raw = channel.transmit(words, ebn0, code.k / code.n, rng)
            llrs = np.clip(np.rint(np.clip(channel.SCALE * raw, -16, 15)), -15, 15)
            counts.append(fixed.decode_batch(code, llrs.astype(np.int64), 8, True)["iterations"])
        counts = np.concatenate(counts)
        print(f"Z {z} Eb/N0 {ebn0:.2f} dB: mean {counts.mean():.3f} iterations, "
              f"{np.mean(counts >= 6):.4f} at 6 or more")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--z", type=int, default=64)
    parser.add_argument("--frames", type=int, default=5000)
    parser.add_argument("points", type=float, nargs="+")
    args = parser.parse_args()
    sweep(args.z, args.points, args.frames)
    return 0


if __name__ == "__main__":
    sys.exit(main())
