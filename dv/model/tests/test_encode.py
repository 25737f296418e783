import numpy as np
import pytest

from btn_model import fixed, gf2, load_code
from btn_model.codes import Code
from test_codes import CODES


@pytest.mark.parametrize("family,rate", CODES)
@pytest.mark.parametrize("z", (64, 16, 4))
def test_encoder_outputs_are_codewords(family, rate, z):
    code = load_code(family, rate, z)
    rng = np.random.default_rng(z)
    for shorten, punct in ((0, False), (0, True), (8, False), (16 * z, True), (40, True)):
        info = rng.integers(0, 2, code.k - shorten)
        tx, word = fixed.encode(code, info, shorten, punct)
        assert gf2.check_codeword(code, word)
        assert np.all(code.expand_h().astype(np.int64) @ word % 2 == 0)
        assert np.array_equal(word[:code.k - shorten], info)
        assert not word[code.k - shorten:code.k].any()
        assert tx.size == 40 * z - shorten - (2 * z if punct else 0)
        assert np.array_equal(tx, word[fixed.tx_positions(code, shorten, punct)])


def test_check_detects_single_error():
    code = load_code("a", "910", 16)
    _, word = fixed.encode(code, np.ones(code.k, np.uint8))
    for position in (0, code.k, code.n - 1):
        bad = word.copy()
        bad[position] ^= 1
        assert not gf2.check_codeword(code, bad)


def test_wrong_length_rejected():
    code = load_code("a", "34", 4)
    with pytest.raises(ValueError):
        fixed.encode(code, np.zeros(code.k - 7, np.uint8), shorten=8)


@pytest.mark.parametrize("z", (64, 4))
def test_staircase_with_nonzero_shifts(z):
    base = load_code("a", "78", z)
    shifts = base.shifts.copy()
    rng = np.random.default_rng(17)
    stair = shifts[:, base.info_cols:]
    stair[stair >= 0] = rng.integers(0, z, np.count_nonzero(stair >= 0))
    code = Code(z=z, rows=base.rows, shifts=shifts, order=base.order, offset=1)
    code.validate()
    for shorten, punct in ((0, False), (16 * z, True)):
        tx, word = fixed.encode(code, rng.integers(0, 2, code.k - shorten), shorten, punct)
        assert gf2.check_codeword(code, word)
        frame = fixed.insert(code, np.where(tx == 0, 15, -15), shorten, punct)
        result = fixed.decode(code, frame, 8, True, shorten, punct)
        assert result.parity_ok and np.array_equal(result.word, word)


def test_missing_diagonal_block_rejected():
    base = load_code("a", "910", 4)
    shifts = base.shifts.copy()
    shifts[2, base.info_cols + 2] = -1
    code = Code(z=4, rows=4, shifts=shifts, order=base.order, offset=1)
    with pytest.raises(ValueError):
        fixed.encode(code, np.zeros(code.k, np.uint8))
