import numpy as np

STREAMS = 2
ENTRIES = 16
FRAMES = 0
PARITY_FAIL = 1
CORRECTED = 2
GOV_CUT = 3
BACKPRESSURE = 4
ITER_BASE = 5
COUNTERS = ITER_BASE + 8
COMBINED = 13  # btn_fh, stream 0 only
COMBINED_FAIL = 14
MISS = 15
FH_COUNTERS = MISS + 1
HARQ_STREAM = 0
COUNT_MASK = 0xFFFFFFFF
WINDOWS_MASK = 0xFFFF


def unpack_status(status):
    """Fields of a 24-bit egress status word."""
    return {
        "stream": status & 1,
        "entry": status >> 1 & 15,
        "flips": status >> 5 & 0xFFF,
        "iterations": status >> 17 & 15,
        "parity_ok": bool(status >> 21 & 1),
        "gov_cut": bool(status >> 22 & 1),
        "len_err": bool(status >> 23 & 1),
    }


def unpack_harq(word):
    """Fields of the 8-bit HARQ word (egress TUSER bits 31:24)."""
    return {
        "process": word & 15,
        "combined": bool(word >> 4 & 1),
        "miss": bool(word >> 5 & 1),
        "tx_count": word >> 6 & 3,
    }


class Statistics:
    """Counters per stream and MCS entry, counted in intervals ended by snapshots."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.live = np.zeros((STREAMS, ENTRIES, FH_COUNTERS), np.int64)
        self.snap = np.zeros_like(self.live)
        self.windows = [Window(), Window()]

    def deliver(self, stream, entry, iterations, parity_ok, flips, gov_cut):
        if not 1 <= iterations <= 8:
            raise ValueError("a delivered frame runs 1 to 8 iterations")
        row = self.live[stream, entry]
        row[FRAMES] += 1
        row[PARITY_FAIL] += not parity_ok
        row[CORRECTED] += flips
        row[GOV_CUT] += gov_cut
        row[ITER_BASE + iterations - 1] += 1

    def deliver_status(self, status, harq=None):
        """Count one delivered frame. Returns True when it completes a window."""
        fields = unpack_status(status)
        stream = fields["stream"]
        self.deliver(stream, fields["entry"], fields["iterations"],
                     fields["parity_ok"], fields["flips"], fields["gov_cut"])
        if stream != HARQ_STREAM:
            harq = None

        if harq is not None:
            decision = unpack_harq(harq)
            row = self.live[stream, fields["entry"]]
            row[COMBINED] += decision["combined"]
            row[COMBINED_FAIL] += decision["combined"] and not fields["parity_ok"]
            row[MISS] += decision["miss"]

        return self.windows[stream].deliver(fields["iterations"], harq)

    def encoded(self, entry):
        """A frame of the transmit stream counts in FRAMES only."""
        self.live[1, entry, FRAMES] += 1

    def backpressure(self, stream, entry, cycles):
        self.live[stream, entry, BACKPRESSURE] += cycles

    def snapshot(self):
        """End the interval: its counts become readable and counting restarts from 0."""
        self.snap = self.live.copy()
        self.live[:] = 0

    def read(self, stream, entry, counter):
        return int(self.snap[stream, entry, counter]) & COUNT_MASK


class Window:
    """Windowed mean iteration count of one stream."""

    def __init__(self, log2n=6):
        self.mean = 0
        self.windows = 0
        self.configure(log2n)

    def configure(self, log2n):
        if not 0 <= log2n <= 12:
            raise ValueError("LOG2N must be 0 to 12")
        self.log2n = log2n
        self.total = 0
        self.count = 0

    def deliver(self, iterations, harq=None):
        # Combined frames stay out of the mean and the frame count
        if harq is not None and unpack_harq(harq)["combined"]:
            return False
        self.total += iterations
        self.count += 1
        if self.count == 1 << self.log2n:
            self.mean = (256 * self.total) >> self.log2n
            self.windows = (self.windows + 1) & WINDOWS_MASK
            self.total = 0
            self.count = 0
            return True
        return False

    @property
    def value(self):
        """WIN_MEAN register value."""
        return self.mean | self.windows << 16
