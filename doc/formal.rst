Formal proofs
=============

A proof of the whole top does not converge under k-induction, so each
property is proven on the smallest unit that owns it. The unit is
instantiated from ``rtl/`` unchanged inside a wrapper under ``dv/formal/``,
and the wrapper drives its inputs from a free environment. The environment
obeys the interfaces of ``doc/interface.rst`` and ``doc/architecture.rst``,
and every rule it relies on is written as an ``assume`` in the wrapper. The
proofs chain by assume-guarantee: what one proof assumes of a neighbouring
unit is proven as an assertion on that unit, or is listed under
`Parts left out`_.

Most proofs run at the proof size (Z = 4, two cores of two slots, two codes
per bank). The ROB, LLR buffer, ingress and statistics update proofs shrink
their units further, as listed under Parts left out. The governor and the
statistics unit have no size parameter, so the ``gov`` and ``statcap``
proofs, and the statistics unit inside the ``csr`` proof, run at the product
size.

Yosys reads SystemVerilog through ``read_slang`` and accepts only immediate
assertions for proofs, so the wrappers check every property as an immediate
assertion over their own record of the traffic. The same properties are
written again as concurrent SVA in ``btn_top_sva``, ``btn_ctab_sva``,
``btn_core_sva``, ``btn_stat_sva``, ``btn_lbuf_sva``, ``btn_csr_sva``,
``btn_ing_sva`` and ``btn_gov_sva``, which ``btn_sva_bind.sv`` binds into
every top-level testbench build. ``btn_enc_bind.sv`` binds ``btn_enc_sva``
into the TRX top-level builds and into the encoder testbench. These are the
`Simulation twins`_.

Running
-------

``make formal`` runs every proof and fails when any of them fails, ends
undecided or takes longer than ``FORMAL_TIMEOUT`` (600 s each). Results go to
``BUILD_DIR/formal/<run>``. A single proof runs as ``make formal-<run>``, for
example ``make formal-rob_rx2``. ``make ci`` runs the target.

``make formal-cover`` runs the wrappers in bounded cover mode with
``FORMAL_COVER`` defined, and fails when any cover statement is not reached.
It shows that the assumptions leave the traffic of interest possible, so a
proof cannot pass by constraining it away. It is not part of ``make formal``.

Properties
----------

Order per stream
~~~~~~~~~~~~~~~~

Frames of a stream leave in the order of their header acceptance, and none is
lost or duplicated.

- ``lbuf`` (``btn_lbuf``). The wrapper numbers the frames of each stream at
  the slot take and keeps a record of every slot (free, taken, queued,
  popped) in ``btn_lbuf_record``, which ``btn_lbuf_sva`` uses as well. The
  head of a stream's arrival FIFO must be valid exactly while a complete
  frame of the stream waits, and it must carry the oldest such frame with its
  slot and the descriptor written with its last word. The ingress ports take
  only offered slots and write the five words of their frames in take order,
  which ``ing`` proves (see `Ingress port`_). The dispatcher pops only valid
  heads and frees only popped slots, one cycle or more after the pop.
- ``disp`` (``btn_disp``). The wrapper numbers the frames of each stream's
  FIFO head in pop order and sends the number in the MCS entry field of the
  descriptor. Every ROB allocation must carry the next number of its stream,
  and at most one popped frame per stream may wait for its allocation. The
  FIFO heads hold until popped.
- ``rob`` (``btn_rob``). The wrapper allocates entries with a free stream and
  numbers them per stream in the entry field, which the ROB copies to TUSER.
  Every egress beat must carry the oldest number of its stream that has not
  left, and a frame must be outstanding. Abstract cores return each pending
  entry once, in any order, with three unload beats from exactly the third
  cycle after the start. The delivery choice is followed through its
  put-back, in which a chosen frame whose first beat has not been read
  returns to the head of its list while a frame of the other stream takes
  its place. The total and per-stream occupancy outputs must equal the
  entries in use.

Bank of a frame
~~~~~~~~~~~~~~~

No bank is written while it is active or referenced, and every frame uses the
bank it took at header acceptance.

- ``ctab`` (``btn_ctab``). Active follows the specification (a valid entry
  of an active map, or of a shadow map with its commit pending, names the
  bank). Referenced is the wrapper's own count of header acceptances less
  releases by the ROB and by the encoder. A header takes the bank of a valid
  entry of its stream's active map, which ``ing`` and ``enc`` prove. Both
  release ports are free, may fire in the same cycle and release only
  references still held. No shift write, code setting write or block mask
  write may reach a bank that is active or referenced, and the code settings
  of such a bank must hold.
- ``disp``. Each allocation carries the bank of the popped frame and is made
  only while the ROB is ready. The three row reads that follow read that bank
  and code, and the three load beats carry the ROB entry of the allocation.
  The stream weights, the reserves and the ROB held counts are free inputs,
  so the result holds for any dispatch policy setting.
- ``rob``. Every reference release follows the last unload beat of a frame
  by one cycle and names the bank the frame was allocated with, and no
  release happens otherwise.

Load stages, governor wait and unloads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``disp``. The cores' stage flags, slot flags, releases and next stops are
  free inputs, except that a stage flag falls only in the cycle of a first
  load beat to its core or the cycle after, and is low in the cycle after.
  A decision must go to an unparked core whose stage is free and that has no
  load in flight (from a decision to the cycle after its first beat), and a
  first beat must find its core's stage free in the previous cycle. The
  governor wait of a stream must be low unless, in the previous cycle, a
  frame of the stream was popped and not yet allocated, no load was decided,
  in flight or on the bus, and either no unparked core had an empty stage or
  a free slot or the stream's core reserve flag was low.
- ``rob``. At most one unload starts in a cycle, no two beats are written to
  the same result RAM in one cycle, and the start schedule of
  ``btn_rob_unload`` matches the cores' beat counters.

Slot ownership
~~~~~~~~~~~~~~

``lbuf`` proves that a slot is offered to a port only while no frame holds
it, from its free to its next take, and that the two RX2 ports are never
offered the same slot. The occupancy of each stream must equal the number of
slots its frames hold. The reserves and the first-beat wait flags are free
inputs, so the result holds for any reserve setting. The same proof shows
that an RX2 port whose word write waits for the other port is granted in the
next cycle, so a write waits at most one cycle.

Counter updates
~~~~~~~~~~~~~~~

``stat`` (``btn_stat_rmw``) proves that no counter update is lost or counted
twice. The wrapper picks one entry, a free input held after reset, and keeps
a shadow count per bank of every increment offered to it. An update that a
snapshot drops on its way to the bank being cleared does not count, and the
snapshot clears the shadow count of that bank. The properties are:

- Whenever neither stage B nor stage C holds an update of the entry, the
  stored word (0 while its stale flag is set) equals the shadow count.
