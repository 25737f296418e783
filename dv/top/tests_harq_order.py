from gen_top import COMMIT_STS, CT_WSEL, HARQ_FLUSH, codes, mcs_word
from tests_harq import Sender, decisions, governor_off, kind, set_entry

OFFSETS = range(-3, 4)
OLD_BANK = 0
NEW_BANK = 1
OLD_ENTRY = 0  # names the code in bank 0
NEW_ENTRY = 1  # the same code in bank 1
BANK0_BUSY = 1 << 8 | 1 << 12  # COMMIT_STS active and referenced bits of bank 0


# SETUP

def order_setup(tb):
    """The same rate 3/4 code in both banks, entry 0 on bank 0 and entry 1 on bank 1."""
    governor_off(tb)
    code = codes.load_code("a", "34", tb.z)
    for bank in (OLD_BANK, NEW_BANK):
        tb.open(bank)
        tb.load(bank, 0, code)
        tb.close()
    set_entry(tb, OLD_ENTRY, mcs_word(OLD_BANK, 0))
    set_entry(tb, NEW_ENTRY, mcs_word(NEW_BANK, 0))
    tb.commit(0)
    tb.set_ctrl(True)
    tb.backpressure(70, 0, 0)


def intend(tb, start, kinds):
    """The model must decide the frames from start as the test intends."""
    seen = [kind(word) for word in decisions(tb, start)]
    if seen != list(kinds):
        raise ValueError(f"frames from {start} decided {seen}, the test intends {list(kinds)}")


def settle(tb):
    tb.wait_sent(0)
    tb.read_harq_valid()


# TESTS

def t_harq_order_flush(tb):
    """HARQ_FLUSH of a process from three cycles before to three after its retransmission.

    A flush in or after the acceptance cycle of the first beat comes after the
    decision, so the frame combines and the next retransmission misses. An
    earlier flush makes the frame miss and store afresh, so the next one
    combines. A second process flushed with it shows that the write landed.
    """
    order_setup(tb)
    send = Sender(tb)
    for round_index, offset in enumerate(OFFSETS):
        process = round_index
        witness = process + 8
        tb.note(f"HARQ_FLUSH of process {process} at offset {offset}")
        start = tb.exp_count[0]
        send.send(process, OLD_ENTRY, False, 1.0)
        send.send(witness, OLD_ENTRY, False, 1.0)
        settle(tb)

        tb.hold(0)
        tb.sync_write(0, HARQ_FLUSH, 1 << process | 1 << witness, offset)
        send.send(process, OLD_ENTRY, True, 1.0)
        tb.release(0)
        settle(tb)

        send.send(process, OLD_ENTRY, True, 1.5)
        send.send(witness, OLD_ENTRY, True, 1.5)
        settle(tb)
        first, second = ("combined", "miss") if offset >= 0 else ("miss", "combined")
        intend(tb, start, ["fresh", "fresh", first, second, "miss"])
    tb.end()


def wsel_round(tb, send, process, offset, retx):
    """CT_WSEL opens bank 0 at offset from a frame of the process on bank 1.

    The process was stored from bank 0, and a second process stored from bank
    0 shows that the bank open landed. A third process on bank 1 keeps its
    flag. CT_WSEL refuses an active or referenced bank, so entry 0 is
    withdrawn first and the frames of bank 0 must have left.
    """
    witness = (process + 5) % 16
    other = (process + 10) % 16
    tb.note(f"CT_WSEL opens bank {OLD_BANK} at offset {offset}, process {process}, "
            f"retx {int(retx)}")
    set_entry(tb, OLD_ENTRY, mcs_word(OLD_BANK, 0))
    tb.commit(0)
    start = tb.exp_count[0]
    send.send(process, OLD_ENTRY, False, 1.0)
    send.send(witness, OLD_ENTRY, False, 1.0)
    send.send(other, NEW_ENTRY, False, 1.0)
    settle(tb)

    set_entry(tb, OLD_ENTRY, 0)
    tb.commit(0)
    tb.wait_out(0)
    tb.poll(COMMIT_STS, 0, BANK0_BUSY, 4000)

    # A close with no bank open changes nothing and gives the wait states of CT_WSEL
    tb.close()
    tb.hold(0)
    tb.sync_write(0, CT_WSEL, OLD_BANK, offset)
    send.send(process, NEW_ENTRY, retx, 1.0)
    tb.release(0)
    settle(tb)
    tb.close()

    send.send(process, NEW_ENTRY, True, 1.5)
    send.send(witness, NEW_ENTRY, True, 1.5)
    send.send(other, NEW_ENTRY, True, 1.5)
    settle(tb)
    moved = "miss" if retx else "fresh"
    intend(tb, start, ["fresh", "fresh", "fresh", moved, "combined", "miss", "combined"])


def t_harq_order_wsel(tb):
    """CT_WSEL opening the bank of a process, placed around a retransmission on the other bank.

    The retransmission names the other bank, so it misses and moves its
    process there. The bank open matches the state after that decision, so
    the process stays valid at every offset and its next retransmission
    combines.
    """
    order_setup(tb)
    send = Sender(tb)
    for round_index, offset in enumerate(OFFSETS):
        wsel_round(tb, send, round_index, offset, True)
    tb.end()


def t_harq_order_move(tb):
    """New data moving its process to the other bank in the cycle that opens the old bank."""
    order_setup(tb)
    send = Sender(tb)
    for round_index, offset in enumerate((0, -1, 1, 0, 0)):
        wsel_round(tb, send, round_index, offset, False)
    tb.end()


TESTS = {
    "harq_order_flush": t_harq_order_flush,
    "harq_order_wsel": t_harq_order_wsel,
    "harq_order_move": t_harq_order_move,
}
