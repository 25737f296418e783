Batanes-LDPC microarchitecture
==============================

The decoder path is a chain of units joined by valid/ready handshakes and by
fixed-latency buses. Shared types are in ``btn_pkg``. Every RAM sits behind
``btn_ram_1r1w`` or ``btn_ram_1p``, which read with one cycle of latency.

::

  LLR AXIS --> btn_ing --words--> btn_lbuf --heads--> btn_disp ==load bus==> btn_core[0..N-1]
                 |  ref +1                               |  rows  |  ROB entry         |  unload bus
                 v                                       v        v                    v
              btn_ctab <-------- rows ------------------ +     btn_rob <----------------+
                 ^  ref -1                                        |
                 +------------------------------------------------+--> egress AXIS
  APB --> btn_csr <--> btn_ctab

Units
-----

==========  ==================================================================
Unit        Job
==========  ==================================================================
btn_top     Wires the units for either build
btn_csr     APB4 slave, control and status registers, MCS shadow maps,
            interrupt
btn_ctab    Code-table banks, code settings, write checks, bank references,
            active maps and commit landing
btn_ing     One per LLR port: header lookup, length checks, saturation,
            insertion, realignment into 8Z-LLR words
btn_lbuf    16 frame slots in two 1R1W banks by word parity, slot allocation,
            per-stream arrival FIFOs and occupancy
btn_disp    Picks the next frame, a core slot and a ROB entry, and streams the
            frame and its rows over the load bus
btn_core    Layered offset min-sum with four interleaved frame slots
btn_cnu     Z check nodes of up to 32 inputs, two pipeline stages
btn_rob     Completion arbiter, result storage, in-order delivery per stream,
            bank reference release, egress packing
==========  ==================================================================

Internal buses
--------------

Ingress to lbuf
~~~~~~~~~~~~~~~

The lbuf offers each ingress port a free slot (``o_alloc_valid``,
``o_alloc_slot``). Port 0 is offered the lowest free slot and port 1 the
highest, so both can take one in the same cycle. Words are written with a
valid/ready handshake, one word a cycle. ``i_wr_last`` marks word 4 and
carries the frame descriptor, and the frame enters the arrival FIFO of its
stream in that cycle. In RX2 the two ports share the write port through a
round-robin arbiter.

TREADY of an LLR port is a flop. Each ingress checks the header and the length
of a beat at the port and places the beats of good frames in a two-entry FIFO
in front of the word builder, so a beat accepted on the previous cycle's
prediction always has room. The flop is set for the next cycle when:

- the port will be between frames, the FIFO will have room, and a slot is
  offered now that is neither taken now nor owed to a first beat still in the
  FIFO
- the port will be inside a good frame and the FIFO will have room
- the port will be discarding a bad header's beats or a late TLAST

It is cleared for the next cycle when ``i_abort_next`` is high and a frame will
be in progress, so no beat is accepted in the cycle of the abort write. The
reset value is 1, because every slot is free and the FIFO is empty in the
first cycle after reset.

The header acceptance (bank reference, HDR_ERR, ET_EN sample) happens at the
port. The slot is taken with ``i_alloc_take`` one cycle or more later, when the
first beat leaves the FIFO, and the first beat waits there while no slot is
offered. An abort marks the newest queued beat of the frame as its end, or
closes the word builder's frame directly when the FIFO holds none.
``o_first_wait`` is high while the port is between frames with TVALID high,
for the lbuf's slot reserves.

The prediction assumes that a slot offered to a port and not taken is still
offered to it in the next cycle. The present lbuf offers a lone free slot to
the two RX2 ports in turn, so there a predicted first beat can wait a cycle or
two in the FIFO, and TREADY falls once the FIFO is full.

Lbuf to dispatch
~~~~~~~~~~~~~~~~

``o_head_valid[s]``, ``o_head_slot[s]`` and ``o_head_desc[s]`` show the oldest
complete frame of stream s, and ``i_head_pop[s]`` removes it. A read of
``i_rd_slot`` and ``i_rd_pair`` returns words 2p (low 8Z LLRs) and 2p + 1
(high 8Z LLRs) in the next cycle, and the data holds until the next read.
For p = 2 the high half is undefined. ``i_free`` returns a slot to the pool
and may be asserted in the cycle of the slot's last read.

Dispatch to code table
~~~~~~~~~~~~~~~~~~~~~~

