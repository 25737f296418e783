from dataclasses import dataclass, field

import numpy as np

LLR_MAX = 15
APP_MAX = 127
MAG_MAX = 31
MAX_ITER = 8
PUNCT_COLS = 2


# RATE MATCHING

def _check_rate_matching(code, shorten, punct):
    if shorten % 8 or not 0 <= shorten <= 16 * code.z:
        raise ValueError(f"shortening {shorten} is not a multiple of 8 in 0..16Z")
    return PUNCT_COLS * code.z if punct else 0


def tx_positions(code, shorten=0, punct=False):
    """Frame positions of the transmitted LLRs, in transmitted order.

    Positions P to K - S - 1 followed by K to 40Z - 1 (N = 40Z - S - P).
    """
    p = _check_rate_matching(code, shorten, punct)
    return np.concatenate([np.arange(p, code.k - shorten),
                           np.arange(code.k, code.n)])


def saturate_llrs(llrs):
    """Replace -16 by -15, rejecting values outside the 5-bit range."""
    llrs = np.asarray(llrs, dtype=np.int64)
    if np.any((llrs < -16) | (llrs > LLR_MAX)):
        raise ValueError("LLR outside -16..15")
    return np.maximum(llrs, -LLR_MAX)


def insert(code, tx_llrs, shorten=0, punct=False, pad=False):
    """Build the 40Z frame LLRs from the transmitted ones.

    Inputs are saturated (-16 becomes -15), shortened positions get +15 and
    punctured positions 0. With pad set, a short input is filled with 0 and a
    long one truncated (the ingress length-error rule); otherwise the length
    must be exactly N.
    """
    pos = tx_positions(code, shorten, punct)
    tx = saturate_llrs(tx_llrs).ravel()
    if tx.size != pos.size:
        if not pad:
            raise ValueError(f"expected {pos.size} LLRs, got {tx.size}")
        tx = np.concatenate([tx, np.zeros(max(0, pos.size - tx.size), np.int64)])
        tx = tx[:pos.size]
    frame = np.zeros(code.n, dtype=np.int64)
    frame[code.k - shorten:code.k] = LLR_MAX
    frame[pos] = tx
    return frame


# DECODER

@dataclass
class IterationRecord:
    """State after one iteration."""

    info: np.ndarray  # K hard decisions
    clean: bool
    flips: int  # flipped-bit count if the frame stopped here
    word: np.ndarray  # 40Z hard decisions
    passed: bool  # every layer passed
    flipped: bool  # some hard decision changed


@dataclass
class DecodeResult:
    """Outcome of one frame, with the state after every iteration run."""

    bits: np.ndarray  # K information hard decisions
    iterations: int
    parity_ok: bool
    flips: int
    gov_cut: bool
    word: np.ndarray  # 40Z hard decisions
    max_iter: int
    shorten: int
    punct: bool
    history: list = field(default_factory=list)

    @property
    def delivered(self):
        """Information bits 0 to K - S - 1, as the egress carries them."""
        return self.bits[:self.bits.size - self.shorten]

    def stop_at(self, iterations):
        """Expected result had the frame stopped after the given iteration.

        Any count from 1 to len(history) can be asked for. The governor-cut
        flag follows the status rule for that count.
        """
        if not 1 <= iterations <= len(self.history):
            raise ValueError(f"no record for iteration {iterations}")
        rec = self.history[iterations - 1]
        return DecodeResult(
            bits=rec.info, iterations=iterations, parity_ok=rec.clean,
            flips=rec.flips,
            gov_cut=iterations < self.max_iter and not rec.clean,
            word=rec.word, max_iter=self.max_iter, shorten=self.shorten,
            punct=self.punct, history=self.history[:iterations])


def _row_tables(code):
    """Gather indices (w, Z) and block count per row, cached on the code."""
    if "rows" not in code._cache:
        z = code.z
        checks = np.arange(z)
        tables = []
        for r in range(code.rows):
            cols, shifts = code.blocks(r)
            tables.append(cols[:, None] * z + (checks[None, :] + shifts[:, None]) % z)
        code._cache["rows"] = tables
    return code._cache["rows"]


