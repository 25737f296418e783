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
btn_disp    Picks the next frame by weighted round robin with per-stream
            reserves, a core slot and a ROB entry, and streams the frame and
            its rows over the load bus
btn_gov     Per-stream iteration limit from the stream's buffer occupancy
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
``o_alloc_slot``). The ingress takes it with ``i_alloc_take`` in the cycle of
header acceptance. Port 0 is offered the lowest free slot and port 1 the
highest, so both can take one in the same cycle. Words are written with a
valid/ready handshake, one word a cycle. ``i_wr_last`` marks word 4 and
carries the frame descriptor, and the frame enters the arrival FIFO of its
stream in that cycle. In RX2 the two ports share the write port through a
round-robin arbiter.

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

Dispatch
--------

The oldest buffered frame of each stream waits in a stage register of its
own, with its load-bus settings and its ROB allocation word already looked
up. A dispatch decision is taken only from registers:

- the staged frames
- a core slot candidate, found one cycle earlier by the search from the core
  after the last one loaded
- per-stream flags saying that the reserves allow a core slot and a ROB entry,
  also one cycle old

The decision is registered before it allocates the ROB entry and starts the
reads, so the park bits and the ROB's ready never reach the ROB in the same
cycle. Decisions are at least three cycles apart, which is the rate of the
load bus, and this spacing lets the candidate and the flags lag by a cycle
without a slot or an entry being given out twice.

=========  ================================================================
Cycle      Step
=========  ================================================================
t          Decision: stream, core and slot
t + 1      ROB allocation and tag
t + 2      First buffer and row read (reads in t + 2 to t + 4)
t + 4      First load beat at the dispatcher (beats in t + 4 to t + 6)
=========  ================================================================

The dispatcher records the stream of a core slot at the decision. The slot
counts for that stream from then until ``o_slot_free`` rises after its unload.
Each cycle the slots held per stream, the open slots of unparked cores and
half of the unparked slots are counted into registers.

Weighted round robin
~~~~~~~~~~~~~~~~~~~~

We keep the stream whose turn it is and the frames it has taken in the turn.
A stream is eligible when its frame is staged and both reserve flags allow
it. The dispatcher takes the stream of the turn when it is eligible and the
other stream otherwise. A dispatch of the other stream ends the turn and
counts as the first frame of the other stream's turn. The turn passes once
the count reaches the stream's weight. In TRX only stream 0 is ever
eligible.

Reserves
~~~~~~~~

A stream may take a unit while the free units exceed the other stream's
unmet reserve. The three resources are checked in two places:

==============  ====================  ===================  =====================
Resource        Free units            Held by a stream     Stream waiting
==============  ====================  ===================  =====================
Buffer slots    free slots            slots (LBUF_OCC)     port offers a first
                                                           beat
Core slots      open slots of         decision to slot     frame staged or
                unparked cores        free                 buffered
ROB entries     ROB_DEPTH minus       allocation to free   frame staged or
                entries held                               buffered
==============  ====================  ===================  =====================

The buffer reserve gates the lbuf's slot offer to a port. Its flag is
registered from the occupancy after the cycle's takes and releases, so it is
exact in the next cycle. The core-slot reserve counts at most half of the
unparked slots, and with that cap both streams can be blocked only when no
slot is free.

Iteration governor
------------------

Each stream has four step flags. A flag is set in a cycle in which the
stream's occupancy is at least the step's threshold and the dispatcher
reports ``o_core_wait`` for the stream, and it is cleared when the occupancy
plus the hysteresis falls below the threshold. A threshold of 0 clears the
flag. The limit is the smallest limit of the set flags, or 8, and it is
registered from the flags' next state, so an occupancy change shows at
``o_limit`` one cycle later. Every core reads the limit of the slot's stream
in the P4 cycle of an iteration's last layer.

``o_core_wait`` is registered in the dispatcher. It is set while the stream's
frame is staged, no slot of an unparked core is open and the stream's ROB
flag is set. Waiting for the load bus, the other stream's turn or reserve, or
a ROB entry therefore never lowers the limit. When every core is parked,
frames do wait for a core slot, so the limit falls once the buffer fills.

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