- Every update in stage B adds its increment to the count of all earlier
  updates of its bank and entry, which covers the forwarding from stages C
  and D.
- A register read of the entry returns the shadow count of the frozen bank.

Updates may come every cycle, to any entry and either bank, and back to back
on the same entry. Snapshots are at least two cycles apart, and a read waits
until the frozen bank has drained and never meets a snapshot or an update of
the frozen bank, as the unit requires. ``btn_stat`` gives each stream its own
units for frame counts and backpressure sums, so one update per cycle and unit
is the highest event rate of both streams together.

Event capture
~~~~~~~~~~~~~

``statcap`` (``btn_stat`` with both update units of each stream and their
RAMs) proves that a STAT read returns the counts that the statistics section
of ``doc/interface.rst`` assigns to the last completed interval. The wrapper
watches one stream and one MCS entry, and counts every event of that entry
at the ports of ``btn_stat``:

- A delivered frame counts in the cycle its last egress beat is accepted,
  with the stream, entry and status on TUSER. It adds 1 to FRAMES, to
  PARITY_FAIL when parity_ok is clear, to GOV_CUT when gov_cut is set and to
  the ITER bin of its iteration count, and its flip count to CORRECTED. A
  last beat held by TREADY low does not count.
- In TRX, a frame of stream 1 counts in FRAMES when the encoder output
  reports it.
- A stall (TVALID high, TREADY low) is charged to the frame in progress, or
  to the frame whose first beat is offered. The stalls of a frame are added
  in the cycle its last beat is accepted or an abort closes it, and a stall
  in the cycle of the abort goes to the next frame.

An event in the cycle of a STAT_SNAP write belongs to the interval that the
write ends. The properties are:

- A STAT read of the entry returns the wrapper's count of the last completed
  interval for all 13 counters, which is 0 before the first snapshot. A read
  of a counter index from 13 to 15 returns 0.
- When the watched stream has an egress, its WIN_MEAN, WINDOWS and window
  completion pulse equal those of a reference window. The reference adds the
  iterations of every delivered frame and, at the 2^LOG2N-th frame, takes
  MEAN as the sum shifted left by 8 and right by LOG2N, which is exact for a
  power of two. A WIN_CFG restart clears the reference window before a frame
  delivered in the cycle of the restart input, because that input follows
  the register write by one cycle. In TRX the window outputs of stream 1 must
  stay 0.

The proof runs at the product parameters: 2 streams of 16 entries, 13
counters of 32 bits, and 2^12 frames at most per window. The frame count RAM
of a bank is six ``fakeregfile_64x64`` macros, modeled by their simulation
model, and the backpressure RAM is flops. The watched entry is a free input
held after reset. The watched stream is a parameter with one run per stream
and build, because with the stream free the runs took 251 s (TRX) and 272 s
(RX2).

Besides the ports, the wrapper reads the pipeline registers of the two update
units through ``btn_stat_tap``, which is bound into every ``btn_stat_rmw`` and
packs them into one record per unit. The helper invariants tie the wrapper's
counts to the word of the watched entry in both units, per bank, as in
``stat``, with the registered event in front of stage B counted as well. They
also tie the wrapper's record of the watched port to the frame flag, entry
and stall sum of ``btn_stat``, the read in flight to the selected unit's read
data, and the reference window to the frame count, sum, length and iteration
registers of ``btn_stat``. With them the induction closes at depth 1, so
every frame counter of the entry is followed at once.

The wrapper assumes only the rules below of the ports of ``btn_stat``.

=================================================  ===========================================
Assumption                                         Reason
=================================================  ===========================================
Two snapshots are at least two cycles apart        Proven by ``csr``
No snapshot while a STAT read is requested         Proven by ``csr``
A read request holds, with its stream, entry and   Proven by ``csr``
counter, until its acknowledge
Every TRX egress frame is of stream 0              The TRX egress delivers decoded frames only
LOG2N is at most 12 and changes only in a cycle    Proven by ``csr``
with the window restart
TREADY is low in a cycle in which an abort         Proven by ``ing`` and ``enc``
closes a frame
A stalled first beat stays offered with its TUSER  AXI4-Stream source rule
LOG2N is at its reset value in reset               WIN_CFG is reset with the unit's own copy
                                                   (see `Parts left out`_)
Reset in the first cycle only                      As in every proof here
=================================================  ===========================================

Error counters and STAT reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``csr`` proves the HDR_DROP and LEN_ERR registers, the snapshot pulse and the
wait states of every STAT read at the APB pins. The wrapper connects
``btn_csr`` to a whole ``btn_stat``, so the acknowledge of a STAT read comes
from the statistics unit itself. The event inputs of both units are free, and
header and length errors may come on both streams in any cycle, together or
not. HDR_DROP and LEN_ERR count from reset and take no part in the snapshot.
The wrapper picks one of the four registers, a free input held after reset,
and counts its events. The properties are:

- A read of the watched register has no PSLVERR and returns the events of
  every cycle after reset up to two cycles before its PREADY cycle, which is
  the value of the cycle before. A read set up in the reset cycle returns 0.
- ``o_stat_snapshot`` is high exactly in the access cycle of a STAT_SNAP
  write of 1 with PSTRB of 0xF.
- A STAT read has exactly two wait states. When its first access cycle is
  less than four cycles after the access cycle of a STAT_SNAP write, it has
  two to four. A read set up in the reset cycle counts as far from any
  snapshot. PRDATA carries the read data of ``btn_stat``, and PSLVERR is low.
- Every transfer other than a STAT read or a code-table access answers in
  its first access cycle.

The wrapper assumes only the rules below.

===========================================  ===========================================
Assumption                                   Reason
===========================================  ===========================================
PENABLE is high only in the cycle after a    APB4 master rule
setup cycle or in an access cycle without
PREADY, and always with PSEL
A transfer holds PWRITE, PADDR, PWDATA and   APB4 master rule
PSTRB until PREADY
The code table acknowledges only while       Proven by ``ctab``
``o_ct_req`` is high
A commit becomes pending only in the cycle   Proven by ``ctab``
after a code-table acknowledge
Reset in the first cycle only                As in every proof here
===========================================  ===========================================

The helper invariants tie the wrapper's count to the counter flop of the
register block, and the request and acknowledge of a STAT read to the access
phase. They bound the busy stages of the four update units by the cycles
since the last snapshot (stage A one cycle, stage B two and stage C three),
and the issue of a read by the waits so far. The induction needs depth 2,
because depth 1 does not close. The register block runs at the proof size
(8 ROB entries), which changes only the ID value and the range checks. The
build changes the ID value and the source of the stream 1 frame events, so
both builds run.

Register block outputs
~~~~~~~~~~~~~~~~~~~~~~

