import time

import numpy as np
import pytest

from btn_model import fixed, gf2, load_code
from btn_model.codes import Code
from test_codes import CODES


def noiseless(code, word):
    return np.where(np.asarray(word) == 0, 15, -15)


def reference_decode(code, frame, max_iter, early_term, limit=8):
    """Check-by-check decoder written straight from the decoding rules."""
    z = code.z
    app = [int(v) for v in frame]
    stored = {}
    records = []
    for n in range(1, max_iter + 1):
        passed, flipped = True, False
        for r in code.order:
            cols, shifts = code.blocks(r)
            for i in range(z):
                bits = [int(c) * z + (i + int(h)) % z for c, h in zip(cols, shifts)]
                a = [app[b] for b in bits]
                old = [stored.get((r, i, k), 0) for k in range(len(bits))]
                q = [max(-127, min(127, a[k] - old[k])) for k in range(len(bits))]
                m = [min(abs(v), 31) for v in q]
                s = [1 if v < 0 else 0 for v in q]
                min1 = min(m)
                idx = m.index(min1)
                min2 = min([m[k] for k in range(len(m)) if k != idx], default=31)
                m1, m2 = max(min1 - code.offset, 0), max(min2 - code.offset, 0)
                product = sum(s) % 2
                if sum(1 for v in a if v < 0) % 2 or 0 in a:
                    passed = False
                for k, b in enumerate(bits):
                    mag = m2 if k == idx else m1
                    new = -mag if product ^ s[k] else mag
                    stored[(r, i, k)] = new
                    app[b] = max(-127, min(127, q[k] + new))
                    if (app[b] < 0) != (a[k] < 0):
                        flipped = True
        clean = passed and not flipped
        records.append(([1 if v < 0 else 0 for v in app], clean))
        if (early_term and clean) or n >= min(max_iter, max(2, limit)):
            break
    return records


