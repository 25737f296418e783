import numpy as np

from .fixed import LLR_MAX, encode_batch

SCALE = 2.0  # integer LLR steps per natural-log unit


def sigma(ebn0_db, rate):
    """Noise standard deviation per real dimension for unit-energy BPSK."""
    return np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))


def transmit(words, ebn0_db, rate, rng):
    """Channel LLRs 2y / sigma^2 of codewords sent as BPSK (bit 0 is +1)."""
    s = sigma(ebn0_db, rate)
    y = 1.0 - 2.0 * np.asarray(words, dtype=np.float64)
    y = y + s * rng.standard_normal(y.shape)
    return 2.0 * y / s ** 2


def quantize(llrs, scale=SCALE):
    """round(clip(scale * LLR)) to -15..15."""
    return np.rint(np.clip(scale * np.asarray(llrs), -LLR_MAX, LLR_MAX)).astype(np.int64)


def frames(code, count, ebn0_db, seed, scale=SCALE):
    """Random codewords and their channel LLRs on a fixed seed.

    Returns (words, float LLRs, quantized LLRs), each (count, 40Z). The rate
    used for Eb/N0 is K / 40Z.
    """
    rng = np.random.default_rng(seed)
    info = rng.integers(0, 2, size=(count, code.k), dtype=np.uint8)
    words = encode_batch(code, info)
    llrs = transmit(words, ebn0_db, code.k / code.n, rng)
    return words, llrs, quantize(llrs, scale)