The same ``csr`` runs prove the rules that the ingress, code table and event
capture proofs assume of the register block, so each of those assumptions is
a proven assertion. The code-table acknowledge, its read data and its error
flag are free, and the acknowledge may come after any delay. No further
helper invariants are needed.

=====================================================  ==========================================
Property                                               Assumption it discharges
=====================================================  ==========================================
An abort comes exactly in the cycle after its          ``ing``: an abort comes one cycle after
look-ahead, and exactly in the PREADY cycle of an      its look-ahead
accepted ING_ABORT write with the stream's bit set
Every valid entry of a shadow map has a SHORTEN of     ``ing`` and ``enc``: a valid MCS entry has
whole bytes up to 16Z, a MAX_ITER of 1 to 8 and a      a shortening of whole bytes up to 16Z
CODE below NUM_CODES
A code-table request holds until its acknowledge. It   ``ctab``: the register block holds a
is high only in an access cycle of a code-table        code-table request until its acknowledge
access and carries that transfer's PWRITE, PADDR and
PWDATA
No shadow map changes while a code-table request is    ``ctab``: a shadow map changes only
high, in the cycle after one that was not              between code-table accesses and never
acknowledged, or while its stream's commit is pending  while its commit is pending
Two snapshots are at least two cycles apart, and no    ``statcap``: the same rules
snapshot comes with a STAT request
A STAT request holds with its stream, entry and        ``statcap``: the same rule
counter until its acknowledge
LOG2N of each stream is at most 12 and changes only    ``statcap``: the same rule
in a cycle with the window restart
=====================================================  ==========================================

A code-table access is a word-aligned transfer to CT_WSEL, COMMIT,
COMMIT_STS, CODE, MCS_ACTIVE or CT_DATA, and for a write PSTRB is 0xF. It
raises its request in its first access cycle, also when it was set up in the
last reset cycle, and has PREADY exactly in the cycle of the acknowledge,
with PSLVERR equal to the error flag and PRDATA equal to the read data, or 0
with the error. Its wait states are therefore the cycles from its first
access cycle to the acknowledge.

An ING_ABORT write set up in the last reset cycle aborts in the first cycle
after reset, and its look-ahead falls in the reset cycle. The ``ing`` wrapper
therefore keeps its copy of the look-ahead without a reset. The port is idle
in that cycle, so such an abort closes no frame.

Completion bound
~~~~~~~~~~~~~~~~

``core`` (``btn_core``) proves that every frame stops within
4 x M x max_iter + 8 cycles of its entry into a slot, counted from the cycle
after the entry, with M and max_iter as sent on the load bus. The iteration
limit of each stream is a free input that can change in any cycle, which
covers any governor.

The same run proves the two waits around the slots, with one unload round
U = (NUM_CORES - 1) x 3 + 5 cycles (8 at the proof size of two cores):

- A done slot waits at most SLOTS x U cycles for the result stage.
- A complete staged frame waits at most E + U cycles for a slot, where E,
  taken in the stage's first full cycle, is 0 with a free or done slot and
  otherwise the smallest left count of the running slots plus 7.

The wrapper assumes what the ROB guarantees, that it starts a done core
within (NUM_CORES - 1) x 3 cycles. The core asserts the same rule in
simulation (``a_unload_served``). Loads come whenever the stage is free, and
unload starts at any time while ``o_done`` is high.

Commit landing
~~~~~~~~~~~~~~

``ctab`` proves that a pending commit lands in the very cycle of its stream's
frame boundary (a TLAST accepted, an abort, or the port between frames with
TVALID low) and in no other cycle, and that the active map then equals the
shadow map. A commit therefore completes within one frame time of the
boundary, which is the time a port takes to accept a full-length frame at
full rate (5 cycles on the TRX port and 10 on an RX2 port). The same run
proves that the code table acknowledges only while a request is up and that
a commit becomes pending only in the cycle after an acknowledge, which
``csr`` assumes.

Ingress port
~~~~~~~~~~~~

``ing`` (``btn_ing`` with its word builder) proves that a port keeps the
rules that the ``lbuf``, ``ctab`` and ``statcap`` proofs assume of it. The
wrapper drives the port from a free LLR source, a free active map and code
settings, and a free buffer. It keeps two records. ``btn_ing_record``
follows the frames on the AXI4-Stream port and the good headers in order, and
``btn_lbuf_record``, the record of the ``lbuf`` proof, follows the slots that
the port takes and the words it writes. A header is good when its stream bit
names the port's stream, its MCS entry is valid and the entry's code is
valid.

=====================================================  ==========================================
Property                                               Assumption it discharges
=====================================================  ==========================================
A slot is taken only while the buffer offers one, and  ``lbuf``: a port takes only the slot
once per good header, at most one header behind        offered to it
Every word write is the next word of the port's        ``lbuf``: a port writes the five words of
oldest incomplete frame, in that frame's slot, with a  its frames in take order
word number below 5
Every word carries the port's stream and the MCS       ``lbuf``: the descriptor names the port's
entry and bank of its frame's header                   stream (the bank closes the bank chain)
A good header raises exactly one bank reference, to    ``ctab``: a header takes the bank of a
the bank of its valid entry in the active map, and a   valid entry of its stream's active map
bad header raises none and a header error
TREADY is low in a cycle in which an abort closes a    ``statcap``: the same rule, for the
frame                                                  ingress ports
At most four good frames wait for their last word      none, it bounds the record
After 96 quiet cycles in a row, every good frame has   none, it shows exactly one frame per good
its slot and its five words, whether TLAST, its        header, also after an abort or a length
length or an abort closed it                           error
=====================================================  ==========================================

A quiet cycle is one in which the port is between frames, TVALID is low, a
slot is offered and the buffer is ready for a write. The bound of 96 comes
from a weighted count of the work left, which falls in every quiet cycle: 2
for a queued beat, 1 for a beat in the input stage, 3, 2 and 1 for a word in
the three builder stages, and 4 for every step the engine has yet to fire.
The proof shows that the count plus the quiet cycles so far never exceeds
96. The other helper invariants tie the port state to the record, the beats
between the port and the step engine to their frames, and the words in the
builder stages, the engine's next step and a first beat waiting in the input
stage to consecutive words of the taken frames, from the oldest one on.

The wrapper assumes only the rules below.

===========================================  ===========================================
Assumption                                   Reason
===========================================  ===========================================
An abort comes one cycle after its           Proven by ``csr``
look-ahead
A valid MCS entry has a shortening of        ``csr`` proves it of the shadow maps, and
whole bytes up to 16Z                        a commit copies the shadow map
A valid code has 4 to 10 rows                The code table rejects other CODE writes
The buffer offers only a slot that no        Proven by ``lbuf``
frame holds
A slot is freed only after the last word     ``lbuf`` proves that only complete frames
of its frame                                 are popped, and assumes that only popped
                                             slots are freed (``a_free_popped``)
