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
btn_top     Wires the units for each build
btn_csr     APB4 slave, control and status registers, MCS shadow maps,
            governor, dispatch and window settings, interrupt
btn_ctab    Code-table banks, code settings, write checks, bank references,
            active maps and commit landing
btn_ing     One per LLR port: header lookup, length checks, saturation,
            insertion, realignment into 8Z-LLR words
btn_harq    ``btn_fh`` only: HARQ process state, decision at header
            acceptance and soft combining of receive words
btn_lbuf    16 frame slots in two 1R1W banks by word parity, slot allocation,
            per-stream arrival FIFOs and occupancy
btn_disp    Picks the next frame by weighted round robin with per-stream
            reserves, a core load stage and a ROB entry, and streams the
            frame and its rows over the load bus
btn_gov     Per-stream iteration limit from the stream's buffer occupancy
btn_core    Layered offset min-sum with four interleaved frame slots
btn_cnu     Z check nodes of up to 32 inputs, two pipeline stages
btn_rob     Unload starts, result storage, in-order delivery per stream,
            bank reference release, egress packing
btn_stat    Counters per stream and MCS entry in two-bank RAMs, the counter
            snapshot and the windowed mean iteration count
btn_enc     TRX only: systematic encoder of stream 1, with its own copy of
            the code table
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

The header of a first beat is checked by ``btn_mcs_lookup``, which the encoder
input uses too. The lookup is combinational and adds no cycle. It selects the
entry of the active map named by the low TUSER bits, and the header is good
when:

- the stream bit of TUSER equals the port's stream (``STREAM``)
- the MCS entry is valid
- the code named by the entry is valid in its bank

==============  ==============================================================
Port            Meaning
==============  ==============================================================
``i_tuser``     TUSER of the beat ({stream, MCS entry})
``i_accept``    A first beat is taken in this cycle
``i_map``       Active MCS map of the stream
``i_code_cfg``  Code settings of both banks
``o_entry``     Selected MCS entry
``o_rows``      Row count of the entry's code
``o_ok``        The header is good
``o_start``     A first beat with a good header is taken
``o_hdr_err``   A first beat with a bad header is taken
==============  ==============================================================

The header acceptance (bank reference, HDR_ERR, ET_EN sample) happens at the
port. The slot is taken with ``i_alloc_take`` one cycle or more later, when the
first beat leaves the FIFO, and the first beat waits there while no slot is
offered. An abort marks the newest queued beat of the frame as its end, or
closes the word builder's frame directly when the FIFO holds none.
The lbuf's slot reserve of the port's stream is requested while
``o_in_frame`` is high (a frame in progress or a first beat offered).

The prediction assumes that a slot offered to a port and not taken is still
offered to it in the next cycle. The present lbuf offers a lone free slot to
the two RX2 ports in turn, so there a predicted first beat can wait a cycle or
two in the FIFO, and TREADY falls once the FIFO is full.

Lbuf to dispatch
~~~~~~~~~~~~~~~~

``o_head_valid[s]``, ``o_head_slot[s]`` and ``o_head_desc[s]`` show the oldest
complete frame of stream s, and ``i_head_pop[s]`` removes it. A read
requested on ``i_rd_en``, ``i_rd_slot`` and ``i_rd_pair`` is made in the
next cycle from addresses registered beside the tiles, and words 2p (low 8Z
LLRs) and 2p + 1 (high 8Z LLRs) return two cycles after the request. The
data holds until the next read.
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

A frame for the load stage of core c arrives as beats 0, 1 and 2 in three
consecutive cycles with ``o_load_valid[c]`` high. Beat b carries columns 16b to 16b + 15,
the LLR of bit i of column c at LLR index (c - 16b)Z + i, and rows 4b to
4b + 3. Beat 2 uses only the low 8Z LLRs and rows 8 and 9. The frame settings
(``core_frame_t``) hold on all three beats. Shifts of absent blocks, rows at
or above the row count and layer-order entries at or above the row count are
don't-care. Every stage and slot is free in the first cycle after reset.

The core picks the slot when the staged frame moves in, so the bus carries
no slot number. The core reports the following, and the dispatcher reads
nothing else of it:

==========================  ================================================
Output                      Meaning
==========================  ================================================
``o_stage_free``            Load stage empty. It falls at the latest in the
                            cycle after beat 0 and stays low until the frame
                            has moved into a slot.
