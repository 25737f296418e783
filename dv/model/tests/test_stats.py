import numpy as np
import pytest

from btn_model import stats


def status_word(stream, entry, flips, iterations, parity_ok, gov_cut=False, len_err=False):
    return (stream | entry << 1 | flips << 5 | iterations << 17 | int(parity_ok) << 21
            | int(gov_cut) << 22 | int(len_err) << 23)


def test_status_fields():
    fields = stats.unpack_status(status_word(1, 9, 300, 7, False, True, True))
    assert fields == {"stream": 1, "entry": 9, "flips": 300, "iterations": 7,
                      "parity_ok": False, "gov_cut": True, "len_err": True}


def test_counts_read_zero_before_a_snapshot():
    st = stats.Statistics()
    st.deliver(0, 3, 2, True, 5, False)
    assert st.read(0, 3, stats.FRAMES) == 0
    st.snapshot()
    assert st.read(0, 3, stats.FRAMES) == 1
    assert st.read(0, 3, stats.CORRECTED) == 5
    assert st.read(0, 3, stats.ITER_BASE + 1) == 1


def test_snapshot_holds_until_the_next():
    st = stats.Statistics()
    st.deliver_status(status_word(1, 2, 10, 8, False, True))
    st.snapshot()
    st.deliver_status(status_word(1, 2, 1, 3, True))
    assert st.read(1, 2, stats.FRAMES) == 1
    assert st.read(1, 2, stats.PARITY_FAIL) == 1
    assert st.read(1, 2, stats.GOV_CUT) == 1
    st.snapshot()
    assert st.read(1, 2, stats.FRAMES) == 1
    assert st.read(1, 2, stats.PARITY_FAIL) == 0
    assert st.read(1, 2, stats.CORRECTED) == 1
    bins = sum(st.read(1, 2, stats.ITER_BASE + i) for i in range(8))
    assert bins == st.read(1, 2, stats.FRAMES)


def test_interval_counts_restart_at_a_snapshot():
    st = stats.Statistics()
    st.backpressure(0, 5, 40)
    st.deliver(0, 5, 4, True, 3, False)
    st.snapshot()
    st.snapshot()
    assert st.read(0, 5, stats.FRAMES) == 0
    assert st.read(0, 5, stats.BACKPRESSURE) == 0


def test_encoded_frames_count_only_frames():
    st = stats.Statistics()
    st.encoded(4)
    st.snapshot()
    row = [st.read(1, 4, k) for k in range(stats.COUNTERS)]
    assert row == [1] + [0] * (stats.COUNTERS - 1)


def test_counters_wrap_at_32_bits():
    st = stats.Statistics()
    st.backpressure(0, 0, (1 << 32) + 7)
    st.snapshot()
    assert st.read(0, 0, stats.BACKPRESSURE) == 7


def test_reset_clears_the_snapshot():
    st = stats.Statistics()
    st.deliver(0, 0, 1, True, 0, False)
    st.snapshot()
    st.reset()
    assert st.read(0, 0, stats.FRAMES) == 0


def test_iterations_out_of_range():
    with pytest.raises(ValueError):
        stats.Statistics().deliver(0, 0, 0, True, 0, False)


def test_window_mean_has_eight_fraction_bits():
    win = stats.Window(2)
    assert [win.deliver(i) for i in (1, 2, 2, 2)] == [False, False, False, True]
    assert win.mean == 448  # 7 / 4 iterations
    assert win.value == 448 | 1 << 16
    win.deliver(3)
    assert win.value == 448 | 1 << 16


def test_window_floor_and_restart():
    win = stats.Window(0)
    win.deliver(5)
    assert win.mean == 5 * 256
    win.configure(3)
    for i in (1, 1, 1, 1, 1, 1, 1, 2):
        win.deliver(i)
    assert win.mean == 288 and win.windows == 2


def test_window_restart_drops_partial_sum():
    win = stats.Window(1)
    win.deliver(8)
    win.configure(1)
    win.deliver(2)
    win.deliver(4)
    assert win.mean == 768 and win.windows == 1


def test_window_count_wraps():
    win = stats.Window(0)
    win.windows = 0xFFFF
    win.deliver(1)
    assert win.windows == 0


def test_window_floor_rounds_down():
    win = stats.Window(12)
    for i in range(4096):
        win.deliver(1 if i else 2)
    assert win.mean == 256  # 256 x 4097 / 4096 rounds down


@pytest.mark.parametrize("log2n", (-1, 13))
def test_window_length_checked(log2n):
    with pytest.raises(ValueError):
        stats.Window(log2n)


def harq_word(process, combined, miss, tx_count):
    return process | int(combined) << 4 | int(miss) << 5 | tx_count << 6


def test_harq_counters():
    st = stats.Statistics()
    st.deliver_status(status_word(0, 6, 0, 2, True), harq_word(1, False, False, 1))
    st.deliver_status(status_word(0, 6, 4, 3, True), harq_word(1, True, False, 2))
    st.deliver_status(status_word(0, 6, 9, 8, False), harq_word(1, True, False, 3))
    st.deliver_status(status_word(0, 6, 9, 8, False), harq_word(2, False, True, 1))
    st.snapshot()
    assert st.read(0, 6, stats.FRAMES) == 4
    assert st.read(0, 6, stats.PARITY_FAIL) == 2
    assert st.read(0, 6, stats.COMBINED) == 2
    assert st.read(0, 6, stats.COMBINED_FAIL) == 1
    assert st.read(0, 6, stats.MISS) == 1
    bins = [st.read(0, 6, stats.ITER_BASE + i) for i in range(8)]
    assert bins == [0, 1, 1, 0, 0, 0, 0, 2]


def test_harq_counters_stream_0_only():
    st = stats.Statistics()
    st.deliver_status(status_word(1, 6, 0, 2, False), harq_word(0, True, True, 2))
    st.snapshot()
    assert st.read(1, 6, stats.FRAMES) == 1
    assert [st.read(1, 6, k) for k in (stats.COMBINED, stats.COMBINED_FAIL, stats.MISS)] == [0, 0, 0]


def test_no_harq_word_counts_as_before():
    words = [status_word(0, 2, 3, 4, True), status_word(0, 2, 0, 8, False, True),
             status_word(1, 5, 7, 1, True)]
    plain = stats.Statistics()
    fresh = stats.Statistics()
    for w in words:
        plain.deliver_status(w)
        fresh.deliver_status(w, harq_word(0, False, False, 1))
    plain.snapshot()
    fresh.snapshot()
    assert stats.COUNTERS == 13
    assert np.array_equal(plain.snap[:, :, :stats.COUNTERS], fresh.snap[:, :, :stats.COUNTERS])
    assert not plain.snap[:, :, stats.COUNTERS:].any()


def test_combined_frames_stay_out_of_the_window():
    st = stats.Statistics()
    st.windows[0].configure(1)
    assert not st.deliver_status(status_word(0, 0, 0, 2, True), harq_word(0, False, False, 1))
    assert not st.deliver_status(status_word(0, 0, 0, 8, True), harq_word(0, True, False, 2))
    assert st.deliver_status(status_word(0, 0, 0, 4, True), harq_word(1, False, True, 1))
    assert st.windows[0].mean == 768  # (2 + 4) / 2
    assert st.windows[0].windows == 1


def test_window_skips_combined_frames():
    win = stats.Window(1)
    win.deliver(1)
    assert not win.deliver(8, harq_word(3, True, False, 3))
    assert win.count == 1
    assert win.deliver(3, harq_word(3, False, False, 1))
    assert win.mean == 512