Reset in the first cycle only                As in every proof here
===========================================  ===========================================

``ing_trx`` has the TRX port (8Z lanes, five beats a frame, stream 0), and
``ing_rx2s0`` and ``ing_rx2s1`` have the RX2 ports (4Z lanes, ten beats a
frame, streams 0 and 1). The buffer has 4 slots, as in ``lbuf``.

Iteration governor
~~~~~~~~~~~~~~~~~~

``gov`` proves ``btn_gov`` against its own ports. The settings, the
occupancy and the core wait input of each stream are free in every cycle, so
the result holds for any logic that drives the wait input, including a change
of the rule that decides when a stream waits for a core slot. The properties
are:

- The limit is never above 8. It is below 2 only in the cycle after a
  setting with a step limit below 2, which GOV_LIM accepts (0 to 8). The
  cores apply max(2, limit), so the cap they use is 2 to 8 in every cycle,
  but that floor is in ``btn_core`` and outside this proof.
- A step is entered only in a cycle in which its stream waits for a core
  slot. With the settings unchanged, the limit does not fall in the cycle
  after one without a wait, so an egress stall never cuts a frame.
- In the cycle after one in which the occupancy is 0, or occupancy plus
  hysteresis is below every enabled threshold, the limit is 8. The empty
  buffer is what releases a step whose threshold is at or below the
  hysteresis, because occupancy plus hysteresis never falls below that
  threshold.

One helper invariant states the limit as the smallest limit of the entered
steps under the settings of the cycle before.

Encoder
~~~~~~~

``enc`` (``btn_enc`` with its input, row sum, back-substitution and output
units) proves the following at Z = 4 with two codes:

- A good header raises exactly one bank reference, to the bank of its valid
  entry in the active map. This is the ``ctab`` rule for stream 1 in TRX.
- Every coded beat carries stream 1 and the MCS entry of the oldest accepted
  frame that has not left, so coded frames leave in acceptance order and
  none is duplicated.
- A bank release comes exactly in the cycle after the last coded beat of a
  frame is accepted, with that frame's bank, so every frame releases its
  reference once.
- TREADY is low in a cycle in which an abort closes a frame, when the abort
  follows its look-ahead by one cycle as the register block raises them.
  This is the rule that ``statcap`` assumes of the encoder input.

Each header carries in its MCS entry field the number of good headers before
it, modulo 16, so a frame out of order shows on the coded TUSER. The map is
free, so the entry selects nothing else. A reordering by a multiple of 16
frames would not show. The helper invariants tie every stage that holds a
frame (output queue, assembly register, frame being issued, parity stages,
row sum stage, group stage, frame being split and input queue) to the record,
oldest first. Every accepted frame that has not left is therefore held in
order by the stages, and none is dropped or overwritten inside the encoder.

The wrapper assumes that a valid MCS entry has a shortening of whole bytes up
to 16Z, that a valid code is one of the built codes with 4 to 10 rows, and
reset in the first cycle only. The abort is free, with or without its
look-ahead, and so are the code-table words. The memories are mapped to
flops before the proof, so the data bits that no property reads drop out.

``encdrain`` proves that a held frame also leaves. The input is idle in a
cycle in which it is between frames and TVALID is low, and an idle cycle is
ready when the coded stream's TREADY is high as well. After 185 ready cycles
with the input idle since it was last busy, every accepted frame has left,
however many idle cycles with TREADY low come between them, so 185 quiet
cycles in a row suffice too. Before the input goes idle the source and TREADY
are free, so the bound holds from every state the encoder can reach,
including one with every stage full. The run uses the wrapper and environment
of ``enc`` and takes the order properties and their helper invariants, which
``enc`` proves, as assumptions. It is a run of its own because with the work
count inside ``enc`` the induction step had not finished after about 24
minutes. Its own invariants are:

- Every frame held by a stage has settings that the header lookup can give
  (4 to 10 rows, at least one information bit, and at most 40Z information
  and parity bits together). The frame being split is at a group from 1 to
  its last one.
- The group stage agrees with the frame being split. Its group number is 0
  exactly for a first group and is the frame's last group exactly for a last
  group. After any other group the input is one group further on in the same
  frame, and after a last group no frame is being split. A pending flush of
  a frame's last word meets only a first group or an empty group stage with
  no frame being split.
- The frame being issued has 1 to 40Z bits left, of which 4Z to 10Z are
  parity bits.
- The information word queue holds exactly the words the frames own, less a
  pending flush. A frame past the row sums owns every word its coded beats
  will read, the frame being issued the words of the beats it has still to
  issue, and the frame in the row sums those it has written. The queue is
  therefore never full while no frame is past the row sums, so a full queue
  cannot stop the group stage for good.
- A weighted count of the work left falls in every ready cycle and does not
  rise in an idle cycle with TREADY low. The count plus the ready cycles so
  far never exceeds 185.

The work count gives the output the cycles it needs to send what it holds
with TREADY high. That is one cycle for each beat in the output queue, in the
assembly register or still to be issued, plus up to two cycles in which the
queue is empty while the first beats move up. There are two such cycles when
the queue and the assembly register are empty and beats are left to issue,
and one when the queue is empty and the assembly register full, or when one
beat is queued, the assembly register is empty and beats are left to issue.
A frame that enters the output adds at most its five beats and two such
cycles, so a frame in parity stage k (0 to 5) counts 13 - k. The row sum
stage counts 14 and a last group in the group stage 15. A frame still to be
split counts 16, plus 1 for each of its groups after the next one. Any other
group in the group stage counts nothing, because with the input idle it
leaves only as the next group of its frame comes in. The output count falls
by one in every ready cycle in which the output holds anything and does not
rise in a cycle with TREADY low, every other move towards the output lowers
the count, and in a ready cycle the most advanced frame or group can always
move. With a bound of 184 the induction step fails, so 185 is the smallest
bound that this count proves.

Helper invariants
~~~~~~~~~~~~~~~~~

Helper invariants are assertions in the same wrappers, so they are proven
together with the properties. Those of the statistics, register block,
ingress, governor and encoder proofs are given with them above.

- The ROB proof ties every entry to a record of its stream, number, bank and
  state, and states the free list, the stream lists and the words on their
  way to the egress in terms of that record. A chosen frame with no beat read
  keeps the link to the next frame of its stream, and the stream's tail stays
  valid, so a put-back leaves a sound list.
- The core proof counts the layers issued per slot since its entry and ties
  them to the slot's iteration and layer counters and to the left count of
  the turnover logic. For the waits it keeps the age of the frame in the
  result stage, tied to the unload progress and to the time ``o_done`` has
  been high. Each done slot gets a budget in its first done cycle: the cycles
  the result stage may still be held plus one round for every done slot ahead
  of it in the stop-order queue. The budget counts down and is never below
  what it must still cover. The stage keeps the bound it took and is tied to
  the cycles left until an entry is possible: none with a free slot, the
  result stage's remaining time with a done slot, and otherwise the first
  remaining completion bound of a running slot plus U - 1.