``o_slot_free[s]``          Slot s holds no frame
``o_idle``                  Stages and slots empty, no unload running
``o_slot_release``          A frame left a slot for the result stage (one
                            cycle), with its stream on
                            ``o_slot_release_stream``
``o_next_stop``             Registered minimum over the running slots of 4M
                            times the cap less the cycles run, saturating, 0
                            when a slot is free or done
==========================  ================================================

A load may start only when ``o_stage_free`` was high in the previous cycle
and no other load to that core is on its way. The dispatcher keeps core c out
of its choice from the decision until ``o_stage_free[c]`` falls, which covers
any registers on the bus, and reports that hold as ``o_core_loading[c]``. The
top counts a core as busy in CORE_STS while it is not ``o_idle`` or has a
load on its way, and it shows a parked core as parked only when it is not
busy.

Unload bus
~~~~~~~~~~

A core raises ``o_done`` while its result stage holds a frame whose unload
has not started, and lowers it in the cycle after ``i_unload_start``. The ROB
pulses ``i_unload_start`` for one cycle, and the core drives three beats in
consecutive cycles, the first exactly UNLOAD_LATENCY (3) cycles after the
start. Beat b carries the hard decisions of columns 16b to 16b + 15 in the
layout of the load bus. The status (``core_status_t``) is valid on beat 2.
There is no backpressure. Each register stage on the bus (UNLOAD_STAGES in
``btn_top``) adds a cycle to the latency that the ROB expects.

The core built here unloads its result stage (see Slot turnover under Core
pipeline) and sends its first beat ``UNLOAD_LATENCY`` (three) cycles after
the start. Columns 36 to 39 of beat 2 read as 0. The flipped-bit count is
valid on beat 2 only, because its sum finishes one cycle after the last
read. The other status fields hold on all three beats.

Dispatch
--------

The oldest buffered frame of each stream waits in a head register of its
own, with its load-bus settings and its ROB allocation word already looked
up. A dispatch decision is taken from registers, and from the park bit and
stage flag of the candidate core, which it checks once more:

- the head frames
- a core candidate, chosen two cycles earlier as described below
- per-stream flags saying that the reserves allow a core unit and a ROB
  entry, one cycle old

The core choice runs in two registered steps. First every core gets a key,
registered: a core is a candidate when it is unparked, its stage is free and
no load is on its way to it, and its key is, from the most significant field,
a bit that is 0 when a slot is free, ``o_next_stop``, and the core's distance
from the rotation point (the core after the previous choice). Then a
three-level tree of comparators takes the smallest key among the candidates,
registered again. Every key is distinct, so ties in the next stop go to the
first core at or after the rotation point. The keys are registered first,
so the core outputs, which cross the block, end in a register after one
level of logic. In the unit synthesis at Z = 64 (``make synth-units``, RX2,
slow corner, before placement) the tree's worst path from the key registers
to the candidate arrives at 998.5 ps of the 2.5 ns cycle.

The decision is registered before it allocates the ROB entry and starts the
reads, so the park bits and the ROB's ready never reach the ROB in the same
cycle. Decisions are at least three cycles apart, which is the rate of the
load bus. A decision's hold on its core reaches the keys one cycle later and
the candidate two cycles later, in time for the next decision, so a stage or
an entry is never given out twice.

=========  ================================================================
Cycle      Step
=========  ================================================================
t          Decision: stream and core
t + 1      ROB allocation and tag, first buffer read request
t + 2      First buffer and row read (reads in t + 2 to t + 4)
t + 4      First load beat at the dispatcher (beats in t + 4 to t + 6)
=========  ================================================================

A stream holds a core unit from the decision until the core reports with
``o_slot_release`` that the frame has left its slot. The dispatcher counts
the units held per core and stream, saturating at zero, and each cycle it
registers the units held per stream, the free units of unparked cores
(SLOTS + 1 per core less the units held there) and half of the unparked
slots.

Weighted round robin
~~~~~~~~~~~~~~~~~~~~

We keep the stream whose turn it is and the frames it has taken in the turn.
A stream is eligible when its head register holds a frame and both
reserve flags allow it. The dispatcher takes the stream of the turn when it is eligible and the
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
Core units      free units of         decision to slot     frame in a head
                unparked cores        release              register or buffered