A row read of bank b, code n and group g returns rows 4g to 4g + 3 on
``o_row_rd_rows`` in the next cycle, each as a block mask and 40 shifts. The
data holds until the next read. Rows at or above the code's row count are
undefined. The code settings (``o_code_cfg``) are flops and are read
directly.

Load bus
~~~~~~~~

A frame for slot s of core c arrives as beats 0, 1 and 2 in three consecutive
cycles with ``o_load_valid[c]`` high. Beat b carries columns 16b to 16b + 15,
the LLR of bit i of column c at LLR index (c - 16b)Z + i, and rows 4b to
4b + 3. Beat 2 uses only the low 8Z LLRs and rows 8 and 9. The frame settings
(``core_frame_t``) hold on all three beats. Shifts of absent blocks, rows at
or above the row count and layer-order entries at or above the row count are
don't-care. Every slot is free in the first cycle after reset.

A core's ``o_slot_free[s]`` falls in the cycle after beat 0 for s and rises in
the cycle after the slot's last unload beat, so the dispatcher keeps its own
record of slots it has just loaded. It reports ``o_core_loading[c]`` while a
load it has decided for core c has not yet shown in ``o_slot_free``, and the
top counts such a core as busy in CORE_STS.

Unload bus
~~~~~~~~~~

A core raises ``o_done`` while a finished slot waits. The ROB pulses
``i_unload_start`` for one cycle, and the core picks a finished slot and drives
three beats in consecutive cycles, beat b carrying the hard decisions of
columns 16b to 16b + 15 in the layout of the load bus. The status
(``core_status_t``) is valid on beat 2. There is no backpressure. The ROB
starts the same core again only after its last beat.

The core built here sends its first beat three cycles after the start and
unloads its lowest-numbered finished slot. The flipped-bit count is valid on
beat 2 only, because its sum finishes one cycle after the last read. The
other status fields hold on all three beats.

Core pipeline
-------------

Slot s owns the cycles in which its layer is at P1 in phase s, so its P0 and
P4 share a cycle and the rotation record written at P4 is bypassed into P0.
The check-message banks are read at P0 and written at P3, three phases apart,
so the read and the write always fall in banks of opposite slot parity. Q and
the old hard decisions are carried from P1 to P4 instead of re-reading the APP
registers. The iteration limit is read in the P4 cycle of an iteration's last
layer. From load end to done a frame takes 4M times its iterations plus 2 to 5
cycles.

Lane selection places the k-th block of a row, in column c, on lane
max(k, c - 8). Every lane then chooses among nine columns and every column
returns from nine lanes, for any row of up to 32 blocks.

Bank references and commits
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ingress pulses ``o_ref_inc`` with the bank at each good header
acceptance. The ROB pulses ``o_ref_dec`` when a frame's result is written. The
ingress reports ``o_in_frame`` (a frame in progress or a first beat offered)
and ``o_frame_end`` (a TLAST accepted or an abort), which the code table uses
to land commits.

Reorder buffer
--------------

The ROB allocates an entry at dispatch and links it into its stream's list in
dispatch order. A core's result is written into a result buffer taken at
unload start, and the entry is marked done with its last beat. The list head
of each stream is the stream's next frame, and it can leave once it is done.

Delivery reads one frame at a time, one beat a cycle, into a two-word egress
buffer. A frame is chosen when the previous frame's last beat is read, so
frames leave back to back. In RX2 the choice goes to the stream that did not
send the previous frame when both heads are done.

The choice stays open until the frame's first beat is read, and that read
waits for a cycle in which the egress output is empty or accepts a beat. If
the other stream's head becomes done in the meantime and the chosen frame
would repeat the stream of the frame before it, the chosen frame is put back
at the head of its list and the other stream's frame takes its place. After a
long egress stall the streams therefore alternate from the first frame on. A first beat read just before
the egress stalls is still final, so a frame that completes during that stall
waits for the next boundary.

======================  ===================================================
Output                  Meaning
======================  ===================================================
``o_occupancy``         Entries allocated and not yet freed
``o_occupancy_peak``    Largest ``o_occupancy`` since reset
``o_stream_occupancy``  Entries held per stream, from allocation to the
                        acceptance of the frame's last egress beat
======================  ===================================================

Entry and result-buffer numbers are ceil(log2(ROB_DEPTH)) bits wide inside the
ROB and widened to the 7-bit tag at the dispatcher port, so any depth from 2
to 128 entries builds.
