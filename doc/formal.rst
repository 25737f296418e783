Formal proofs
=============

The proofs run at the proof size (Z = 4, two cores of two slots, two codes
per bank). A proof of the whole top does not converge under k-induction, so
each property is proven on the smallest unit that owns it. The unit is
instantiated from ``rtl/`` unchanged inside a wrapper under ``dv/formal/``,
and the wrapper drives its inputs from a free environment. The environment
obeys the interfaces of ``doc/interface.rst`` and ``doc/architecture.rst``,
and every rule it relies on is written as an ``assume`` in the wrapper.

Yosys reads SystemVerilog through ``read_slang`` and accepts only immediate
assertions for proofs, so the wrappers check every property as an immediate
assertion over their own record of the traffic. The same properties are
written again as concurrent SVA in ``btn_top_sva``, ``btn_ctab_sva`` and
``btn_core_sva``, which ``btn_sva_bind.sv`` binds into every top-level
testbench build.

Running
-------

``make formal`` runs every proof and fails when any of them fails, ends
undecided or takes longer than ``FORMAL_TIMEOUT`` (600 s each). Results go to
``BUILD_DIR/formal/<run>``. A single proof runs as ``make formal-<run>``, for
example ``make formal-rob_rx2``. The target is outside ``make ci`` until
every unit runs at the top level.

``make formal-cover`` runs the wrappers in bounded cover mode with
``FORMAL_COVER`` defined, and fails when any cover statement is not reached.
It shows that the assumptions leave the traffic of interest possible, so a
proof cannot pass by constraining it away. It is not part of ``make formal``.

Properties
----------

We prove the four properties below. Each is split over the units that
together carry it, and the parts chain by assume-guarantee: what one proof
assumes of its neighbour is proven as an assertion on that neighbour, or is
listed under the parts left out.

Order per stream
~~~~~~~~~~~~~~~~

Frames of a stream leave in the order of their header acceptance, and none is
lost or duplicated.

- ``disp`` (``btn_disp``). The wrapper numbers the frames of each stream's
  arrival FIFO head in pop order and sends the number in the MCS entry field
  of the descriptor. Every ROB allocation must carry the next number of its
  stream, and at most one popped frame per stream may wait for its
  allocation. The FIFO heads hold until popped.
- ``rob`` (``btn_rob``). The wrapper allocates entries with a free stream and
  numbers them per stream in the entry field, which the ROB copies to TUSER.
  Every egress beat must carry the oldest number of its stream that has not
  left, and a frame must be outstanding. Abstract cores return each pending
  entry once, in any order, with three unload beats from the third cycle
  after the start. The delivery choice is followed through its put-back: a
  chosen frame whose first beat has not been read can return to the head of
  its list while a frame of the other stream takes its place. The
  occupancy output and the per-stream occupancy outputs must equal the
  number of entries in use, in all and per stream.

Bank of a frame
~~~~~~~~~~~~~~~

No bank is written while it is active or referenced, and every frame uses the
bank it took at header acceptance.

- ``ctab`` (``btn_ctab``). Active follows the specification (a valid entry
  of an active map, or of a shadow map with its commit pending, names the
  bank). Referenced is the wrapper's own count of header acceptances less
  releases by the ROB and by the encoder. Both release ports are free, may
  fire in the same cycle and release only references still held. No shift
  write, code setting write or block mask write may reach a bank that is
  active or referenced, and the code settings of such a bank must hold.
- ``disp``. Each allocation carries the bank of the frame that was popped,
  is made only while the ROB is ready, the three row reads that follow read
  that bank and code, and the three load beats carry the ROB entry of the
  allocation. The stream weights, the reserves and the ROB held counts are
  free inputs, so the result holds for any dispatch policy setting.
- ``rob``. Every reference release follows the last unload beat of a frame
  by one cycle and names the bank the frame was allocated with, and no
  release happens otherwise.

Completion bound
~~~~~~~~~~~~~~~~

``core`` (``btn_core``) proves that every frame is done within
4 x M x max_iter + 8 cycles of its load end, counted from the cycle after the
last load beat, with M and max_iter as sent on the load bus. The iteration
limit of each stream is a free input that can change in any cycle, which
covers any governor.

Commit landing
~~~~~~~~~~~~~~

``ctab`` proves that a pending commit lands in the very cycle of its stream's
frame boundary (a TLAST accepted, an abort, or the port between frames with
TVALID low) and in no other cycle, and that the active map then equals the
shadow map. A commit therefore completes within one frame time of the
boundary. The frame time is the time a port takes to accept a full-length
frame at full rate, 5 cycles on the TRX port and 10 cycles on an RX2 port.

Results
-------

Every proof is unbounded. The dispatcher proofs use abc pdr, and the others
use k-induction with yices, where the depth is the induction length.
Runtimes are from one run of ``make formal`` (113 s in all) on the shared
8-core machine with a load average near 18. An earlier run of the same
proofs under heavier load, before the occupancy checks were added to
``rob``, took 270 s in all and up to 107 s for one ROB run.