def _limit_at(limit, iteration):
    if limit is None:
        return MAX_ITER
    if np.isscalar(limit):
        return int(limit)
    limit = list(limit)
    return int(limit[min(iteration, len(limit)) - 1])


def layer_update(app, r_old, gather, offset):
    """One layer of offset min-sum on a batch, in place.

    app is (F, 40Z) int16, r_old the layer's (F, w, Z) stored messages, gather
    the layer's (w, Z) bit indices. Returns the new messages, the per-frame
    layer-pass flag and the per-frame flip flag.
    """
    a = app[:, gather]
    q = np.clip(a - r_old, -APP_MAX, APP_MAX)
    mag = np.minimum(np.abs(q), MAG_MAX)
    sign = q < 0

    # Two minima and index
    idx = np.argmin(mag, axis=1)
    min1 = np.take_along_axis(mag, idx[:, None, :], axis=1)[:, 0, :]
    rest = mag.copy()
    np.put_along_axis(rest, idx[:, None, :], APP_MAX, axis=1)
    min2 = np.minimum(rest.min(axis=1), MAG_MAX)
    m1 = np.maximum(min1 - offset, 0)
    m2 = np.maximum(min2 - offset, 0)

    # New messages and APP
    product = (np.count_nonzero(sign, axis=1) & 1).astype(bool)
    at_idx = np.arange(gather.shape[0])[None, :, None] == idx[:, None, :]
    r_mag = np.where(at_idx, m2[:, None, :], m1[:, None, :])
    r_new = np.where(product[:, None, :] ^ sign, -r_mag, r_mag).astype(np.int16)
    a_new = np.clip(q + r_new, -APP_MAX, APP_MAX).astype(np.int16)
    app[:, gather] = a_new

    # Syndrome and flips
    hard = a < 0
    parity = (np.count_nonzero(hard, axis=1) & 1).astype(bool)
    erased = np.any(a == 0, axis=1)
    passed = ~np.any(parity | erased, axis=1)
    flipped = np.any((a_new < 0) != hard, axis=(1, 2))
    return r_new, passed, flipped


def decode_batch(code, frames, max_iter=MAX_ITER, early_term=True, limit=None,
                 offset=None, record=False):
    """Decode a batch of frames (F, 40Z) sharing one setting.

    Returns a dict of arrays: iterations, parity_ok, words (F, 40Z uint8) and,
    with record set, history[f] as a list of (words, clean, passed, flipped)
    per iteration. offset overrides the code's own offset.
    """
    if not 1 <= max_iter <= MAX_ITER:
        raise ValueError("max_iter must be 1 to 8")
    frames = np.atleast_2d(frames)
    if np.any(np.abs(frames) > LLR_MAX):
        raise ValueError("frame LLRs must be in -15..15")
    offset = code.offset if offset is None else offset
    count = frames.shape[0]
    tables = _row_tables(code)
    app = frames.astype(np.int16)
    messages = [np.zeros((count, t.shape[0], code.z), np.int16) for t in tables]
    active = np.arange(count)
    iterations = np.zeros(count, np.int64)
    parity_ok = np.zeros(count, bool)
    words = np.zeros((count, code.n), np.uint8)
    history = [[] for _ in range(count)] if record else None

    for n in range(1, max_iter + 1):
        passed = np.ones(active.size, bool)
        flipped = np.zeros(active.size, bool)
        for r in code.order:
            messages[r], layer_passed, layer_flipped = layer_update(
                app, messages[r], tables[r], offset)
            passed &= layer_passed
            flipped |= layer_flipped
        clean = passed & ~flipped

        if record:
            hard = (app < 0).astype(np.uint8)
            for j, f in enumerate(active):
                history[f].append((hard[j], bool(clean[j]), bool(passed[j]),
                                   bool(flipped[j])))

        # Iteration boundary
        cap = min(max_iter, max(2, _limit_at(limit, n)))
        stop = (clean & early_term) | (n >= cap)
        done = active[stop]
        iterations[done] = n
        parity_ok[done] = clean[stop]
        words[done] = app[stop] < 0
        keep = ~stop
        active = active[keep]
        if active.size == 0:
            break
        app = app[keep]
        messages = [m[keep] for m in messages]

    out = {"iterations": iterations, "parity_ok": parity_ok, "words": words}
    if record:
        out["history"] = history
    return out