ROB entries     ROB_DEPTH minus       allocation to free   frame in a head
                entries held                               register or buffered
==============  ====================  ===================  =====================

The buffer reserve gates the lbuf's slot offer to a port. Its flag is
registered from the occupancy after the cycle's takes and releases, so it is
exact in the next cycle. The core reserve counts at most half of the
unparked slots, and with that cap both streams can be blocked only when no
unit is free. With one stream (TRX) the core rule reduces to loading any
empty stage.

Iteration governor
------------------

Each stream has four step flags. A flag is set in a cycle in which the
stream's occupancy is at least the step's threshold and the dispatcher
reports ``o_core_wait`` for the stream, and it is cleared when the occupancy
is 0 or the occupancy plus the hysteresis falls below the threshold. The
empty-buffer term lets a step whose threshold is at or below the hysteresis
be left. A threshold of 0 clears the flag. The limit is the smallest limit
of the set flags, or 8, and it is registered from the flags' next state, so
an occupancy change shows at ``o_limit`` one cycle later. Every core reads
the limit of the slot's stream in the P4 cycle of an iteration's last layer.

``o_core_wait`` is registered in the dispatcher. It is set while the
stream's head register holds a frame, the stream's ROB flag is set, no load
is on its way (decided, in the read or on the bus, or not yet seen by its
core), and no unparked core that the stream may load has an empty stage or a
free slot. A stream held back by the other stream's core reserve may load no
core. Waiting for the load bus, the other stream's turn or a ROB entry
therefore never lowers the limit. When every core is parked, frames do wait
for the cores, so the limit falls once the buffer fills.

Core pipeline
-------------

Slot s owns the cycles in which its layer is at P1 in phase s, so its P0 and
P4 share a cycle and the rotation record written at P4 is bypassed into P0.
The check-message banks are read at P0 and written at P3, three phases apart,
so the read and the write always fall in banks of opposite slot parity. Q and
the old hard decisions are carried from P1 to P4 instead of re-reading the APP
registers. The iteration limit is read in the P4 cycle of an iteration's last
layer. From its entry into a slot to its first cycle in DONE a frame takes 4M
times its iterations plus 2 to 5 cycles.

Lane selection places the k-th block of a row, in column c, on lane
max(k, c - 8). Every lane then chooses among nine columns and every column
returns from nine lanes, for any row of up to 32 blocks.

Datapath modules
~~~~~~~~~~~~~~~~

The wide datapath of a core is built from generate arrays of a few identical
modules, so that synthesis maps each of them once and places it many times.
None of them grows with the number of columns or lanes. The lane number is a
port of ``btn_core_lane``, tied at each instance, so every lane is the same
module. ``btn_core`` keeps the control (phase, slot states, P0 issue, stop
decision and turnover), the bank addressing, the syndrome reduction across
lanes and the registered check messages of P4.

======================  =========  ==============================================
Module                  Instances  Contents
======================  =========  ==============================================
``btn_core_col``        40         APP registers and rotation records of one
                                   column for every slot, the entry, the
                                   write-back return from up to nine lanes, and
                                   the reads of the P1, P0 and move slots
``btn_core_channel``    36         Channel signs of one information column for
                                   every slot
``btn_core_decision``   76         Registered slot entry and move decisions, one
                                   in each column and channel module
``btn_core_read``       32         One lane's choice among nine columns and its
                                   rotation at P1
``btn_core_lane``       32         One lane from P1 to P4: old-message removal,
                                   saturation, magnitude, hard and zero bits, q
                                   and hard carried to P4, the new APP and its
                                   flip
``btn_cnu_check``       Z          Two-minimum tree, sign product and offset of
                                   one check node
======================  =========  ==============================================

The column modules of the four parity columns also have move outputs, which
are left unread. At Z = 64 with four slots a column holds 2,072 flops and a
lane 2,048. Yosys counts 18,768 generic cells for a column, 462 for a channel
module, 11,776 for a read, 25,151 for a lane and 2,740 for a check node, after
``techmap`` and before technology mapping.

Slot turnover
~~~~~~~~~~~~~

Each core has a one-frame load stage in front of its slots and a one-frame
result stage behind them (``btn_core_stage``, ``btn_core_turn`` and
``btn_core_unload``), so a slot holds a frame only while it decodes. A slot
is FREE, RUN or DONE.

