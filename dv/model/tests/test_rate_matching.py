import numpy as np
import pytest

from btn_model import fixed, load_code


def test_positions_at_z4():
    code = load_code("a", "910", 4)  # K = 144, 40Z = 160
    assert fixed.tx_positions(code).tolist() == list(range(160))
    assert fixed.tx_positions(code, 8, False).tolist() == list(range(136)) + list(range(144, 160))
    assert fixed.tx_positions(code, 64, True).tolist() == list(range(8, 80)) + list(range(144, 160))


def test_insert_values():
    code = load_code("a", "34", 4)  # K = 120
    shorten = 16
    positions = fixed.tx_positions(code, shorten, True)
    tx = np.arange(positions.size) % 32 - 16
    frame = fixed.insert(code, tx, shorten, True)
    assert frame.size == 160
    assert np.all(frame[:8] == 0)
    assert np.all(frame[104:120] == 15)
    assert np.array_equal(frame[positions], np.maximum(tx, -15))
    assert frame.min() == -15 and (tx == -16).any()


def test_insert_length():
    code = load_code("a", "34", 4)
    n = fixed.tx_positions(code, 8, False).size
    with pytest.raises(ValueError):
        fixed.insert(code, np.ones(n - 8, int), 8)
    short = fixed.insert(code, np.ones(n - 8, int), 8, pad=True)
    long = fixed.insert(code, np.ones(n + 8, int), 8, pad=True)
    assert np.count_nonzero(short == 1) == n - 8
    assert np.array_equal(long, fixed.insert(code, np.ones(n, int), 8))


@pytest.mark.parametrize("shorten", (-8, 4, 72))
def test_bad_shortening(shorten):
    code = load_code("a", "34", 4)
    with pytest.raises(ValueError):
        fixed.tx_positions(code, shorten)


def test_out_of_range_llr():
    code = load_code("a", "34", 4)
    with pytest.raises(ValueError):
        fixed.insert(code, np.full(160, 16), 0)