def flip_count(code, frame_llrs, word, shorten=0, punct=False):
    """Positions P to K - S - 1 whose decoded bit differs from the channel."""
    p = _check_rate_matching(code, shorten, punct)
    span = slice(p, code.k - shorten)
    channel = np.asarray(frame_llrs)[span] < 0
    return int(np.count_nonzero(np.asarray(word)[span].astype(bool) != channel))


def decode(code, frame_llrs, max_iter=MAX_ITER, early_term=True, shorten=0,
           punct=False, limit=None, check=True):
    """Decode one frame of 40Z LLRs (after insertion) bit-exactly.

    limit is the stream's iteration limit, either one int or a list giving the
    limit seen at each iteration boundary (the last entry holds after the list
    ends). None means 8. With check set, a parity-satisfied word is checked
    against H over GF(2).
    """
    frame = saturate_llrs(frame_llrs)
    if frame.shape != (code.n,):
        raise ValueError(f"frame must hold {code.n} LLRs")
    _check_rate_matching(code, shorten, punct)
    raw = decode_batch(code, frame[None, :], max_iter, early_term, limit,
                       record=True)

    history = []
    for word, clean, passed, flipped in raw["history"][0]:
        history.append(IterationRecord(
            info=word[:code.k].copy(), clean=clean,
            flips=flip_count(code, frame, word, shorten, punct), word=word.copy(),
            passed=passed, flipped=flipped))
    final = history[-1]
    iterations = int(raw["iterations"][0])
    parity_ok = bool(raw["parity_ok"][0])
    if check and parity_ok:
        from .gf2 import check_codeword
        if not check_codeword(code, final.word):
            raise AssertionError("parity-satisfied decode is not a codeword")
    return DecodeResult(
        bits=final.info, iterations=iterations, parity_ok=parity_ok,
        flips=final.flips, gov_cut=iterations < max_iter and not parity_ok,
        word=final.word, max_iter=max_iter, shorten=shorten, punct=punct,
        history=history)


# ENCODER

def encode_batch(code, info):
    """Codewords (F, 40Z) uint8 for full information words (F, K)."""
    info = np.atleast_2d(np.asarray(info, dtype=np.uint8)) & 1
    count, z, m = info.shape[0], code.z, code.rows
    kc = code.info_cols
    if info.shape[1] != code.k:
        raise ValueError(f"expected {code.k} information bits")
    blocks = info.reshape(count, kc, z)

    # Row sums of the information part
    sums = np.zeros((count, m, z), np.uint8)
    checks = np.arange(z)
    for r in range(m):
        for c in range(kc):
            h = code.shifts[r, c]
            if h >= 0:
                sums[:, r] ^= blocks[:, c, (checks + h) % z]

    # Staircase back-substitution
    parity = np.zeros((count, m, z), np.uint8)
    for r in range(m):
        acc = sums[:, r].copy()
        if r > 0:
            h = code.shifts[r, kc + r - 1]
            if h >= 0:
                acc ^= parity[:, r - 1, (checks + h) % z]
        h = code.shifts[r, kc + r]
        if h < 0:
            raise ValueError(f"parity column {r} has no diagonal block")
        parity[:, r, (checks + h) % z] = acc
    return np.concatenate([info, parity.reshape(count, m * z)], axis=1)


def encode(code, info_bits, shorten=0, punct=False, check=True):
    """Encode K - S information bits.

    Returns the N transmitted bits in transmitted order and the full 40Z
    codeword (shortened bits are 0). With check set, the codeword is checked
    against H over GF(2).
    """
    _check_rate_matching(code, shorten, punct)
    info_bits = np.asarray(info_bits, dtype=np.uint8).ravel()
    if info_bits.size != code.k - shorten:
        raise ValueError(f"expected {code.k - shorten} information bits")
    info = np.concatenate([info_bits, np.zeros(shorten, np.uint8)])
    word = encode_batch(code, info[None, :])[0]
    if check:
        from .gf2 import check_codeword
        if not check_codeword(code, word):
            raise AssertionError("encoder output is not a codeword")
    return word[tx_positions(code, shorten, punct)], word