- The load bus writes the stage: the LLRs at 5 bits, the rows, and the frame
  settings of beat 0 with 4 x M x max_iter. Beat 0 needs an empty stage
  (``o_stage_free``), and the stage reads busy from the next cycle until its
  frame enters a slot.
- A complete staged frame enters a free slot at once, or the slot whose
  result moves out in that cycle. The rows and settings are written in the
  decision cycle. Every column and channel module registers the decision
  itself and copies the LLRs, sign-extended, into the slot's APP registers
  with rotation records of 0, and the channel signs, one cycle later, while
  the stage still holds them (no load beat can come while it is full). A P0
  of the slot in that cycle reads a record of 0 through a bypass. Each
  decision net therefore drives one flop per module, not the 40 columns.
- The stop is registered. A slot enters DONE in the cycle after its last
  layer's P4, and the layer issued speculatively at that P4's P0 reaches P1
  in the same cycle and is dropped there.
- Done slots queue in stop order. The oldest moves to the result stage as
  soon as the stage is free, which is its first DONE cycle when the stage is
  already free. The result stage takes the row count, shortening,
  puncturing and the status in the cycle of the move, and the hard decisions
  of the 36 information columns in the shifted domain with their rotation
  records and channel signs one cycle later, ahead of the first beat read.
- When a frame is staged, it enters the slot in the cycle of the move, so its
  first P0 is the slot's next owned P0, four cycles after the last P4 of the
  frame before (the slot turn).
- The result stage raises ``o_done`` until the unload starts. It is free
  again after the last read, four cycles after the start, so the next move
  can come before the last beat of the unload has left.

At Z = 64 the stage holds 15,700 bits and the result stage 4,900, against
82 kbit of APP registers per core. Only the valid flags of the two stages,
the slot states and the queue count are reset.

==========================  ==================================================
Port                        Meaning
==========================  ==================================================
``o_stage_free``            The stage is empty, so beat 0 may come
``o_slot_free[s]``          Slot s holds no frame
``o_idle``                  Stage, slots and result stage empty, no unload
                            under way
``o_slot_release``          A frame left its slot for the result stage in
                            the previous cycle (one-cycle pulse)
``o_slot_release_stream``   The stream of that frame
``o_next_stop``             Registered, the smallest 4 x M x max_iter less
                            the cycles since entry over the running slots,
                            saturating at 0, and 0 while a slot is free or
                            done
``NUM_CORES``               Cores on the unload bus, for the wait bounds
                            (default 8)
==========================  ==================================================

