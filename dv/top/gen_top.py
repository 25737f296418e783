import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from btn_model import channel, codes, fixed, harq, stats  # noqa: E402

# REGISTERS
ID = 0x0000
CTRL = 0x0004
CT_WSEL = 0x0008
COMMIT = 0x000C
COMMIT_STS = 0x0010
ING_ABORT = 0x0014
IRQ_STATUS = 0x0018
IRQ_ENABLE = 0x001C
HDR_DROP = (0x0020, 0x0024)
LEN_ERR = (0x0028, 0x002C)
CORE_PARK = 0x0030
CORE_STS = 0x0034
LBUF_OCC = 0x0038
ROB_OCC = 0x003C
CODE_BASE = 0x0200
MCS_SHADOW = 0x0400
MCS_ACTIVE = 0x0500
CT_DATA = 0x8000
NO_BLOCK = 0x7F
NUM_CODES = 8
RATE_NAMES = ("34", "45", "78", "910")

# REGISTERS OF THE GOVERNOR, DISPATCH AND STATISTICS
GOV_THR = (0x0040, 0x0044)
GOV_LIM = (0x0048, 0x004C)
GOV_STS = 0x0050
DISP_WEIGHT = 0x0054
RSV_LBUF = 0x0058
RSV_CORE = 0x005C
RSV_ROB = 0x0060
STAT_SNAP = 0x0064
WIN_CFG = 0x0068
WIN_MEAN = (0x006C, 0x0070)
VERSION = 0x0074
HARQ_FLUSH = 0x0080
HARQ_VALID = 0x0084
STAT_BASE = 0x1000
GOV_THR_RESET = 9 | 11 << 8 | 13 << 16 | 15 << 24
GOV_LIM_RESET = 6 | 4 << 4 | 3 << 8 | 2 << 12 | 2 << 16
VERSION_VALUE = 1 << 8  # MAJOR 1, MINOR 0


def stat_addr(stream, entry, counter):
    return STAT_BASE + 1024 * stream + 64 * entry + 4 * counter


def code_addr(n, offset=0):
    return CODE_BASE + 16 * n + offset


def ct_addr(n, r, c):
    return CT_DATA + 4096 * n + 256 * r + 4 * c


def mcs_word(bank, code, shorten=0, punct=False, max_iter=8, valid=True):
    return (int(valid) | bank << 1 | code << 2 | int(punct) << 5 | max_iter << 6
            | shorten << 10)


class BuildName(str):
    """Build name of a bench. btn_fh is the TRX build with HARQ combining, so "fh" also
    compares equal to "trx" and every TRX test runs on it unchanged."""

    def __eq__(self, other):
        return str.__eq__(self, other) or (str.__eq__(self, "fh") and other == "trx")

    def __ne__(self, other):
        return not self.__eq__(other)

    __hash__ = str.__hash__


class Entry:
    def __init__(self, word):
        self.valid = bool(word & 1)
        self.bank = word >> 1 & 1
        self.code = word >> 2 & 7
        self.punct = bool(word >> 5 & 1)
        self.max_iter = word >> 6 & 15
        self.shorten = word >> 10 & 0x7FF


