from dataclasses import dataclass

import numpy as np

from .codes import NUM_COLS
from .fixed import LLR_MAX, saturate_llrs

PROCESSES = 16
TX_COUNT_MAX = 3
BANKS = 2


def combine(stored, new):
    """sat(stored + new) to -15..+15, element-wise."""
    total = np.asarray(stored, np.int64) + np.asarray(new, np.int64)
    return np.clip(total, -LLR_MAX, LLR_MAX)


@dataclass
class Status:
    """HARQ decision of one frame, as the egress TUSER carries it."""

    process: int
    combined: bool
    miss: bool
    tx_count: int

    def word(self):
        """Egress TUSER bits 31:24."""
        return (self.process | int(self.combined) << 4 | int(self.miss) << 5
                | self.tx_count << 6)


class HarqState:
    """Process state of the receive stream, updated in the order of the hardware."""

    def __init__(self, z):
        self.z = z
        self.stored = np.zeros((PROCESSES, NUM_COLS * z), np.int64)
        self.reset()

    def reset(self):
        """Every process invalid. The stored LLRs are kept but never read again."""
        self.valid = [False] * PROCESSES
        self.identity = [None] * PROCESSES  # (bank, code, shorten)
        self.tx_count = [0] * PROCESSES

    def _check_process(self, process):
        if not 0 <= process < PROCESSES:
            raise ValueError(f"process {process} outside 0..{PROCESSES - 1}")

    # DECISION
    def decide(self, process, retx, bank, code, shorten, llrs):
        """Decide a frame at header acceptance and store what the decoder gets.

        Returns (Status, decoder LLRs). llrs are the 40Z codeword-domain LLRs
        as fixed.insert builds them.
        """
        self._check_process(process)
        new = saturate_llrs(llrs)
        if new.shape != (NUM_COLS * self.z,):
            raise ValueError(f"a frame holds {NUM_COLS * self.z} LLRs")
        identity = (int(bank), int(code), int(shorten))

        if retx and self.valid[process] and self.identity[process] == identity:
            out = combine(self.stored[process], new)
            self.tx_count[process] = min(self.tx_count[process] + 1, TX_COUNT_MAX)
            status = Status(process, True, False, self.tx_count[process])
        else:
            out = new
            self.valid[process] = True
            self.identity[process] = identity
            self.tx_count[process] = 1
            status = Status(process, False, bool(retx), 1)

        self.stored[process] = out
        return status, out.copy()

    # INVALIDATION
    def drop(self, process):
        """Length error or abort of the process's frame."""
        self._check_process(process)
        self.valid[process] = False

    def flush(self, mask):
        """HARQ_FLUSH write."""
        if not 0 <= mask < 1 << PROCESSES:
            raise ValueError("HARQ_FLUSH takes bits 15:0 only")
        for p in range(PROCESSES):
            if mask >> p & 1:
                self.valid[p] = False

    def open_bank(self, bank):
        """CT_WSEL write that opens a bank, after any decision of the same cycle."""
        if bank not in range(BANKS):
            raise ValueError("only bank 0 or 1 can be opened")
        for p in range(PROCESSES):
            if self.identity[p] is not None and self.identity[p][0] == bank:
                self.valid[p] = False

    def valid_mask(self):
        """HARQ_VALID value."""
        return sum(1 << p for p in range(PROCESSES) if self.valid[p])