- The statistics update proof ties the sum in stage C and the word written
  from stage D to the shadow count.
- The buffer proof states the FIFO count, pointers and entries, the free
  flags and the slot streams in terms of the slot record, and keeps the
  numbers of the taken and of the queued frames of a stream in a row and
  distinct.

The fronthaul build
-------------------

The ``btn_fh`` runs prove the same properties on the units with HARQ = 1,
and add the HARQ fields to their records:

- ``ing_fh`` checks that every word carries the HARQ status that the
  combiner returned at its header, that a drop is raised only inside a frame
  with a good header and names that frame's process, that every abort of
  such a frame drops it, and that the last word has len_err exactly when its
  frame was dropped.
- ``rob_fh`` checks that each frame leaves with the HARQ status it was
  allocated with.
- ``csr_fh`` covers HARQ_FLUSH, HARQ_VALID, the HARQ_MISS cause and the
  wait states of the STAT counters 13 to 15 of stream 0.
- ``statcap_fhs0`` and ``statcap_fhs1`` check the COMBINED, COMBINED_FAIL
  and MISS counts and the window that leaves combined frames out.

The ``ctab`` wrapper assumes that a register request holds its address and
data until the acknowledge, which the ``csr`` proofs prove of the register
block. ``btn_harq`` has no proof yet. Its decision, order and read rules are
checked only by its concurrent assertions in the unit bench (``make
harq-test``) and in the top-level ``btn_fh`` runs.

Results
-------

Every proof is unbounded and every run passes. The 21 runs of the two
released builds passed within a ``.ci/run``, and the five ``btn_fh`` runs
(``rob_fh``, ``ing_fh``, ``csr_fh``, ``statcap_fhs0`` and ``statcap_fhs1``)
passed on their own with ``make formal-<run>``. The dispatcher proofs use abc pdr and the others k-induction,
where the depth is the induction length. K-induction runs with Yices unless
the table says Bitwuzla. The ``lbuf`` induction step took over eight minutes
in Yices and about ten seconds in Bitwuzla. For ``statcap``, the induction
step of a reduced run (stream 0 and the frame counts only) had not finished
in Yices after two minutes and took 90 s in Bitwuzla. The other runs with
wide records (``csr``, ``ing``, ``enc`` and ``encdrain``) use Bitwuzla as
well.

Each runtime is the wall time of one run on a shared eight-core machine at a
load average between 6 and 24, so it shows the scale rather than a benchmark.
The longest run, ``rob_rx2``, takes 159 s against the 600 s timeout, and no
run of the encoder proofs used more than 60 MB. A run of ``make -j2 formal``
with 20 of the proofs (all but ``encdrain``) at a load average near 20 took
9 min 12 s, with 1,044 s of proof time and 635 s of solver process time.

=============  ============  =====  ======================  =====  ======  ========
Run            Unit          Build  Engine                  Depth  Result  Runtime
=============  ============  =====  ======================  =====  ======  ========
rob_trx        btn_rob       TRX    k-induction, Yices      12     pass    37 s
rob_rx2        btn_rob       RX2    k-induction, Yices      12     pass    159 s
rob_fh         btn_rob       FH     k-induction, Yices      12     pass    13 s
disp_trx       btn_disp      TRX    pdr                     n/a    pass    5 s
disp_rx2       btn_disp      RX2    pdr                     n/a    pass    7 s
ctab           btn_ctab      both   k-induction, Yices      2      pass    12 s
core           btn_core      both   k-induction, Yices      6      pass    105 s
stat           btn_stat_rmw  both   k-induction, Yices      4      pass    6 s
lbuf_trx       btn_lbuf      TRX    k-induction, Bitwuzla   2      pass    7 s
lbuf_rx2       btn_lbuf      RX2    k-induction, Bitwuzla   2      pass    16 s
statcap_trxs0  btn_stat      TRX    k-induction, Bitwuzla   1      pass    94 s
statcap_trxs1  btn_stat      TRX    k-induction, Bitwuzla   1      pass    56 s
statcap_rx2s0  btn_stat      RX2    k-induction, Bitwuzla   1      pass    72 s
statcap_rx2s1  btn_stat      RX2    k-induction, Bitwuzla   1      pass    71 s
statcap_fhs0   btn_stat      FH     k-induction, Bitwuzla   1      pass    127 s
statcap_fhs1   btn_stat      FH     k-induction, Bitwuzla   1      pass    62 s
csr_trx        btn_csr       TRX    k-induction, Bitwuzla   2      pass    10 s
csr_rx2        btn_csr       RX2    k-induction, Bitwuzla   2      pass    10 s
csr_fh         btn_csr       FH     k-induction, Bitwuzla   2      pass    10 s
ing_trx        btn_ing       TRX    k-induction, Bitwuzla   1      pass    11 s
ing_fh         btn_ing       FH     k-induction, Bitwuzla   1      pass    11 s
ing_rx2s0      btn_ing       RX2    k-induction, Bitwuzla   1      pass    11 s
ing_rx2s1      btn_ing       RX2    k-induction, Bitwuzla   1      pass    11 s
gov            btn_gov       both   k-induction, Yices      1      pass    1 s
enc            btn_enc       TRX    k-induction, Bitwuzla   1      pass    19 s
encdrain       btn_enc       TRX    k-induction, Bitwuzla   1      pass    45 s
=============  ============  =====  ======================  =====  ======  ========

Cover runs
~~~~~~~~~~

Every cover statement is reached in ``make formal-cover``. The table gives the
cycle of the first trace that reaches each one. ``cover_disp`` runs to depth
16, because the core choice is registered twice and the third allocation
comes two cycles later. The measured runtimes are 21 s (``cover_rob``), 2 s
(``cover_disp``), 20 s (``statcap_cover``), 16 s (``csr_cover``), 2 s
(``cover_gov``), 29 s (``cover_ingtrx``), 31 s (``cover_ingrx2``) and 6 s
(``cover_enc``). ``cover_ctab``, ``cover_core``, ``cover_stat`` and
``cover_lbuf`` have no runtime of their own on record.

=============  =============================================  =====
Run            Cover                                          Cycle
=============  =============================================  =====
cover_rob      A chosen frame goes back to its list (RX2)     15
cover_rob      Last egress beat of a stream 1 frame           11
cover_rob      Third frame of stream 0 leaves                 18
cover_rob      An unload start in the cycle after another     3
cover_disp     ROB allocation for stream 1 (RX2)              4
cover_disp     Third ROB allocation for stream 0              12
cover_disp     Last load beat of a frame                      9
cover_disp     Governor wait of stream 0                      3
cover_disp     Decision for a core with no free slot          3
cover_ctab     Encoder release of a bank's last reference     6
cover_ctab     Shift write to bank 0                          9
cover_core     Slot 0 in its third iteration                  41
cover_core     Unload start of a frame with max_iter 3        26
cover_core     A frame enters the slot that stopped, in its   25
               first done cycle
