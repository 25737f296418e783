import numpy as np
import pytest

from btn_model import channel, fixed, harq, load_code

Z = 4
N = 40 * Z


def frame(seed):
    return np.random.default_rng(seed).integers(-15, 16, N)


def fresh(state, process=0, bank=0, code=1, shorten=0, seed=0):
    return state.decide(process, False, bank, code, shorten, frame(seed))


def retransmit(state, process=0, bank=0, code=1, shorten=0, seed=1):
    new = frame(seed)
    status, out = state.decide(process, True, bank, code, shorten, new)
    return status, out, new


def is_miss(status, out, new, process=0):
    return status == harq.Status(process, False, True, 1) and np.array_equal(out, new)


# STATUS WORD
def test_status_word_layout():
    assert harq.Status(0, False, False, 1).word() == 0x40
    assert harq.Status(5, True, False, 2).word() == 0x95
    assert harq.Status(15, False, True, 1).word() == 0x6F
    assert harq.Status(9, True, False, 3).word() == 0xD9


# DECISION TABLE
def test_new_data_is_fresh():
    state = harq.HarqState(Z)
    new = frame(0)
    status, out = state.decide(3, False, 1, 2, 8, new)
    assert status == harq.Status(3, False, False, 1)
    assert np.array_equal(out, new)
    assert state.valid_mask() == 1 << 3


def test_retransmission_combines():
    state = harq.HarqState(Z)
    _, first = fresh(state)
    status, out, new = retransmit(state)
    assert status == harq.Status(0, True, False, 2)
    assert np.array_equal(out, np.clip(first + new, -15, 15))
    assert state.valid_mask() == 1


def test_combined_frame_is_stored():
    state = harq.HarqState(Z)
    fresh(state)
    _, second, _ = retransmit(state, seed=1)
    _, third, new = retransmit(state, seed=2)
    assert np.array_equal(third, harq.combine(second, new))


def test_new_data_on_a_valid_process_starts_again():
    state = harq.HarqState(Z)
    fresh(state)
    retransmit(state)
    new = frame(5)
    status, out = state.decide(0, False, 0, 1, 0, new)
    assert status == harq.Status(0, False, False, 1)
    assert np.array_equal(out, new)
    status, out, second = retransmit(state, seed=6)
    assert status.tx_count == 2
    assert np.array_equal(out, harq.combine(new, second))


def test_transmission_count_saturates_at_3():
    state = harq.HarqState(Z)
    fresh(state)
    counts = [retransmit(state, seed=s)[0].tx_count for s in range(1, 6)]
    assert counts == [2, 3, 3, 3, 3]
    assert harq.TX_COUNT_MAX == 3


def test_processes_are_independent():
    state = harq.HarqState(Z)
    for p in range(harq.PROCESSES):
        fresh(state, process=p, bank=p % 2, seed=p)
    assert state.valid_mask() == 0xFFFF
    state.flush(0x0005)
    assert state.valid_mask() == 0xFFFA
    status, _, _ = retransmit(state, process=1, bank=1)
    assert status.combined and status.process == 1


# MISS CAUSES
def test_miss_never_written():
    state = harq.HarqState(Z)
    status, out, new = retransmit(state, process=7)
    assert is_miss(status, out, new, 7)
    assert state.valid_mask() == 1 << 7


def test_miss_after_flush():
    state = harq.HarqState(Z)
    fresh(state)
    state.flush(1)
    assert state.valid_mask() == 0
    assert is_miss(*retransmit(state))


def test_miss_after_bank_opened():
    state = harq.HarqState(Z)
    fresh(state, process=0, bank=0)
    fresh(state, process=1, bank=1)
    state.open_bank(0)
    assert state.valid_mask() == 0b10
    assert is_miss(*retransmit(state, process=0, bank=0))
    assert retransmit(state, process=1, bank=1)[0].combined


@pytest.mark.parametrize("change", [{"bank": 1}, {"code": 2}, {"shorten": 8}])
def test_miss_on_changed_identity(change):
    state = harq.HarqState(Z)
    fresh(state)
    assert is_miss(*retransmit(state, **change))
    # The miss takes over the process with its own identity
    assert retransmit(state, seed=2, **change)[0] == harq.Status(0, True, False, 2)


def test_miss_after_length_error_or_abort():
    state = harq.HarqState(Z)
    fresh(state)
    state.drop(0)
    assert state.valid_mask() == 0
    assert is_miss(*retransmit(state))


def test_length_error_frame_is_decided_then_dropped():
    code = load_code("a", "34", Z)
    n = fixed.tx_positions(code).size
    short = fixed.insert(code, np.full(n - 24, -3), pad=True)
    state = harq.HarqState(Z)
    fresh(state)
    status, out = state.decide(0, True, 0, 1, 0, short)
    state.drop(0)
    assert status.combined
    assert np.array_equal(out[n - 24:], frame(0)[n - 24:])
    assert is_miss(*retransmit(state))