class Bench:
    """One test: the sequencer script, source beats and expected frames."""

    def __init__(self, build, z, seed, cores=8):
        self.build = BuildName(build)
        self.fh = build == "fh"
        self.harq = harq.HarqState(z) if self.fh else None
        self.z = z
        self.cores = cores
        self.rng = np.random.default_rng(seed)
        self.ports = 2 if build == "rx2" else 1
        self.lanes = (4 if build == "rx2" else 8) * z
        self.sync = [None] * self.ports  # timed write waiting for the next frame of a port
        self.script = ["TIMEOUT 3000000", "GOV 1"]
        self.src = [[] for _ in range(self.ports)]
        self.exp = [[] for _ in range(2)]
        self.frame_count = [0] * self.ports
        self.exp_count = [0, 0]
        self.token = [0] * self.ports
        self.auto = [True] * self.ports
        self.phase = 0
        self.harq_word = 0  # HARQ word of the last frame decided
        self.history = z <= 16
        self.init_encoder()
        self.clear_state()

    def clear_state(self):
        self.banks = [[None] * NUM_CODES for _ in range(2)]
        self.open_bank = None
        self.shadow = [[0] * 16 for _ in range(2)]
        self.active = [[0] * 16 for _ in range(2)]
        self.et = False
        if self.harq is not None:
            self.harq.reset()

    # SCRIPT
    def cmd(self, text):
        self.script.append(text)

    def note(self, text):
        self.cmd("NOTE " + text)

    def write(self, addr, data, err=0):
        self.cmd(f"W {addr:x} {data & 0xFFFFFFFF:x} {err}")

    def read(self, addr, value, mask=0xFFFFFFFF, err=0):
        self.cmd(f"R {addr:x} {value & 0xFFFFFFFF:x} {mask:x} {err}")

    def poll(self, addr, value, mask, timeout=20000):
        self.cmd(f"POLL {addr:x} {value:x} {mask:x} {timeout}")

    def idle(self, cycles):
        self.cmd(f"IDLE {cycles}")

    def hold(self, port):
        """Frames added from now on wait until release() of the same port.

        Without a hold, a frame is released where it is added to the script.
        """
        self.token[port] += 1
        self.auto[port] = False
        return self.token[port]

    def release(self, port, token=None):
        self.cmd(f"GO {port} {self.token[port] if token is None else token}")
        self.auto[port] = True
        self._sync_command(port)

    def hold_all(self, ports=None):
        """Hold the ports in order, every port by default, and return their tokens."""
        if ports is None:
            ports = range(self.ports)
        return [self.hold(port) for port in ports]

    def release_all(self, ports=None, tokens=None):
        """Release the ports in order, each with its token from hold_all() if given."""
        if ports is None:
            ports = range(self.ports)
        for n, port in enumerate(ports):
            self.release(port, None if tokens is None else tokens[n])

    def wait_sent(self, port, timeout=200000):
        self.cmd(f"WAIT_SRC {port} {self.frame_count[port]} {timeout}")

    def wait_out(self, stream, timeout=30000):
        self.cmd(f"WAIT_IDX {stream} {self.exp_count[stream]} {timeout}")

    def backpressure(self, prob=100, period=0, length=0):
        self.cmd(f"BP {prob} {period} {length}")

    def reset(self, cycles=5, during_write=None):
        if during_write:
            addr, data = during_write
            self.cmd(f"RSTW {cycles} {addr:x} {data:x}")
        else:
            self.cmd(f"RST {cycles}")
        self.phase += 1
        self.clear_state()

    def end(self, timeout=30000):
        self.cmd(f"END {timeout}")

    def set_ctrl(self, et):
        self.write(CTRL, int(et))
        self.et = et

    # CODE TABLE
    def open(self, bank):
        """Open a bank. The write must succeed, and it invalidates the bank's HARQ processes."""
        self.write(CT_WSEL, bank)
        self.open_bank = bank
        if self.harq is not None:
            self.harq.open_bank(bank)

    def close(self):
        self.write(CT_WSEL, 2)
        self.open_bank = None

    def load(self, bank, n, code, order=True, shuffle=False, absent=False):
        """Write one code into the open bank with the block writes in column order or shuffled."""
        assert self.open_bank == bank
        self.write(code_addr(n), code.rows | code.offset << 4)
        if order:
            lo = sum(code.order[i] << 4 * i for i in range(min(8, code.rows)))
            hi = sum(code.order[8 + i] << 4 * i for i in range(code.rows - 8))
            self.write(code_addr(n, 4), lo)
            self.write(code_addr(n, 8), hi)
        cells = []
        for r in range(code.rows):
            for c in range(40):
                h = int(code.shifts[r, c])
                if h >= 0:
                    cells.append((r, c, h))
                elif absent:
                    cells.append((r, c, NO_BLOCK))
        if shuffle:
            cells = [cells[i] for i in self.rng.permutation(len(cells))]
        for r, c, h in cells:
            self.write(ct_addr(n, r, c), h)
        self.banks[bank][n] = code if order else _natural_order(code)

    def entry(self, stream, index, bank, code, shorten=0, punct=False, max_iter=8, err=0):
        word = mcs_word(bank, code, shorten, punct, max_iter)
        self.write(MCS_SHADOW + 64 * stream + 4 * index, word, err)
        if not err:
            self.shadow[stream][index] = word

    def invalidate(self, stream, index):
        """Clear the entry with a zero write."""
        word = 0
        self.write(MCS_SHADOW + 64 * stream + 4 * index, word)
        self.shadow[stream][index] = word

    def commit(self, stream, wait=True):
        """Request a commit and, with wait set, poll until it has landed."""
        self.write(COMMIT, 1 << stream)
        for e in range(16):
            ent = Entry(self.shadow[stream][e])
            if ent.valid and ent.bank == self.open_bank:
                self.open_bank = None
        self.active[stream] = list(self.shadow[stream])
        if wait:
            self.poll(COMMIT_STS, 0, 1 << stream)

    # FRAMES
    def port_stream(self, port):
        return port if self.build == "rx2" else 0

    def lookup(self, stream, index):
        ent = Entry(self.active[stream][index])
        if not ent.valid:
            return None, ent
        return self.banks[ent.bank][ent.code], ent

    def llrs_for(self, code, ent, kind, ebn0):
        """Transmitted LLRs (-16 to 15) in transmitted order."""
        pos = fixed.tx_positions(code, ent.shorten, ent.punct)
        n = pos.size
        if kind == "random":
            return self.rng.integers(-16, 16, n)
        if kind == "zero":
            return np.zeros(n, np.int64)
        if kind == "saturated":
            return self.rng.choice(np.array([-16, -15, 15]), n)
        info = self.rng.integers(0, 2, code.k, dtype=np.uint8)
        info[code.k - ent.shorten:] = 0
        word = fixed.encode_batch(code, info[None, :])[0]
        bits = word[pos]
        if kind == "clean":
            llrs = np.where(bits == 1, -16, 15)
            return llrs
        rate = (code.k - ent.shorten) / n
        raw = channel.transmit(bits, ebn0, rate, self.rng)
        llrs = np.rint(np.clip(channel.SCALE * raw, -16, 15)).astype(np.int64)
        return llrs

    def frame(self, port, entry, kind="awgn", ebn0=3.0, gap=0, beat_gap=0, error=None,
              stream=None, llrs=None, pause=None, token=None, cut=None, process=0, retx=False):
        """Queue one frame on a port and its expected egress frame.

        error is None or one of early, late, keep_mid, keep_last, keep_extra,
        abort (the frame stops without TLAST after some beats). cut sets the
        number of beats sent by early and abort, drawn at random otherwise.
        pause is (beat, cycles), an idle stretch before that beat.

        In btn_fh, process and retx go into TUSER, and a frame with a good
        header is decided by the HARQ model here, so frames must be added in
        the order in which the port accepts them. An error invalidates the
        process right after the decision.
        """
        if not self.fh and (process or retx):
            raise ValueError("HARQ process and retransmission exist in btn_fh only")
        if not 0 <= process < harq.PROCESSES:
            raise ValueError(f"HARQ process {process} outside 0..{harq.PROCESSES - 1}")
        own = self.port_stream(port)
        tuser_stream = own if stream is None else stream
        code, ent = self.lookup(own, entry)
        good = tuser_stream == own and code is not None
        if code is None:
            ref = self._any_code()
            ent = Entry(mcs_word(0, 0, 0, False, 8))
        else:
            ref = code
        if llrs is None:
            llrs = self.llrs_for(ref, ent, kind, ebn0)
        n = llrs.size
        lanes = self.lanes
        beats = math.ceil(n / lanes)
        last_lanes = n - (beats - 1) * lanes
        full_keep = (1 << (lanes * 5 // 8)) - 1
        last_keep = (1 << _bytes(last_lanes * 5)) - 1
        user = tuser_stream << 4 | entry | process << 5 | int(retx) << 9

        # Beats as sent
        padded = np.concatenate([llrs, self.rng.integers(-16, 16, beats * lanes - n)])
        sent = []
        for b in range(beats):
            data = _pack(padded[b * lanes:(b + 1) * lanes])
            keep = full_keep if b < beats - 1 else last_keep
            sent.append([data, keep, b == beats - 1])
        len_err = error is not None
        if error in ("early", "abort"):
            if cut is not None and not 1 <= cut < beats:
                raise ValueError(f"a cut after {cut} beats needs a longer frame")
            stop = int(self.rng.integers(1, beats)) if cut is None else cut
        if error == "early":
            sent = sent[:stop]
            sent[-1][2] = True
        elif error == "late":
            sent[-1][2] = False
            extra = int(self.rng.integers(1, 3))
            for k in range(extra):
                sent.append([_pack(self.rng.integers(-16, 16, lanes)), full_keep, k == extra - 1])
        elif error == "keep_mid":
            b = int(self.rng.integers(0, beats - 1))
            sent[b][1] &= ~(1 << int(self.rng.integers(0, lanes * 5 // 8)))
        elif error == "keep_last":
            sent[-1][1] &= ~(1 << int(self.rng.integers(0, _bytes(last_lanes * 5))))
        elif error == "keep_extra":
            if last_keep == full_keep:
                sent[-1][1] = full_keep >> 1
            else:
                sent[-1][1] = (last_keep << 1) | 1
        elif error == "abort":
            sent = sent[:stop]
            sent[-1][2] = False

        # Source lines
        released = token is None and self.auto[port]
        if released:
            self.token[port] += 1
            self.cmd(f"GO {port} {self.token[port]}")
        token = self.token[port] if token is None else token
        index = self.frame_count[port]
        self.frame_count[port] += 1
        if released:
            self._sync_command(port)
        expect = good
        lines = [f"F {index} {self.phase} {token} {own} {int(expect)}"]
        for b, (data, keep, last) in enumerate(sent):
            g = gap if b == 0 else beat_gap
            if pause and pause[0] == b:
                g = pause[1]
            lines.append(f"B {g} {int(last)} {user:x} {keep:x} {data:x}")
        lines.append("E")
        self.src[port].extend(lines)
        if not good:
            self._sync_apply(port, index, after=True)
            return None

        # LLRs as the ingress uses them
        used = np.zeros(n, np.int64)
        for b, (data, keep, last) in enumerate(sent):
            if b >= beats:
                break
            for j in range(lanes):
                p = b * lanes + j
                if p >= n:
                    break
                first_byte, last_byte = 5 * j // 8, (5 * j + 4) // 8
                if all(keep >> x & 1 for x in range(first_byte, last_byte + 1)):
                    v = data >> 5 * j & 31
                    used[p] = v - 32 if v >= 16 else v
            if last:
                break

        frame_llrs = fixed.insert(code, used, ent.shorten, ent.punct)
        word = 0
        if self.fh:
            decision, frame_llrs = self.harq.decide(process, retx, ent.bank, ent.code,
                                                    ent.shorten, frame_llrs)
            word = decision.word()
            self.harq_word = word
            if len_err:
                self.harq.drop(process)
        self._sync_apply(port, index, after=True)
        result = fixed.decode(code, frame_llrs, ent.max_iter, self.et, ent.shorten,
                              ent.punct)
        self._expect(own, entry, result, code, ent, len_err, word)
        return result

    def _expect(self, stream, entry, result, code, ent, len_err, harq_word=None):
        """Expected egress frame. A test that replaces the expectation of the frame it has
        just added leaves harq_word out, and the frame's own decision is used."""
        if harq_word is None:
            harq_word = self.harq_word
        delivered = code.k - ent.shorten
        out_w = 16 * self.z
        beats = math.ceil(delivered / out_w)
        last_keep = (1 << _bytes(delivered - out_w * (beats - 1))) - 1
        status = (stream | entry << 1 | result.flips << 5 | result.iterations << 17
                  | int(result.parity_ok) << 21 | int(result.gov_cut) << 22
                  | int(len_err) << 23 | harq_word << 24)
        index = self.exp_count[stream]
        self.exp_count[stream] += 1
        lines = [f"X {index} {self.phase} {status:x} {beats} {last_keep:x} "
                 f"{_bits_hex(result.bits[:delivered])} {delivered}"]
        if self.history:
            for n, rec in enumerate(result.history[:-1], start=1):
                lines.append(f"H {n} {int(rec.clean)} {rec.flips} "
                             f"{_bits_hex(rec.info[:delivered])}")
        self.exp[stream].extend(lines)

    def _any_code(self):
        return codes.load_code("a", "910", self.z)

    # HARQ
    def harq_flush(self, mask, err=0):
        self.write(HARQ_FLUSH, mask, err)
        if not err:
            self.harq.flush(mask)

    def read_harq_valid(self):
        """HARQ_VALID against the model, after the frames before it have been sent."""
        self.read(HARQ_VALID, self.harq.valid_mask())

    def sync_write(self, port, addr, data, offset, waits=None, timeout=20000):
        """Write a register offset cycles from the first beat of the port's next frame.

        offset is the PREADY cycle of the write less the cycle that accepts
        the first beat, and the bench fails the test when the measured offset
        differs. The next frame() of the port is the timed one, and the command
        enters the script when that frame is released. HARQ_FLUSH and a CT_WSEL
        that opens a bank reach the HARQ model after the frame's decision for
        offset 0 and above, and before it otherwise. waits of None takes the
        wait states of the last CT_WSEL access for CT_WSEL, and 0 otherwise.
        """
        if self.sync[port] is not None:
            raise ValueError(f"port {port} already has a timed write waiting")
        if waits is None:
            waits = -1 if addr == CT_WSEL else 0
        index = self.frame_count[port]
        self.cmd(f"GATE {port} {index} 0")
        self.sync[port] = {"index": index, "addr": addr, "data": data, "offset": offset,
                           "waits": waits, "timeout": timeout, "sent": False,
                           "applied": False}
        if offset < 0:
            self._sync_apply(port, index, after=False)

    def _sync_command(self, port):
        sync = self.sync[port]
        if sync is None or sync["sent"] or self.frame_count[port] <= sync["index"]:
            return
        self.cmd(f"SYNCW {port} {sync['offset']} {sync['addr']:x} {sync['data']:x} "
                 f"{sync['waits']} {sync['timeout']}")
        sync["sent"] = True
        self._sync_done(port)

    def _sync_apply(self, port, index, after):
        sync = self.sync[port]
        if sync is None or sync["applied"] or sync["index"] != index:
            return
        if after != (sync["offset"] >= 0):
            return
        addr, data = sync["addr"], sync["data"]
        if addr == HARQ_FLUSH and self.harq is not None:
            self.harq.flush(data)
        elif addr == CT_WSEL:
            self.open_bank = data if data in (0, 1) else None
            if data in (0, 1) and self.harq is not None:
                self.harq.open_bank(data)
        sync["applied"] = True
        self._sync_done(port)

    def _sync_done(self, port):
        if self.sync[port]["sent"] and self.sync[port]["applied"]:
            self.sync[port] = None

    # ENCODER
    def init_encoder(self):
        self.enc = []
        self.cw = []
        self.enc_count = 0
        self.cw_count = 0
        self.enc_token = 0
        self.enc_auto = True

    def enc_hold(self):
        self.enc_token += 1
        self.enc_auto = False
        return self.enc_token

    def enc_release(self, token=None):
        self.cmd(f"EGO {self.enc_token if token is None else token}")
        self.enc_auto = True

    def enc_wait_sent(self, timeout=200000):
        self.cmd(f"EWAIT {self.enc_count} {timeout}")

    def cw_wait(self, timeout=30000):
        self.cmd(f"CWWAIT {self.cw_count} {timeout}")

    def enc_end(self, timeout=30000):
        self.cmd(f"EEND {timeout}")

    def enc_frame(self, entry, info=None, stream=1, error=None, gap=0, beat_gap=0, pause=None,
                  token=None):
        """Queue one encoder frame and its expected coded frame.

        error takes the same kinds as frame(). Returns the expected transmitted
        bits, or None for a frame dropped for its header.
        """
        code, ent = self.lookup(1, entry)
        good = stream == 1 and code is not None
        if code is None:
            ref = self._any_code()
            ent = Entry(mcs_word(0, 0, 0, False, 8))
        else:
            ref = code
        count = ref.k - ent.shorten
        if info is None:
            info = self.rng.integers(0, 2, count)
        info = np.asarray(info, np.int64)
        width = 16 * self.z
        beats = math.ceil(count / width)
        full_keep = (1 << (width // 8)) - 1
        last_keep = (1 << _bytes(count - width * (beats - 1))) - 1
        user = stream << 4 | entry

        # Beats as sent
        padded = np.concatenate([info, self.rng.integers(0, 2, beats * width - count)])
        sent = []
        for b in range(beats):
            sent.append([_bits_value(padded[b * width:(b + 1) * width]),
                         full_keep if b < beats - 1 else last_keep, b == beats - 1])
        if error == "keep_mid" and beats == 1:
            error = "keep_last"
        if error == "early":
            if beats < 2:
                raise ValueError("an early TLAST needs a frame of two or more beats")
            sent = sent[:int(self.rng.integers(1, beats))]
            sent[-1][2] = True
        elif error == "late":
            sent[-1][2] = False
            extra = int(self.rng.integers(1, 3))
            for k in range(extra):
                sent.append([_bits_value(self.rng.integers(0, 2, width)), full_keep,
                             k == extra - 1])
        elif error == "keep_mid":
            b = int(self.rng.integers(0, beats - 1))
            sent[b][1] &= ~(1 << int(self.rng.integers(0, width // 8)))
        elif error == "keep_last":
            sent[-1][1] &= ~(1 << int(self.rng.integers(0, _bytes(count - width * (beats - 1)))))
        elif error == "keep_extra":
            sent[-1][1] = full_keep >> 1 if last_keep == full_keep else (last_keep << 1) | 1
        elif error == "abort":
            if beats < 2:
                raise ValueError("an abort needs a frame of two or more beats")
            sent = sent[:int(self.rng.integers(1, beats))]
            sent[-1][2] = False

        # Source lines
        if token is None and self.enc_auto:
            self.enc_token += 1
            self.cmd(f"EGO {self.enc_token}")
        token = self.enc_token if token is None else token
        lines = [f"F {self.enc_count} {self.phase} {token} 1 {int(good)}"]
        self.enc_count += 1
        for b, (data, keep, last) in enumerate(sent):
            g = gap if b == 0 else beat_gap
            if pause and pause[0] == b:
                g = pause[1]
            lines.append(f"B {g} {int(last)} {user:x} {keep:x} {data:x}")
        lines.append("E")
        self.enc.extend(lines)
        if not good:
            return None

        # Bits as the encoder uses them
        used = np.zeros(count, np.int64)
        for b, (data, keep, last) in enumerate(sent):
            if b >= beats:
                break
            for j in range(min(width, count - b * width)):
                if keep >> (j // 8) & 1:
                    used[b * width + j] = data >> j & 1
            if last:
                break
        tx, _ = fixed.encode(code, used, ent.shorten, ent.punct)
        cw_user = int(error is not None) << 5 | 1 << 4 | entry
        self.cw.append(f"C {self.cw_count} {self.phase} {cw_user:x} {tx.size} {_bits_hex(tx)}")
        self.cw_count += 1
        return tx

    # STATISTICS
    def delivered_statistics(self, phase=None):
        """Counters the model gives for every expected frame (of one phase).

        Backpressure is left at 0, and a governor cut is not foreseen, so the
        result is only complete for a run with the governor disabled.
        """
        counts = stats.Statistics()
        for s in range(2):
            for line in self.exp[s]:
                if line.startswith("X "):
                    fields = line.split()
                    if phase is None or int(fields[2]) == phase:
                        status = int(fields[3], 16)
                        if self.fh:
                            counts.deliver_status(status & 0xFFFFFF, harq=status >> 24)
                        else:
                            counts.deliver_status(status)
        for line in self.cw:
            fields = line.split()
            if phase is None or int(fields[2]) == phase:
                counts.encoded(int(fields[3], 16) & 15)
        counts.snapshot()
        return counts

    def iteration_counts(self, stream, phase=None):
        """Iterations of the stream's expected frames in delivery order."""
        counts = []
        for line in self.exp[stream]:
            if line.startswith("X "):
                fields = line.split()
                if phase is None or int(fields[2]) == phase:
                    counts.append(int(fields[3], 16) >> 17 & 15)
        return counts

    # OUTPUT
    def write_files(self, folder):
        if any(sync is not None for sync in self.sync):
            raise ValueError("a timed write has no frame released after it")
        folder = Path(folder)
        folder.mkdir(parents=True, exist_ok=True)
        (folder / "script.txt").write_text("\n".join(self.script) + "\n")
        for p in range(self.ports):
            (folder / f"src{p}.txt").write_text("\n".join(self.src[p]) + "\n")
        for s in range(2):
            (folder / f"exp{s}.txt").write_text("\n".join(self.exp[s]) + "\n")
        if self.enc:
            if not any(line.startswith("EEND") for line in self.script):
                raise ValueError("encoder frames with no EEND in the script")
            (folder / "enc.txt").write_text("\n".join(self.enc) + "\n")
            (folder / "cw.txt").write_text("\n".join(self.cw) + "\n")


def _natural_order(code):
    from dataclasses import replace
    return replace(code, order=list(range(code.rows)), _cache={})


def _bytes(bits):
    """A last beat keeps every byte that holds part of the frame."""
    return -(-bits // 8)


def _pack(values):
    word = 0
    for j, v in enumerate(np.asarray(values).tolist()):
        word |= (int(v) & 31) << 5 * j
    return word


def _bits_value(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    return int.from_bytes(np.packbits(bits[::-1]).tobytes(), "big") >> (8 - bits.size % 8) % 8


def _bits_hex(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    if bits.size == 0:
        return "0"
    value = int.from_bytes(np.packbits(bits[::-1]).tobytes(), "big")
    value >>= (8 - bits.size % 8) % 8
    return f"{value:x}"