cover_core     Slot 1 waits in DONE while the stage is full   27
cover_stat     Update of the ending interval in stage B       2
               after a snapshot
cover_stat     Watched entry in stages B, C and D at once     4
cover_stat     Read of the watched entry, nonzero count       5
cover_lbuf     Every slot held                                3
cover_lbuf     RX2 write that waits for the other port        3
cover_lbuf     Head pop of stream 1 (RX2)                     7
cover_lbuf     Fifth take of stream 0, on a freed slot        9
cover_lbuf     Third head pop of stream 0                     17
statcap_cover  Read of a nonzero BACKPRESSURE count of the    8
               watched entry (RX2, stream 1)
statcap_cover  Read of a nonzero CORRECTED count              7
statcap_cover  Completed window of stream 1                   2
statcap_cover  Stall in the cycle of an abort that closes a   2
               frame
csr_cover      Nonzero read of each of HDR_DROP0, HDR_DROP1,  3
               LEN_ERR0 and LEN_ERR1
csr_cover      STAT read set up in the reset cycle            3
csr_cover      STAT read with two wait states less than four  5
               cycles after a snapshot
csr_cover      STAT read with four wait states                7
csr_cover      Code-table access with four wait states        5
csr_cover      Code-table access set up in the reset cycle    5
csr_cover      Abort of stream 1                              1
csr_cover      Abort of an ING_ABORT write set up in the      1
               reset cycle
csr_cover      Valid shadow entry of stream 1 with SHORTEN    2
               of 16Z
csr_cover      MCS_SHADOW write refused while its commit is   4
               pending
cover_gov      Limit 2 held through a cycle without a wait    3
cover_gov      Return to 8 after a cut, stream 1              3
cover_gov      Return to 8 at occupancy 0 from a cut by a     3
               step at or below the hysteresis
cover_ingtrx   Bad header that opens a frame                  1
cover_ingtrx   Abort that marks a queued beat                 2
cover_ingtrx   Last word of the second frame, length error    15
cover_ingtrx   Fifth slot take, on a freed slot               18
cover_ingrx2   The same four covers on RX2 port 1             1,2,
                                                              15, 18
cover_enc      Beat in an abort cycle that opens a frame      2
cover_enc      Coded beat of the second frame, length error   17
cover_enc      Second bank release                            20
cover_enc      Abort after its look-ahead that closes the     3
               third frame
=============  =============================================  =====

Planted faults
~~~~~~~~~~~~~~

Every wrapper was run against planted faults to show that it can fail. Each
fault was planted in a copy of the RTL outside the repository, and none is
in the RTL. The copy ran in bounded mode with the engine of its proof, and
every run in the table failed. The table gives the first failing step and
the assertion that failed, for the whole wrapper and, where that run was
made, with the helper invariants removed, which leaves only the properties. The bounds were
16 steps for ``statcap`` (``trxs0``, Yices), 12 for ``csr`` (``rx2``), 8 for
``ctab``, ``stat`` and ``gov``, 16 for ``lbuf`` (RX2), 48 for ``core`` and 20
for ``ing`` and ``enc``. A failure whose step was not recorded is marked
"fails".

=========  ===============================================  ===============  ===============
Run        Change in the copy                               Whole wrapper    Without helpers
=========  ===============================================  ===============  ===============
statcap    An abort no longer ends the frame's              4 (helper)       6 (read)
           backpressure sum
statcap    A last egress beat counts without TREADY         2 (helper)       7 (read)
statcap    An event in the snapshot cycle counts in the     2 (helper)       4 (read)
           next interval
statcap    A window completes under the length of the       2 (window)       2 (window)
           completion cycle, not of the delivery
csr        A length error is not counted in a cycle with    2 (helper)       3 (read)
           a header error of the same stream
csr        A HDR_DROP0 read includes an event of its setup  1 (read)         1 (read)
           cycle
csr        The snapshot pulse comes one cycle after the     1 (snapshot)     1 (snapshot)
           access cycle
csr        The STAT request rises in the setup cycle, one   1 (helper)       3 (wait)
           wait state too few
csr        A STAT read set up in the reset cycle raises     1 (helper)       3 (wait)
           its request one cycle late
csr        The look-ahead is low in reset, so a write set   1 (abort)        not run
           up in the last reset cycle aborts without it
csr        A valid MCS_SHADOW write with SHORTEN not a      2 (entry         not run
           multiple of 8 is accepted                        range)
csr        A valid MCS_SHADOW write with CODE of            2 (entry         not run
           NUM_CODES is accepted                            range)
csr        An MCS_SHADOW write is accepted while its        5 (shadow        not run
           commit is pending                                change)
csr        PREADY of a code-table access follows the        2 (code-table    not run
           request instead of the acknowledge               access)
csr        A refused code-table access returns the read     2 (code-table    not run
           data on PRDATA                                   access)
csr        The window restart comes one cycle after the     2 (window)       not run
           new LOG2N
ctab       A COMMIT request is taken in its check cycle,    3 (pending)      not run
           one cycle before the acknowledge
ctab       The idle state is left without a request         3 (acknowledge)  not run
stat       No forwarding from stage C                       fails            not run
stat       No forwarding from stage D                       fails            not run
lbuf       The arrival FIFO's read pointer never advances   fails            not run
lbuf       A taken slot is left free                        fails            not run
lbuf       A lone free slot is offered to both ports        fails            not run
core       A done slot moves to the result stage only       not run          42 (result-
           while a frame is staged                                           stage wait)
ing_rx2s1  The step engine stops after four words           7 (helper)       10 (word order)
ing_rx2s0  Steps after the first take the slot of the       7 (helper)       9 (word order)
           input stage
ing_trx    A bad header raises a reference                  1 (reference)    1 (reference)
ing_trx    TREADY is not held low for an abort              2 (helper)       2 (abort)
gov        A step is entered without a wait                 1 (entry)        1 (entry)
gov        The limit is 9 with no step entered              2 (range)        2 (range)
gov        A step is left only below the threshold less     3 (return)       3 (return)
           twice the hysteresis
gov        Occupancy 0 does not leave a step                3 (return)       3 (return)
enc        A parity stage moves into a full one             15 (helper)      18 (order)
enc        TREADY is not held low for an abort              2 (abort)        2 (abort)
enc        A release follows every coded beat               15 (release)     15 (release)
enc        A bad header raises a reference                  1 (reference)    1 (reference)
=========  ===============================================  ===============  ===============