@pytest.mark.parametrize("family,rate", [("a", "34"), ("w3", "910"), ("b", "78"), ("sparse", "34")])
@pytest.mark.parametrize("early_term", (True, False))
def test_matches_check_by_check_reference(family, rate, early_term):
    code = load_code(family, rate, 4)
    rng = np.random.default_rng(11)
    for _ in range(4):
        _, word = fixed.encode(code, rng.integers(0, 2, code.k))
        frame = np.clip(noiseless(code, word) // 3 + rng.integers(-9, 10, code.n), -15, 15)
        result = fixed.decode(code, frame, 8, early_term)
        expected = reference_decode(code, frame, 8, early_term)
        assert len(result.history) == len(expected) == result.iterations
        for record, (word_ref, clean_ref) in zip(result.history, expected):
            assert np.array_equal(record.word, word_ref)
            assert record.clean == clean_ref


def tiny_code():
    shifts = np.full((4, 40), -1)
    shifts[0, [0, 5, 36]] = [1, 3, 0]
    for j in range(4):
        shifts[j, 36 + j] = 0
        if j < 3:
            shifts[j + 1, 36 + j] = 0
    shifts[1:, 0] = [0, 2, 3]
    code = Code(z=4, rows=4, shifts=shifts, order=[0, 1, 2, 3], offset=1)
    code.validate()
    return code


def test_hand_worked_layer_update():
    # Row 0 of a Z = 4 code: columns 0, 5 and 36 with shifts 1, 3 and 0.
    code = tiny_code()
    gather = fixed._row_tables(code)[0]
    assert gather.tolist() == [[1, 2, 3, 0], [23, 20, 21, 22], [144, 145, 146, 147]]

    app = np.zeros((1, 160), np.int16)
    app[0, 0:4] = [10, -3, 0, 7]
    app[0, 20:24] = [-20, 4, 2, -1]
    app[0, 144:148] = [5, 120, -9, 30]
    r_old = np.array([[[2, -5, 0, 1], [0, 3, -31, 11], [-10, -20, 6, 0]]], np.int16)
    r_new, passed, flipped = fixed.layer_update(app, r_old, gather, 1)

    # check 0 gives a negative zero, check 1 saturates Q to 127, check 3 ties
    assert r_new[0].tolist() == [[0, -22, -14, -8], [-4, 4, -6, 8], [0, -4, 6, -8]]
    assert app[0, 0:4].tolist() == [1, -5, -17, -7]
    assert app[0, 20:24].tolist() == [-19, 29, -1, -5]
    assert app[0, 144:148].tolist() == [15, 123, -9, 22]
    assert not passed[0] and flipped[0]


def test_single_block_row_uses_min2_of_31():
    gather = np.array([[0, 1, 2, 3]])
    app = np.array([[-6, 40, 0, -31] + [0] * 156], np.int16)
    r_new, passed, flipped = fixed.layer_update(app, np.zeros((1, 1, 4), np.int16), gather, 1)
    assert r_new[0, 0].tolist() == [30, 30, 30, 30]
    assert app[0, :4].tolist() == [24, 70, 30, -1]
    assert not passed[0] and flipped[0]


@pytest.mark.parametrize("family,rate", CODES)
@pytest.mark.parametrize("z", (64, 4))
def test_noiseless_codeword_in_one_iteration(family, rate, z):
    code = load_code(family, rate, z)
    rng = np.random.default_rng(3)
    for shorten in (0, 16 * z):
        tx, word = fixed.encode(code, rng.integers(0, 2, code.k - shorten), shorten)
        frame = fixed.insert(code, noiseless(code, tx), shorten)
        result = fixed.decode(code, frame, 8, True, shorten)
        assert result.iterations == 1 and result.parity_ok and not result.gov_cut
        assert np.array_equal(result.word, word) and result.flips == 0
        assert np.array_equal(result.delivered, word[:code.k - shorten])
        assert gf2.check_codeword(code, result.word)


def test_punctured_noiseless_needs_two_iterations():
    # The punctured zeros are erasures, so the first iteration fails its checks.
    code = load_code("a", "910", 64)
    tx, word = fixed.encode(code, np.random.default_rng(4).integers(0, 2, code.k), 0, True)
    result = fixed.decode(code, fixed.insert(code, noiseless(code, tx), 0, True), 8, True, 0, True)
    assert result.iterations == 2 and result.parity_ok
    assert not result.history[0].passed and np.array_equal(result.word, word)


@pytest.mark.parametrize("family,rate", CODES)
@pytest.mark.parametrize("early_term", (True, False))
def test_erasure_frame_runs_to_cap(family, rate, early_term):
    code = load_code(family, rate, 16)
    for max_iter in (1, 2, 8):
        result = fixed.decode(code, np.zeros(code.n, int), max_iter, early_term)
        assert result.iterations == max_iter and not result.parity_ok
        assert not result.gov_cut
        assert all(not rec.clean for rec in result.history)


@pytest.mark.parametrize("family,rate", CODES)
def test_saturated_random_signs_run_to_cap(family, rate):
    code = load_code(family, rate, 64)
    rng = np.random.default_rng(5)
    for _ in range(3):
        frame = np.where(rng.integers(0, 2, code.n) == 1, -16, 15)
        result = fixed.decode(code, frame, 8, True)
        assert result.iterations == 8 and not result.parity_ok


def test_cap_and_governor_cut_with_moving_limit():
    code = load_code("a", "34", 16)
    erased = np.zeros(code.n, int)
    cases = [
        # (max_iter, limit, iterations, gov_cut)
        (8, None, 8, False),
        (8, 5, 5, True),
        (8, 1, 2, True),
        (8, [8, 8, 8, 8, 8, 2], 6, True),
        (8, [8, 2, 8], 2, True),
        (8, [3, 8], 8, False),
        (1, 1, 1, False),
        (6, [7, 7, 7, 7, 7, 7], 6, False),
        (4, [8, 8, 3, 3], 3, True),
        (4, [8, 8, 8, 3], 4, False),
        (5, [8, 8, 8, 3], 4, True),
    ]
    for max_iter, limit, iterations, gov_cut in cases:
        result = fixed.decode(code, erased, max_iter, True, limit=limit)
        assert (result.iterations, result.gov_cut) == (iterations, gov_cut), (max_iter, limit)
        assert not result.parity_ok

    # A clean frame stopped by the limit is no cut.
    tx, _ = fixed.encode(code, np.zeros(code.k, np.uint8))
    result = fixed.decode(code, noiseless(code, tx), 8, False, limit=[8, 8, 3])
    assert result.iterations == 3 and result.parity_ok and not result.gov_cut


def test_stop_at_follows_history():
    code = load_code("a", "910", 64)
    rng = np.random.default_rng(8)
    tx, word = fixed.encode(code, rng.integers(0, 2, code.k))
    frame = np.clip(noiseless(code, tx) // 5 + rng.integers(-6, 7, code.n), -15, 15)
    result = fixed.decode(code, frame, 8, False)
    assert len(result.history) == 8
    for n in range(1, 9):
        expected = result.stop_at(n)
        record = result.history[n - 1]
        assert expected.iterations == n and expected.parity_ok == record.clean
        assert expected.gov_cut == (n < 8 and not record.clean)
        assert np.array_equal(expected.bits, record.word[:code.k])
        assert expected.flips == fixed.flip_count(code, frame, record.word)
    last = result.stop_at(8)
    assert np.array_equal(last.bits, result.bits) and last.flips == result.flips


def test_flip_count_range():
    code = load_code("a", "78", 16)
    k, z = code.k, code.z
    shorten = 40
    frame = np.full(code.n, 15)
    frame[k - shorten:k] = 15
    word = np.ones(code.n, np.uint8)
    assert fixed.flip_count(code, frame, word, shorten, False) == k - shorten
    assert fixed.flip_count(code, frame, word, shorten, True) == k - shorten - 2 * z

    # Five weak wrong signs in range, three in parity, punctured ones outside.
    rng = np.random.default_rng(9)
    tx, word = fixed.encode(code, rng.integers(0, 2, k - shorten), shorten, True)
    frame = fixed.insert(code, noiseless(code, tx), shorten, True)
    for position in (2 * z + 1, 2 * z + 50, 100, 200, k - shorten - 1, k, k + 7, code.n - 1):
        frame[position] = 1 if word[position] else -1
    result = fixed.decode(code, frame, 8, True, shorten, True)
    assert result.parity_ok and np.array_equal(result.word, word)
    assert word[:2 * z].any()
    assert result.flips == 5


def test_batch_matches_single():
    code = load_code("b", "910", 64)
    rng = np.random.default_rng(12)
    frames = []
    for _ in range(6):
        tx, _ = fixed.encode(code, rng.integers(0, 2, code.k))
        frames.append(np.clip(noiseless(code, tx) // 4 + rng.integers(-7, 8, code.n), -15, 15))
    batch = fixed.decode_batch(code, np.array(frames), 8, True)
    for j, frame in enumerate(frames):
        single = fixed.decode(code, frame, 8, True)
        assert single.iterations == batch["iterations"][j]
        assert single.parity_ok == batch["parity_ok"][j]
        assert np.array_equal(single.word, batch["words"][j])


def test_decode_speed():
    code = load_code("a", "910", 64)
    rng = np.random.default_rng(13)
    frame = rng.integers(-15, 16, code.n)
    fixed.decode(code, frame, 8, False)
    best = min(_timed(lambda: fixed.decode(code, frame, 8, False)) for _ in range(3))
    assert best < 0.05


def _timed(call):
    start = time.perf_counter()
    call()
    return time.perf_counter() - start
