import galois
import numpy as np

GF2 = galois.GF(2)


def parity_matrix(code):
    """Expanded H as a GF(2) array, cached on the code."""
    if "gf2_h" not in code._cache:
        code._cache["gf2_h"] = GF2(code.expand_h())
    return code._cache["gf2_h"]


def syndrome(code, words):
    """Syndrome of one word (40Z) or of a batch (F, 40Z)."""
    words = GF2(np.asarray(words, dtype=np.uint8) & 1)
    h = parity_matrix(code)
    if words.ndim == 1:
        return h @ words
    return (h @ words.T).T


def check_codeword(code, word):
    """True when the word satisfies every check of the expanded H."""
    return not np.any(syndrome(code, word))