In ``statcap`` the run without helpers keeps only the read properties, or
the read and window properties for the window fault. A ``core`` copy that
frees the result stage one cycle late passed 36 steps, because at two slots a
staged frame cannot meet a result stage that has just been filled, so the
stage-wait bound keeps slack against that fault.

A drain fault cannot show within 20 steps, because the idle stretch alone
takes 185 cycles, so ``encdrain`` was checked by its induction step on
copies of the RTL and wrapper. Each run below ended with a failed induction
step (result unknown) on the assertion named, where the unchanged run
passes. ``enc`` passes on the deadlock copy, because that fault loses,
duplicates and reorders no frame.

==========  ===============================================  ==============
Fault       Change in the copy                               Assertion
==========  ===============================================  ==============
Deadlock    The last parity stage offers its frame only      work count
            while the first stage is empty, so six full
            stages stop for good
No flush    The last word of a frame is never written        flush helper
Bound       QUIET is 184 instead of 185                      work count
==========  ===============================================  ==============

Simulation twins
----------------

The twins run in every top-level test and must stay silent on every passing
test. ``btn_ctab_sva`` counts the encoder releases as well as the ROB
releases, because in TRX builds the encoder holds a bank reference for each
of its frames. ``a_free_popped`` checks in simulation the rule that the
``lbuf`` proof assumes of the dispatcher, and ``a_write_oldest`` checks the
ingress rule that ``ing`` proves. The hold of a code-table request is checked
by the RTL's own ``a_ct_req_held``, so ``btn_csr_sva`` does not repeat it.
``a_drain`` waits the 96 quiet cycles of the proof, and ``a_enc_drain`` waits
256, more than the 185 that ``encdrain`` proves at Z = 4.

Every top-level build compiles the twins in (``TOPTB_SVA``, and
``TOPTB_ENC_SVA`` for TRX, in ``dv/top/top.mk``), so they run in every
``make toptb-test``. The run of the whole passing lists at Z = 16 whose
results are recorded here, scheduling tests included, passed all 65 tests on
``trx_z16`` and all 60 on ``rx2_z16`` with no twin firing. It was made before
``a_enc_abort_stall`` was added and before ``a_ct_req_first`` took its present
form, so no top-level result of those two is recorded here. The encoder
testbench ran its seven sets at Z = 16 (those of ``make enc-test`` without
the duplex run) with ``btn_enc_sva`` bound, ``a_enc_abort_stall`` included,
and all seven passed.

The twins cost no simulation time that we could measure. ``rates``,
``stat_window`` and ``regs`` on ``trx_z16`` and ``rx2_z16`` were run twice on
builds with and without the statistics and buffer twins, and the lower
simulator CPU times differed by at most 0.18 s, in favour of the build with
the twins.

Each twin below fired on a copy of the RTL outside the repository with one
planted fault. The runs that give a count had ``+verilator+error+limit``
raised, so that a run goes on after its first failed assertion.

=======================  ===========================================  =============================
Twin                     Change in the copy                           Firings
=======================  ===========================================  =============================
a_stat_waits_min         The STAT request rises in the setup cycle    250 in ``regs_all``
a_snapshot_cycle         The snapshot pulse comes one cycle late      4 in ``regs_all``, 40 in
                                                                      ``stat_snap_edge``, with
                                                                      ``a_stat_waits_max`` once
a_win_restart            The window restart comes one cycle after     3 in ``stat_window``, 1 in
                         the new LOG2N                                ``regs_all``, no other twin
a_update_sum             ``btn_stat_rmw`` without forwarding from     within 40 cycles of a random
                         stage D                                      source on two entries
a_release_after_last     A release follows every coded beat           960 in the encoder
                                                                      testbench ``rates`` set at
                                                                      Z = 16, no other twin
a_enc_abort_stall        The encoder input keeps TREADY high after    in the encoder testbench
                         the look-ahead                               ``errors`` set, at a warned
                                                                      abort
=======================  ===========================================  =============================

The twins and their checks are listed below.

========================  ============  ========================================================
Assertion                 Bound into    Check
========================  ============  ========================================================
a_alloc_order             btn_top       A ROB allocation carries the MCS entry and bank of its
                                        stream's oldest accepted header not yet allocated
a_row_bank                btn_top       The three row reads after an allocation read its bank
a_release_bank            btn_top       A release follows a last unload beat by one cycle with
                                        the frame's bank
a_free_last_word          btn_top       An LLR buffer release comes exactly with the buffer's
                                        registered read of a frame's last word and names that
                                        slot
a_egress_order            btn_top       Every egress beat carries the MCS entry of its stream's
                                        oldest frame not yet delivered
a_load_free_stage         btn_top       A first load beat finds its core's stage free in the
                                        previous cycle and no earlier load still unseen
a_wait_no_room            btn_top       TRX only: the governor wait follows a cycle in which no
                                        unparked core had an empty stage or a free slot
a_one_start               btn_top       At most one unload start a cycle
a_beats_on_time           btn_top       Unload beat b arrives exactly LATENCY + b cycles after
                                        its start
a_write_idle_bank         btn_ctab      No shift write to an active or referenced bank
a_commit_at_boundary      btn_ctab      A commit lands exactly when pending at a frame boundary
a_commit_copy             btn_ctab      The landing copies the shadow map
a_completion_bound        btn_core      A running slot stops within 4 x M x max_iter + 8 cycles
                                        of entry
a_result_wait             btn_core      A done slot waits at most SLOTS x U cycles for the
                                        result stage
a_stage_wait              btn_core      A staged frame waits at most E + U cycles for a slot
a_update_sum              btn_stat_rmw  Every update in stage B adds its increment to the count
                                        of all earlier updates of its bank and entry
a_read_count              btn_stat_rmw  A read of the frozen bank returns the count of its entry
a_offer_unowned           btn_lbuf      A slot is offered only while no frame holds it
a_offer_distinct          btn_lbuf      The two RX2 ports are never offered the same slot
a_write_progress          btn_lbuf      A write that waits is granted in the next cycle
a_write_oldest            btn_lbuf      A port writes the next word of its oldest incomplete
                                        frame
a_head_complete           btn_lbuf      A head is valid exactly while a complete frame of its
                                        stream waits
a_head_order              btn_lbuf      A head is the oldest complete frame of its stream, with
                                        its last descriptor
a_held_slots              btn_lbuf      The occupancy of each stream equals the slots its frames
                                        hold
a_free_popped             btn_lbuf      Only a popped slot is freed
a_error_count             btn_csr       A read of HDR_DROP or LEN_ERR returns the events up to
                                        two cycles before its PREADY cycle
a_snapshot_cycle          btn_csr       The snapshot pulse comes exactly in the access cycle of
                                        a STAT_SNAP write of 1