The assertions at the end of ``btn_core`` state the bounds, with one unload
round U = (NUM_CORES - 1) x 3 + 5 cycles (every other core's beats, then this
core's start-to-last-beat latency):

- A frame stops within 4 x M x max_iter + 8 cycles of its entry.
- A done slot waits at most SLOTS x U cycles for the result stage.
- A complete staged frame waits at most E + U cycles, where E is 0 with a
  free or done slot and otherwise the smallest left count of the running
  slots plus 7.
- Both waits hold while the ROB starts a done core within
  (NUM_CORES - 1) x 3 cycles, which ``a_unload_served`` checks.

``make core-test`` measured a slot turn of exactly four cycles on every swap
at a stop, and 325 cycles at most from entry to stop against the bound of
328 (M = 10, max_iter 8).

Bank references and commits
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ingress pulses ``o_ref_inc`` with the bank at each good header
acceptance. The ROB pulses ``o_ref_dec`` when a frame's result is written. The
ingress reports ``o_in_frame`` (a frame in progress or a first beat offered)
and ``o_frame_end`` (a TLAST accepted or an abort), which the code table uses
to land commits. In TRX the encoder gives the same events for stream 1 and
releases its references on a second decrement input of the code table.

Register block
--------------

``btn_csr`` takes a transfer in its setup cycle. A local register answers in
the next cycle from flops, and the write lands at the end of that cycle from
the captured address and data. The code table and the statistics get a held
request (``o_ct_req``, ``o_st_req``) and end the transfer with their
acknowledge, so only those registers add wait states.

A transfer that is selected in the last reset cycle is captured during reset
and answered in the first cycle after it, so it has no wait state. Its read
data comes from the registers in that cycle, which hold their reset values,
and its error check treats every commit as not pending. Transfers to the code
table or the statistics are taken in the first cycle after reset as usual.

``o_abort_next`` decodes an ING_ABORT write from the APB pins in its setup
cycle, so the ingress can drop its registered TREADY for the access cycle.
``o_stat_snapshot`` is high in the access cycle of a STAT_SNAP write of 1.
``o_win_restart`` follows a WIN_CFG write by one cycle, together with the new
LOG2N values.

``make stat-test`` also runs the register block alone against a register
model written from the register map (``dv/stat/csr_test.py``), with stand-ins
for the code table and the statistics that acknowledge after two cycles. Each
of three seeds per build makes about 570 transfers: reset values, writes of
valid and out-of-range fields with read-back, reserved bits, unmapped and
read-only addresses, STAT reads, W1C writes that meet a new WIN cause, and
about 20 transfers whose setup phase falls in the last reset cycle, of which
those to local registers must finish without a wait state. It also checks the governor, dispatch
and window outputs, the snapshot and restart pulses and ``o_abort_next``.

Statistics
----------

Counter storage
~~~~~~~~~~~~~~~

Each stream has two counter blocks (``btn_stat_rmw``), each with two RAM
banks of 16 words (one word per MCS entry):

===============  ==========  ===============================================
Block            Word        Updated by
===============  ==========  ===============================================
Frame counters   12 x 32 b   A delivered frame (TRX stream 1: an encoded
                             frame), once, in the cycle its last beat is
                             accepted
Backpressure     32 b        The stall cycles of an input frame, once, when
                             the frame ends
===============  ==========  ===============================================

The four blocks hold 26,624 bits. A frame-counter bank (6,144 bits) is over
the flow's 4,096-bit array limit and needs a macro or a split word once the
RAM wrapper maps to macros.

Stall cycles add up in a 32-bit flop counter per stream while a frame is
offered or in progress. When the frame's last beat is accepted, or an abort
closes it, the sum goes to the RAM with the entry of the frame, and a zero
sum is not written. A stall in the cycle that closes a frame belongs to the
next frame, because the ingress takes that beat as a first beat.

Update rate
~~~~~~~~~~~

We keep every block at one update a cycle at most, so no queue is needed:

- The egress accepts one last beat a cycle, and a delivered frame touches
  only the frame block of its own stream.
- The encoder output ends a frame every three cycles at most and touches only
  stream 1's frame block. In TRX the egress never carries stream 1, and RX2
  has no encoder, so the two never meet in one block.
- Each input port ends one frame a cycle at most (a one-beat frame, possibly
  with a bad header) and touches only its own backpressure block. The ingress
  holds TREADY low in a cycle that closes a frame by abort, so a port never
  ends two frames in one cycle.

In the worst cycle the unit therefore writes four words (one delivered
frame, one encoded frame and two flushes), each in a different block.

Read-modify-write pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~

Events are registered at the unit's inputs together with the bank that was
live in their cycle. A block then reads the word (stage A), adds the
increments to the read value (stage B) and writes the sum (stage C). The RAM
returns the old word when it is read and written in the same cycle, so the
sum of stage C and the sum written one cycle earlier (stage D) are forwarded
into stage B when the bank and entry match. Updates to one entry in
consecutive cycles therefore add up without a stall.

Snapshot
~~~~~~~~

One bank of each block is live and counts, and the other is frozen and holds
the last completed interval. A STAT_SNAP write swaps the roles at the end of
its access cycle. Events of that cycle carry the old live bank, so they land
in the interval that the write ends, as the specification requires. Every
word has a stale flag in flops, and a stale word reads as 0. The snapshot sets
every flag of the new live bank, which clears that bank in one cycle without
touching the RAM, and the first update of a word clears its flag. Reset sets
every flag of both banks, so every count reads 0 until the first snapshot.

Updates of the ending interval are still in the pipeline for up to three
cycles after the swap and complete into the frozen bank. A STAT read waits
until none is left, then reads the frozen bank through its own read port,
so reads never take a cycle from the updates. A read completes with two wait
states, or up to two more right after a snapshot. Two snapshots two cycles
apart discard the short interval between them, and its updates still in the
pipeline are dropped rather than written into the new live bank.

Windowed mean
~~~~~~~~~~~~~

Each stream with an egress keeps a 13-bit frame count and a 16-bit sum of
iterations in flops. The frame that makes the count reach 2^LOG2N loads
WIN_MEAN with the sum, eight fraction bits appended, shifted right by LOG2N,
increments WINDOWS and pulses the stream's WIN cause, and the sum and count
restart. The frame event reaches the window one cycle after the frame's last
egress beat, and WIN_MEAN, WINDOWS and the WIN cause all change at the end of
that cycle. A frame delivered in the cycle of a WIN_CFG
write still counts in the old window and can complete it. Frames from the
next cycle on count in the new window.

Verification
~~~~~~~~~~~~

``make stat-test`` runs the unit against an independent Python model
(``dv/stat/stat_test.py``) for both builds and three seeds each. Stimulus
alternates bursts of one-beat egress frames every cycle with one-beat input
frames that end every other cycle on both ports, a small set of entries so
that consecutive updates meet in one word, aborts, multi-beat frames,
snapshots during bursts (including two snapshots two cycles apart), window
restarts and LOG2N of 0 to 12. After every snapshot every counter of both
streams is read while counting goes on.

Two phases of about 2,400 cycles then run the worst update load. Each input
port offers a frame in every cycle (one beat, or two beats for one frame in
eight) and ends one in about four cycles of five, with TREADY random in ten
cycles of every forty and with aborts. The egress delivers a one-beat frame in
every cycle and the TRX encoder ends a frame every three cycles. A snapshot is taken under this
load and every counter is read right after it, so the reads meet updates of
the ending interval still in the pipeline and the updates of the next one.

The test also checks these timing rules:

- Every counter read returns the interval of the last snapshot, with at most
  four cycles from the request to the acknowledge.
- An acknowledge never comes without a request.
- ``o_win_done`` pulses one cycle after the last egress beat of a window, and
  the mean and count change in the next cycle.

==========================================  ==========  =============
Figure (seed 1)                             TRX         RX2
==========================================  ==========  =============
Counter reads checked                       4,576       4,576
Reads under the worst update load           832         832
Longest read, request to acknowledge        4           4
RAM words written                           27,152      21,048
Most RAM words written in one cycle         4           3
Cycles with three or more words written     1,297       390
Longest run of egress frames, cycles        2,405       2,403
Same word updated in consecutive cycles     3,084       1,546
Windows completed, stream 0 and stream 1    6,244, 0    3,112, 3,156
==========================================  ==========  =============

Encoder
-------

The encoder of the TRX build is a chain of four units. Frames overlap in it,
so the row sums of one frame are formed while earlier frames are in
back-substitution or leave on the output. Every stage moves on a valid/ready
handshake, and every ready is derived from flops of the next stage.

==============  ==============================================================
Unit            Job
==============  ==============================================================
btn_enc_in      Header lookup, length checks and abort, a four-beat input
                queue, split of each 16Z-bit beat into two 8Z-bit groups
btn_enc_acc     Row sums of one group of eight columns a cycle, and the
                transmitted information words
btn_enc_par     Back-substitution over the staircase in six stages
btn_enc_out     Parity insertion in transmitted order, four-beat output queue,
                bank release
==============  ==============================================================

A frame gives ceil((K - S) / 8Z) groups. Groups wholly inside the shortened
part are never formed, so the group count never exceeds the frame's coded
beats and the output is the only bound on the rate. Bits of bytes not kept,
bits after an early TLAST or an abort, and bits past K - S enter as zeros.

Row sums
~~~~~~~~

The table is read in the cycle a group enters the accumulator stage, so the
group and its table word meet one cycle later. Each of the eight columns of
the group is rotated by its shift and XORed into the accumulator of every row
in which it has a block. Columns at or above 40 - M are skipped, because the
encoder copy returns the parity blocks too. The sums of a frame leave with its
last group, and the accumulators restart with the first group of the next
frame.

With puncturing, the transmitted information starts 2Z bits into group 0, so
transmitted word w is built from groups w and w + 1 when group w + 1 passes.
The last word of a frame is written in the cycle after its last group, which
is always free because the first group of a frame writes nothing. The words
wait in a 32-word RAM (``btn_ram_1r1w``) for the output.

Back-substitution
~~~~~~~~~~~~~~~~~

With rot(x, h)[i] = x[(i + h) mod Z], the sums s_j and the staircase shifts
give the parity columns as

- t_j = rot(s_j, -h(j, j)) and d_j = h(j, j - 1) - h(j, j), all in one stage,
- p_0 = t_0 and p_j = t_j xor rot(p_(j-1), d_j), two columns a stage in five
  stages.

Rows at or above M are cleared in the first stage and left out of the chain.
A stage takes a frame only when it is empty. Frames reach the accumulator at
least two cycles apart, so this costs no throughput and keeps the stage
controls local.

Output
~~~~~~

Beat b of a frame carries sequence bits 8Zb to 8Zb + 8Z - 1. While the beat
still holds information bits, the next transmitted word is read from the RAM.
The parity part is the 10Z parity bits shifted to start at sequence position
K - S - P, which is a right shift by 8Z minus the information bits left, in
units of eight bits (four at Z = 4). The issue stage shifts the parity and
reads the RAM, and the next cycle ORs the two into the output queue. Beats
are issued only while the queue and the stage in front of it hold fewer than
four beats, so TVALID and the data come from flops and a full queue never
loses a beat. The bank reference is released in the cycle after the last
beat is accepted.

Code table copy
~~~~~~~~~~~~~~~

Each bank keeps three copies of its shifts, all written by the same register
access: the decoder copy by groups of four rows, the encoder copy by groups of
eight columns (all ten rows), and a staircase copy with h(j, j) and
h(j, j - 1) of every row of each code. An encoder read of bank b, code n and
group g returns the masks and shifts of the group and the code's staircase in
the next cycle. The decoder and the encoder never share a read port.

The block masks are held in flops, in a module of their own beside each
bank's RAMs. The two banks are built from the same two modules with the same
parameters, so each module is laid out once. ``btn_ctab`` keeps the register
sequence, the write checks, the code settings and the open bank.

=====================  =========  =============================================
Module                 Instances  Contents
=====================  =========  =============================================
``btn_ctab_bank``      2          Decoder, encoder and staircase copies of the
                                  shifts of one bank in RAM
``btn_ctab_mask``      2          Block masks of one bank (3,200 flops for
                                  eight codes), the clear of a code on a CODE
                                  write, the block write of CT_DATA and three
                                  registered reads
``btn_ctab_commit``    1          Active MCS maps, commit landing and the
                                  reference count of each bank
=====================  =========  =============================================

Each mask read takes one cycle, as the RAM reads do, so the masks and the
shifts of a read arrive together:

- the decoder read gives four rows of one code,
- the encoder read gives eight columns of every row of one code,
- the register read gives one row for the write checks and CT_DATA reads.
  It is made in the first cycle of every code-table request in both banks,
  and the open bank's row is used.

Input timing
~~~~~~~~~~~~

The header is checked by the same ``btn_mcs_lookup`` as at an LLR port, with
``STREAM`` set to 1. TREADY is a flop set while the input queue will have a
free entry in the next cycle. It is cleared in the cycle of an ING_ABORT write
of stream 1 when a frame is in progress, using the register block's warning in
the setup phase.
A length error found at a beat is reported a cycle later, so an abort and the
end of a new frame in one cycle count as two length errors.

Encoder results
~~~~~~~~~~~~~~~

Measured with ``make enc-test`` (random initial state, assertions on,
seed 1).

============================================  =============  ============
Run                                           Z = 16         Z = 64
============================================  =============  ============
Rate 9/10, source at 3 beats in 5 cycles      2,000 frames,  400 frames,
                                              5.00 cycles    5.00 cycles
                                              a frame, no    a frame, no
                                              TREADY-low     TREADY-low
                                              cycle          cycle
All codes and rate matching, saturated        no idle        no idle
source, output always ready                   output cycle   output cycle
============================================  =============  ============

The same target runs the whole TRX build at Z = 16 with one rate-3/4 code in
bank 0 for both directions (``btn_trx_duplex_tb``). LLR frames arrive back to
back and encoder frames at two beats in five cycles, 300 frames each way,
with both sinks always ready.

======================================================  ===================
Measure                                                 Result
======================================================  ===================
LLR TREADY low with TVALID high                         0 cycles
Encoder TREADY low with TVALID high                     0 cycles
Encoder output idle between first and last coded beat   0 cycles
Egress and encoder, first to last TLAST                 4.99 and 5.00
                                                        cycles a frame
======================================================  ===================

HARQ combining
--------------

``btn_fh`` places ``btn_harq`` on the whole write interface between the
ingress and the LLR buffer. The words, slot, word index, last flag and
descriptor pass through it together, so the buffer queues a frame at its own
fifth write exactly as in the other builds, and a frame can never be
dispatched before its last combined word is in the buffer. The encoder
stream never passes through the unit.

Decision
~~~~~~~~

The process state (valid, bank, code, S and a two-bit transmission count for
each of the 16 processes) sits in reset flops. The ingress hands the header
(``harq_hdr_t``) to the unit in the header acceptance cycle, and the decision
comes back combinationally from the state of that cycle. The ingress stores
the returned ``harq_status_t`` in the frame descriptor, so the decision
travels with the frame's words and later with its ROB entry to the egress
TUSER. No queue of decisions is needed, and a decision can never be paired
with the wrong frame.

The state is updated at the end of the cycle in one pass: the decision of the
cycle first, then the clears of the cycle (HARQ_FLUSH bits, the length error
or abort of the frame in progress, and a bank open compared against the bank
fields the decision leaves). The flush pulse comes from ``btn_csr`` in the
write's access cycle and the bank-open pulse from ``btn_ctab`` in the
CT_WSEL completion cycle, which are the cycles the interface defines, so no
event is moved against a header acceptance.

The ingress raises the drop for a good-header frame in the cycle it accepts
the beat that shows a length error (``beat_err``), and in the cycle an abort
closes the frame. The next first beat of the port cannot be accepted before
the following cycle, so the clear always lands first.

Word pipeline
~~~~~~~~~~~~~

=====  ========================================================================
Stage  Work
=====  ========================================================================
A      Input register, RAM address 5p + w from the descriptor's process, RAM
       read for a combined frame
B      Read data meets the word, per-LLR sat(stored + new) to -15..+15
C      Output register toward the LLR buffer, and the RAM write of the
       stored value in its first cycle
=====  ========================================================================

All three stages move together whenever C is empty or taken, so the unit
takes and gives one word a cycle with no gap between frames, and
``o_wr_ready`` is a single gate. A word of a combined frame reads the RAM
from the address register of stage A. When stage B stalls, the sum is kept
in the word's own data register, because stage A reads again in every
cycle. Every word is written, a combined one with the sum.

Words of one process and word index are five words apart, because every
frame is exactly five words. The pipeline holds at most three words and
writes a word in its first cycle in stage C, so the write of an earlier
frame's word always ends before a later frame reads the same address, under
any stall pattern, and no forwarding is needed. Assertions check this order
against the words in B and C, check that a read address has been written
since reset, and check that only words of frames decided combined read the
RAM. The unit adds three cycles between the ingress and the buffer.

The RAM is 80 words of 40Z bits behind ``btn_ram_1r1w``, as many bits as the
LLR buffer (40 ``fakeregfile_128x64`` tiles at Z = 64).

Reorder buffer
--------------

The ROB allocates an entry at dispatch and links it into its stream's list in
dispatch order. A core's result is written into a result buffer taken at
unload start, and the entry is marked done with its last beat. Unloads never
wait on this order, because the entry was allocated at dispatch. The list head
of each stream is the stream's next frame, and it can leave once it is done.

The ROB starts at most one unload a cycle, round robin over the cores with
``o_done``, and starts the same core again only after its last beat. Beat b
of a start in cycle t therefore arrives in cycle t + UNLOAD_LATENCY + b, and
two starts never put beats on the same result RAM in one cycle, so the beats
of successive unloads follow back to back. The ROB writes each beat to the
result buffer taken at its start, which it keeps in a shift register indexed
by the start's age. Every start takes a buffer in its own cycle, and a buffer
is always free for a done core because every frame in a core holds an entry.

Delivery reads one frame at a time, one beat a cycle, into a two-word egress
buffer. A frame is chosen when the previous frame's last beat is read, so
frames leave back to back. In RX2 the choice goes to the stream that did not
send the previous frame when both heads are done.

The choice stays open until the frame's first beat is read, and that read
waits for a cycle in which the egress path (the read register and the
egress buffer) is empty or the egress output accepts a beat. If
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