def test_miss_after_reset():
    state = harq.HarqState(Z)
    for p in range(harq.PROCESSES):
        fresh(state, process=p)
    state.reset()
    assert state.valid_mask() == 0
    assert is_miss(*retransmit(state, process=4), 4)


def test_miss_sets_the_count_to_1():
    state = harq.HarqState(Z)
    fresh(state)
    retransmit(state)
    retransmit(state)
    status, _, _ = retransmit(state, code=3)
    assert status.tx_count == 1 and status.miss


# SAME-CYCLE ORDER
def test_flush_in_the_decision_cycle_comes_after():
    state = harq.HarqState(Z)
    fresh(state)
    status, _, _ = retransmit(state)
    state.flush(1)
    assert status.combined
    assert is_miss(*retransmit(state, seed=2))


def test_bank_open_uses_the_decided_bank():
    state = harq.HarqState(Z)
    fresh(state, process=0, bank=0)
    fresh(state, process=1, bank=0)

    # Process 0 moves to bank 1 in the cycle that bank 0 is opened
    status, _ = fresh(state, process=0, bank=1, seed=3)
    state.open_bank(0)
    assert not status.miss
    assert state.valid_mask() == 0b01
    assert retransmit(state, process=0, bank=1)[0].combined
    assert retransmit(state, process=1, bank=0)[0].miss


def test_bank_open_after_a_miss_that_stays():
    state = harq.HarqState(Z)
    fresh(state, bank=1)
    status, _, _ = retransmit(state, bank=0)
    state.open_bank(0)
    assert status.miss
    assert state.valid_mask() == 0


# COMBINING
def test_combine_saturates_at_both_ends():
    stored = np.array([15, -15, 15, -15, 10, 0, 8, -9])
    new = np.array([15, -15, 1, -1, -3, 0, 8, -9])
    assert harq.combine(stored, new).tolist() == [15, -15, 15, -15, 7, 0, 15, -15]


def test_combined_frame_saturates_to_15():
    state = harq.HarqState(Z)
    state.decide(0, False, 0, 1, 0, np.full(N, 12))
    _, out = state.decide(0, True, 0, 1, 0, np.full(N, 9))
    assert np.all(out == 15)
    _, out = state.decide(0, False, 0, 1, 0, np.full(N, -16))
    assert np.all(out == -15)
    _, out = state.decide(0, True, 0, 1, 0, np.full(N, -16))
    assert np.all(out == -15)


def test_returned_llrs_are_a_copy():
    state = harq.HarqState(Z)
    _, out = fresh(state)
    out[:] = 0
    _, combined, new = retransmit(state)
    assert np.array_equal(combined, harq.combine(frame(0), new))


def test_incremental_redundancy():
    code = load_code("a", "34", 64)
    rng = np.random.default_rng(11)
    info = rng.integers(0, 2, code.k, dtype=np.uint8)
    tx, word = fixed.encode(code, info, 0, punct=True)
    rate = code.k / code.n
    ebn0 = 1.0

    first_q = channel.quantize(channel.transmit(tx, ebn0, rate, rng))
    first = fixed.insert(code, first_q, 0, punct=True)
    second_q = channel.quantize(channel.transmit(word, ebn0, rate, rng))
    second = fixed.insert(code, second_q, 0, punct=False)

    state = harq.HarqState(64)
    state.decide(2, False, 0, 0, 0, first)
    status, combined = state.decide(2, True, 0, 0, 0, second)
    punctured = slice(0, fixed.PUNCT_COLS * code.z)
    assert status.combined
    assert np.all(first[punctured] == 0)
    assert np.array_equal(combined[punctured], second[punctured])
    assert np.count_nonzero(combined[punctured]) > code.z

    alone = fixed.decode(code, first, punct=True)
    assert not alone.parity_ok
    assert not fixed.decode(code, second).parity_ok
    both = fixed.decode(code, combined)
    assert both.parity_ok
    assert np.array_equal(both.word, word)


# ARGUMENTS
def test_bad_arguments():
    state = harq.HarqState(Z)
    with pytest.raises(ValueError):
        state.decide(16, False, 0, 0, 0, frame(0))
    with pytest.raises(ValueError):
        state.decide(0, False, 0, 0, 0, frame(0)[:-1])
    with pytest.raises(ValueError):
        state.decide(0, False, 0, 0, 0, np.full(N, 16))
    with pytest.raises(ValueError):
        state.flush(1 << 16)
    with pytest.raises(ValueError):
        state.open_bank(2)
    with pytest.raises(ValueError):
        state.drop(-1)