a_stat_waits_min          btn_csr       A STAT read has at least two wait states
a_stat_waits_max          btn_csr       A STAT read has at most two wait states, or four right
                                        after a snapshot
a_stat_data               btn_csr       A STAT read returns the data of the statistics
                                        acknowledge
a_local_no_wait           btn_csr       A transfer other than a STAT read or a code-table access
                                        has no wait state
a_ct_ready_at_ack         btn_csr       A code-table access ends exactly with its acknowledge,
                                        with its error flag and data
a_ct_req_first            btn_csr       A code-table request is up in every access cycle of a
                                        code-table access
a_ct_req_transfer         btn_csr       A code-table request carries the transfer of its access
                                        cycle
a_shadow_still            btn_csr       No shadow map changes during a code-table access or
                                        while its commit is pending
a_shadow_range            btn_csr       Every valid shadow entry is in range
a_abort_lookahead         btn_csr       An abort comes exactly one cycle after its look-ahead
a_abort_write             btn_csr       An abort comes exactly with an accepted ING_ABORT write
a_snapshot_apart          btn_csr       No snapshot in the cycle after a snapshot
a_snapshot_no_read        btn_csr       No snapshot with a STAT request
a_st_req_held             btn_csr       A STAT request holds with its address until its
                                        acknowledge
a_win_log2n_range         btn_csr       LOG2N is at most 12
a_win_restart             btn_csr       LOG2N changes only with the window restart
a_ref_at_good_header      btn_ing       A reference exactly at a good header, to the bank of its
                                        valid active entry
a_err_at_bad_header       btn_ing       A header error exactly at a bad header
a_take_per_header         btn_ing       A take only of an offered slot, one per good header, at
                                        most one behind
a_open_frames             btn_ing       At most four good frames without their last word
a_word_range              btn_ing       A word number below 5
a_write_header            btn_ing       A write carries the stream, entry and bank of its
                                        frame's header
a_drain                   btn_ing       After 96 quiet cycles every good frame is written
a_abort_stall             btn_ing       TREADY low in a cycle in which an abort closes a frame
a_limit_max               btn_gov       The limit is at most 8
a_limit_floor             btn_gov       The limit is at least 2 after a cycle with every step
                                        limit 2 or more
a_enter_on_wait           btn_gov       A step is entered only in a cycle in which its stream
                                        waits
a_no_cut_without_wait     btn_gov       With the settings held, the limit does not fall after a
                                        cycle without a wait
a_limit_release           btn_gov       The limit is 8 after a cycle with occupancy 0 or below
                                        every threshold
a_enc_ref_at_good_header  btn_enc       A reference exactly at a good header, to the bank of its
                                        valid active entry
a_coded_order             btn_enc       A coded beat carries the entry of the oldest accepted
                                        frame not yet sent
a_release_after_last      btn_enc       A release exactly one cycle after a last coded beat,
                                        with its bank
a_enc_drain               btn_enc       After 256 quiet cycles every accepted frame has left
a_enc_abort_stall         btn_enc       TREADY low in a cycle in which an abort that follows its
                                        look-ahead closes a frame
========================  ============  ========================================================

Parts left out
--------------

- The ROB proof runs with 3 entries instead of 72, two cores and unload
  beats exactly three cycles after the start, as the unload bus requires.
  Three entries are the fewest with which the put-back can happen, because it
  needs a frame in the egress buffer, a fresh frame of the same stream and a
  done frame of the other stream. Result data and the status fields other
  than the tag are free.
- The dispatcher proof assumes that a ready ROB stays ready until the next
  allocation, which holds because only the dispatcher takes entries. The ROB
  tag and held counts are otherwise free. Which cores a stream may load under
  the core reserve is taken from the dispatcher's own reserve flag, and the
  unit counts behind that flag are not checked. The core choice (free slot
  first, then the nearest next stop) is not checked either.
- ``ing`` runs with 4 slots and TDATA at 0, so LLR values, lane masks and the
  parity realignment are not checked. Its MCS entry rule concerns the active
  map, and ``csr`` proves it of the shadow maps. ``ctab`` proves that a
  landing copies the shadow map, but its shadow maps carry only VALID and
  BANK, and no proof states that the active map changes only at a landing.
- ``enc`` and ``encdrain`` run at Z = 4 with two codes. TDATA is 0 and the
  code-table words are free, so coded bits are not checked, which the
  encoder testbench does against the model. A reordering by a multiple of 16
  frames would not show. The drain bound holds only while the input stays
  idle, so it says nothing of a frame that the source leaves open, or of how
  long a frame waits while later frames keep arriving. The TREADY rule at an
  abort is proven for an abort that follows its look-ahead, and ``csr``
  proves that every abort does.
- ``gov`` leaves the floor of 2 to ``btn_core`` and the wait rule to the
  logic that drives the core wait input.
- ``lbuf`` runs with 4 slots instead of 16. The wrapper follows the FIFO
  pointers by overflow, so the slot count must be a power of two. LLR data
  and load reads are not checked, and the write request is not assumed to
  hold while it waits.
- ``stat`` runs with 2 counters of 3-bit increments and 4 entries. The
  counter width stays at 32 bits, because it is not a parameter of the unit.
  The live bank toggles at every snapshot, as in ``btn_stat``. The event
  capture of ``btn_stat`` is proven by ``statcap``.
- ``statcap`` proves the frame count RAM with the behavioural model of its
  macro.
- ``statcap`` assumes that LOG2N holds its reset value in reset. Reset lasts
  one cycle in every proof here, and the register block's copy takes its
  reset value only at the end of that cycle, so ``csr`` cannot prove it.
- ``csr`` leaves the code-table acknowledge free, so the wait states of a
  code-table access are proven relative to its acknowledge. ``btn_ctab``
  acknowledges two cycles after the request, which gives two wait states, but
  that delay is read from its state machine and not proven. The values of a
  STAT read are proven by ``statcap``, and ``csr`` checks only that PRDATA
  carries them.
- ``ctab`` runs with only the VALID and BANK fields of the shadow maps free,
  and the others are 0. The block masks of both banks are cut points,
  because they only steer the write checks, so the proof also covers writes
  that the checks would reject.
- ``core`` cuts the flip flag of P4 and the parity failure flag of P3, so
  early termination can fire after any iteration. LLRs, APP values and check
  messages are free.
- ``core`` runs with two slots and two cores (U = 8). With two slots only one
  done slot can wait behind the result stage, because the other slot then
  holds a frame that entered at the last move and runs longer than U. The
  stop-order queue of four slots is covered by simulation only (the
  ``queue`` set of ``make core-test``).
- Reset is asserted in the first cycle of every proof and not again.
- The time from a COMMIT write to the frame boundary depends on the source.
  A source that stops mid-frame delays it until ING_ABORT.