============  =========  =====  ===========  =====  ======  ========
Run           Unit       Build  Engine       Depth  Result  Runtime
============  =========  =====  ===========  =====  ======  ========
rob_trx       btn_rob    TRX    k-induction  12     pass    10 s
rob_rx2       btn_rob    RX2    k-induction  12     pass    49 s
disp_trx      btn_disp   TRX    pdr          --     pass    2 s
disp_rx2      btn_disp   RX2    pdr          --     pass    2 s
ctab          btn_ctab   both   k-induction  2      pass    12 s
core          btn_core   both   k-induction  6      pass    30 s
============  =========  =====  ===========  =====  ======  ========

Every cover statement was reached in one run of ``make formal-cover``
(58 s in all, same machine). The table gives the cycle of the first trace
that reaches each one.

==========  =============================================  =====
Run         Cover                                          Cycle
==========  =============================================  =====
cover_rob   A chosen frame goes back to its list (RX2)     16
cover_rob   Last egress beat of a stream 1 frame           11
cover_rob   Third frame of stream 0 leaves                 19
cover_disp  ROB allocation for stream 1 (RX2)              4
cover_disp  Third ROB allocation for stream 0              10
cover_disp  Last load beat of a frame                      9
cover_ctab  Encoder release of a bank's last reference     6
cover_ctab  Shift write to bank 0                          9
cover_core  Slot 0 in its third iteration                  37
cover_core  Unload start of a frame with max_iter 3        21
==========  =============================================  =====

Helper invariants are assertions in the same wrappers, so they are proven
together with the properties. The ROB proof ties every entry to a record of
its stream, number, bank and state, and states the free list, the stream
lists and the words on their way to the egress in terms of that record. A
chosen frame with no beat read keeps the link to the next frame of its
stream, and the stream's tail stays valid, so a put-back leaves a sound list.
The core proof counts the layers issued per slot since load end and ties them
to the slot's iteration and layer counters.

Parts left out
--------------

- The ROB proof runs with 3 entries instead of 72, two cores and unload
  beats exactly three cycles after the start, as the core built here sends
  them. Three entries are the fewest with which the put-back can happen,
  because it needs a frame in the egress buffer, a fresh frame of the same
  stream and a done frame of the other stream. Result data and the status
  fields other than the tag are free.
- The dispatcher proof assumes that a ready ROB stays ready until the next
  allocation, which holds because only the dispatcher takes entries. The
  ROB tag and held counts are otherwise free, and the stream wait output is
  not checked.
- The ingress and the LLR buffer are not proven. That a frame enters its
  stream's arrival FIFO in header acceptance order, and that the FIFO head
  holds until popped, is assumed by ``disp`` and checked only by the
  simulation twins. So is the ingress rule that a header takes the bank of
  a valid entry of its stream's active map, which ``ctab`` assumes.
- ``ctab`` assumes that the register block holds a code-table request until
  its acknowledge, runs one APB access at a time and rejects a shadow write
  while the stream's commit is pending. Only the VALID and BANK fields of the
  shadow maps are free, the others are 0. The block masks of both banks are
  cut points, because they only steer the write checks, so the proof also
  covers writes that the checks would reject.
- ``core`` cuts the flip flag of P4 and the parity failure flag of P3, so
  early termination can fire after any iteration. LLRs, APP values and check
  messages are free.
- Reset is asserted in the first cycle of every proof and not again.
- The time from a COMMIT write to the frame boundary depends on the source.
  A source that stops mid-frame delays it until ING_ABORT.

Simulation twins
----------------

The twins run in every top-level test and must stay silent on every passing
test. ``btn_ctab_sva`` counts the encoder releases as well as the ROB
releases, because in TRX builds the encoder holds a bank reference for each
of its frames.

We ran ``rates`` and ``commit_switch`` on ``trx_z16_c2``, and ``rates``,
``commit_switch`` and ``egress_alt`` on ``rx2_z16_c2``. No twin fired in any
of them, but only two tests passed, because two checks of the testbench
itself predate the encoder and the governor:

- On ``trx_z16_c2`` both tests fail from cycle 4 on the testbench check
  that the encoder port stays idle, and stop after 20 errors. With that check removed from a copy of the
  testbench outside the repository, ``commit_switch`` passed and ``rates``
  ran to its end.
- ``rates`` on both builds reports frames cut by the governor as errors,
  because the test does not declare the governor present.
- ``commit_switch`` and ``egress_alt`` on ``rx2_z16_c2`` passed.

====================  ==============  =========================================
Assertion             Bound into      Check
====================  ==============  =========================================
a_alloc_order         btn_top         A ROB allocation carries the MCS entry
                                      and bank of its stream's oldest accepted
                                      header not yet allocated
a_row_bank            btn_top         The three row reads after an allocation
                                      read its bank
a_release_bank        btn_top         A release follows a last unload beat by
                                      one cycle with the frame's bank
a_egress_order        btn_top         Every egress beat carries the MCS entry
                                      of its stream's oldest frame not yet
                                      delivered
a_write_idle_bank     btn_ctab        No shift write to an active or
                                      referenced bank
a_commit_at_boundary  btn_ctab        A commit lands exactly when pending at
                                      a frame boundary
a_commit_copy         btn_ctab        The landing copies the shadow map
a_completion_bound    btn_core        A running slot is done within
                                      4 x M x max_iter + 8 cycles
====================  ==============  =========================================
