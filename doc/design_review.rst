Design review
=============

Before each part was designed, we worked concrete cases through its plan.
Each row below is a fault that held, with its severity, its fix and the test
or run that covers it today. "Not yet run" marks a case that no test or run
covers yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Rate 3/4 at full load: one frame at cap 8 holds the ROB, dispatch
       stalls and leaves a backlog that a load path running at the arrival
       rate never drains. A parked core at rate 9/10 does the same.
     - High
     - Two lbuf banks by word parity and a 16Z-LLR load bus with four rows a
       cycle, so a frame loads in three cycles and backlogs drain at 5/3 of
       the arrival rate.
     - Top-level tests ``dispatch_stall`` (rate 3/4) and
       ``dispatch_stall_910``: an egress stall and a park of four cores in
       mid-run, then LBUF_OCC back to its level before the stall with no
       TREADY stall afterwards.
   * - 2
     - TRX at rate 3/4: decoder loads and the encoder both read rows from one
       code-table port, ten reads per five-cycle frame.
     - High
     - Each bank is its own RAM, with a decoder copy by rows and an encoder
       copy by eight-column groups, written together.
     - Encoder unit suite duplex run (``make enc-test``) and top-level test
       ``codec_load``: TRX at rate 3/4 on one bank with both directions at
       full load, TREADY low for 0 cycles on both inputs.
   * - 3
     - Fixed lane pairing rejects a rate 9/10 code whose information columns
       all have weight 3.
     - High
     - Order-preserving lane selection. The table rejects only a 33rd block.
     - Top-level test ``w3`` (all information columns of weight 3,
       32-block rows, and PSLVERR for a 33rd block) and the core unit set
       ``special``.
   * - 4
     - Write checks read table RAM that is stale after reset or after a code
       is reloaded with another row count, so valid writes fail.
     - Medium
     - Per-row block masks in flops, cleared by the ROWS write, and checks
       that never read the RAM.
     - Top-level test ``reload``: random initial state, columns
       written in random order, then the code reloaded with four rows and a
       disjoint pattern.
   * - 5
     - One global iteration limit lets one stream's fade cut the other
       stream's frames, and an egress stall cut all frames.
     - High
     - Limit per stream, applied by the slot's stream, and no lowering while
       dispatch waits only for a ROB entry.
     - Top-level test ``gov_rx2_mix``: stream 1 of random LLRs and stream 0
       at the 3.5-iteration point, both at full rate, with fewer than 1% of
       stream 0 frames cut. ``gov_stall`` reads GOV_STS 8 at the end of each
       egress stall, and ``gov_egress_stall`` reads 8 through each stall and
       cuts no frame.
   * - 6
     - Fixed per-stream reserves with parked cores leave no stream able to
       dispatch in RX2.
     - High
     - Reserves held back only while their stream waits, and a core-slot
       reserve of at most half the unparked slots.
     - Top-level test ``rsv_park``: RX2 with both reserves at 16 and four
       cores parked under load, both streams keep delivering.
   * - 7
     - A source that stops mid-frame keeps its bank referenced and its
       stream's commit pending for good.
     - Medium
     - Per-stream ingress abort that closes the frame as a length error.
     - Top-level test ``abort``: a source paused mid-frame with a
       commit pending, then the abort, the flagged frame, the commit landing
       and CT_WSEL of the old bank.
   * - 8
     - Statistics updates can exceed one RAM read-modify-write a cycle.
     - Medium
     - Backpressure counted in flops, written once per frame, and separate
       RAMs for frame and backpressure counters so that each takes at most
       one update a cycle.
     - Statistics unit suite (``make stat-test``: every port ending a frame
       in about four cycles of five, a one-beat egress frame every cycle, up
       to four words written in one cycle, no lost update). Formal proof
       ``stat`` (``make formal``: no update lost or counted twice, with
       forwarding, at four entries). Top-level test ``stat_stall``.
   * - 9
     - Core stage P1 estimated over the 2.5 ns clock.
     - High
     - Lane selects and rotation amounts computed in P0 with a bypass of the
       record written in the same cycle, the CNU magnitude formed in P1.
     - ``make synth``: the whole core at Z = 64, linked from its module
       netlists, has no negative slack at the slow corner before placement
       (P1 715.8 ps, worst 653.1 ps).
   * - 10
     - The completion bound is false if the cap means the limit at the end of
       the frame.
     - Medium
     - The bound uses the frame's own max_iter. It is counted from the
       frame's entry into its slot to its stop (row 18).
     - Core assertion ``a_done_bound`` (4M x max_iter + 8 cycles per slot),
       the core unit testbench's bound check with the limit moving, and the
       ``core`` proof of ``make formal``.
   * - 11
     - 64 ROB entries are fewer than the frames dispatched behind a cap-8
       frame at rate 3/4.
     - Medium
     - 72 entries of three 16Z-bit words.
     - Top-level test ``rob_peak``: ROB_OCC peak at rate 3/4 with
       some frames at cap 8.

Second review
-------------

A second reading of the plan against the requirements found three more
faults. Each fix was in the design from its first version.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 12
     - A row with fewer than 32 blocks can have its k-th block beyond column
       k + 8 (a 14-block rate 3/4 row ends in column 39), so a lane that takes
       the k-th block cannot reach it.
     - High
     - The k-th block, in column c, is placed on lane max(k, c - 8). Order is
       kept and the nine-way choices stay.
     - Core unit set ``special`` and top-level test ``sparse`` with
       the sparse-row rate 3/4 code.
   * - 13
     - A commit lands while a first beat waits with TREADY low, so the frame
       is accepted under the new map and decoded with the wrong code or
       dropped.
     - High
     - A first beat offered with TVALID starts its frame. The commit lands at
       that frame's TLAST.
     - Top-level test ``commit_wait``: a commit requested while a
       first beat waits behind a full buffer.
   * - 14
     - A global min-sum offset changed around a code switch applies to frames
       of the other code, some of them in mid-decode.
     - Medium
     - The offset is part of each code, travels on the load bus and is held
       per core slot until the frame is done.
     - Top-level test ``two_offsets``: frames of two codes with
       offsets 1 and 2 in flight across a commit, each bit-exact.

Third review
------------

The specification of the governor, the dispatch policy, the statistics and
the encoder was read against the plan before their design, with these
results.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 15
     - TRX, 300-cycle egress stall at full load. The ROB fills, dispatch
       stops and the buffer fills while the governor holds its limit. When
       the egress resumes, the cores are idle but the buffer is still full,
       so a governor that holds back only while dispatch waits for a ROB
       entry cuts the next frames for a backlog that the load path drains
       in about 120 cycles anyway.
     - Medium
     - A step of the governor is entered only while the stream's oldest
       buffered frame waits for a free core slot, the one resource that
       fewer iterations free up. Row 19 gives the rule as built.
     - Top-level test ``gov_stall``: GOV_STS reads 8 at the end of egress
       stalls of 300 and 600 cycles. ``gov_egress_stall``: GOV_STS reads 8
       through stalls of 2,000 and 1,000 cycles and after their release, and
       no frame is cut.
   * - 16
     - A registered TREADY cannot see the header of the beat it accepts, so
       a bad first beat cannot be taken while the buffer is full, and the
       rule that a bad header is discarded at full rate cannot hold.
     - Low
     - A first beat waits while no buffer slot is free for its stream,
       whatever its header. A bad header still takes no slot.
     - Top-level test ``hdr_wait``: a bad first beat waits with TREADY low
       behind a full buffer like a good one.
   * - 17
     - Statistics counted at the ROB's internal delivery rather than at the
       egress handshake would count a frame before it leaves, or twice if
       the count were retried under backpressure, and a snapshot could
       split one frame's counters between intervals.
     - Medium
     - Every frame counter is updated once, in the cycle the frame's last
       egress beat is accepted, and all of a frame's counters go to one
       interval.
     - Top-level tests ``stat_mixed``, ``stat_stall`` and ``stat_meet``
       (a snapshot write in the cycle of a last egress beat).

Fourth review: slot turnover
----------------------------

The governor target was missed because a core slot was held for about 20 to
25 cycles beyond its iterations, through the load, the wait for unload
arbitration and the unload. The revised plan gives each core a one-frame load
stage and a one-frame result stage, so that a slot is held only for its
iterations and one slot turn. The revision was read against the requirements
and the plan before its design, with these results.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 18
     - Z = 4, M = 4, max_iter 8, bound 136. A frame staged in core 0 at
       cycle 14 enters slot 0 only at cycle 132 and stops at about 261, so a
       bound counted from the load end is broken. A slot that stops just
       after another of its core also waits for the result stage.
     - High
     - The completion bound runs from the frame's entry into a slot to its
       stop. The load-stage wait and the result-stage wait get bounds of
       their own.
     - ``make formal-core`` (completion from slot entry, result-stage wait
       and stage wait, two slots). ``btn_core_sva`` is bound into the
       top-level builds, and it held in one build of the core unit bench
       outside the suite (sets rates, random, queue, turn and reset, Z = 16).
   * - 19
     - Rate 3/4 with a sink taking one beat in three. The ROB and the buffer
       fill, and in the cycle after each ROB entry frees, dispatch is not
       waiting on the ROB, so a rule that holds the limit only while dispatch
       waits for a ROB entry lets the occupancy cross every step and cut most
       frames while cores are idle.
     - High
     - A step is entered only in a cycle in which the stream's head frame has
       a ROB entry available and no unparked core that the stream may load
       has an empty stage or a free slot.
     - Top-level tests ``gov_sink`` (one beat in three) and
       ``gov_egress_stall``, both builds, no governor cut, and their long
       versions outside CI.
   * - 20
     - The slot budget counted one cycle of overhead as 0.1 mean iterations
       at rate 3/4 (it is 0.025), and the rate 9/10 row used 14 cycles.
     - Low
     - Figures corrected. The rate 9/10 overhead is budgeted at 12 cycles or
       less, so that full load holds with one core parked.
     - ``make toptb-long``: a slot held 3.50 cycles on average (at most 5)
       beyond its iterations at rate 9/10. ``make toptb-reconfig``: 3.45 and
       3.55 on average.
   * - 21
     - RX2 at rate 3/4 with both ports at full load. If stage loads are
       checked against open slots, no stage is loaded at saturation, the
       slot sits free through the load (about ten cycles) and the governor
       never sees a full stage, so TREADY drops instead. If stage loads
       ignore the reserves, stream 1's staged frames take the slots that
       stream 0 frees, and stream 0 falls under its reserve while it waits.
     - High
     - A stream holds a core unit from its stage load until its frame leaves
       the slot. Each unparked core has SLOTS + 1 units, the reserve is
       checked at the stage load, and the core reports the stream of every
       frame that leaves a slot.
     - ``make disp-test`` (RX2 with reserves, parked cores and overload,
       behavioural cores), the dispatcher proof of the wait rule, and
       ``gov_rx2_both``. The exact case, stream 0 at the target point and
       stream 1 at low SNR with and without a parked core, has not been run.
   * - 22
     - A staged frame enters a slot only when a slot stops and the result
       stage is free, so "the longest remaining run of its core's slots" is
       no bound when every slot is done and the result stage waits behind
       seven unloads. Slots that stop in consecutive owned cycles queue for
       the result stage, and with lowest-slot-first one slot can wait
       without bound. At the proof size only one slot can queue.
     - Medium
     - Done slots take the result stage in stop order and the ROB starts
       unloads round robin over cores. The result-stage wait is at most
       SLOTS unload rounds and the stage wait the earliest stop plus one
       round.
     - ``queue`` set of ``make core-test`` (four slots stop in consecutive
       owned cycles with unloads held back, and leave in stop order) and
       top-level test ``turn_burst``. Not yet run: a formal bound with four
       slots.
   * - 23
     - Rate 3/4 at 91% load. When no core has a free slot, a head frame sent
       to any core with an empty stage can wait a whole run there, the ROB
       window of a cap-8 frame grows by that wait, and at rate 9/10 just
       after an unpark the latency reaches about 256 cycles.
     - Medium
     - When no core has a free slot, the frame goes to the core whose next
       stop is nearest by its own bound, which each core exports from a
       register.
     - ``make toptb-gov`` reports the largest stage wait (59 cycles) and
       ``make toptb-reconfig`` the largest latency (171 cycles). ROB-full
       stall cycles are not reported.
   * - 24
     - The new frame's first P0 in the cycle of the old frame's last P4
       either leaves the phase schedule or rotates by the old frame's
       rotation records, meets the last write-back on the same column, and
       needs the stop decision in the same cycle.
     - Medium
     - The stop decision is registered and the swap follows one cycle later,
       after the last write-back. The new frame starts at the slot's next
       owned P0, one slot turn (four cycles) after the stop.
     - ``turn`` set of ``make core-test``: frames back to back whose last
       and first layers share 20 columns at other shifts, early termination
       on, and the limit changed in P4 cycles of last layers.
   * - 25
     - CORE_STS reads parked while a result still waits in the result stage,
       or when the park is written just after a dispatch decision for that
       core.
     - Low
     - A core reads parked only when its park bit is set and it has no
       decided load, no staged frame, no frame in a slot and no result
       waiting.
     - ``make disp-test`` (a core parked in the cycle after a decision for
       it) and top-level test ``park_staged``. Park with every slot free and
       the result stage full is not a directed case.

Fifth review: HARQ combining
----------------------------

The plan for HARQ soft combining in ``btn_fh`` (a new unit on the ingress
write path, process state decided at header acceptance, new status fields,
registers and counters) was read against the requirements and the released
design before its design, with these results.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 26
     - The combiner sits on the words only, and the ingress still hands the
       descriptor to the buffer with its last word. With three cycles
       through the combiner, words 3 and 4 reach the buffer after the frame
       is queued, and a dispatcher that loads at once reads the slot's old
       contents with no flag.
     - High
     - The whole write interface (words, slot, word index, last flag and
       descriptor) passes through ``btn_harq``, so the buffer queues a frame
       at its own fifth write, and the HARQ status rides in the descriptor.
     - Top-level test ``harq_b2b_empty``: back-to-back frames, combined
       ones among them, with an empty buffer and idle cores so that each is
       loaded in the first cycle it can be, bit-exact against the model.
   * - 27
     - A retransmission's first beat is accepted at cycle t, a HARQ_FLUSH
       of its process completes at t + 1, and a unit that decides at the
       first word (t + 2) misses where the port order says it combines. A
       new-data frame that moves its process from bank 1 to bank 0 in the
       cycle bank 1 opens is cleared by the stale bank field.
     - Medium
     - The decision is made at header acceptance, a flush or bank open
       applies to frames accepted after its cycle, and the bank match uses
       the state after the same cycle's decision.
     - Top-level test ``harq_order``: a flush and a bank open in each
       cycle from three before to three after a retransmission's first
       beat, and the bank move in the cycle of the open. Unit bench
       ``make harq-test`` (same-cycle flush, drop and bank open).
   * - 28
     - One beat of a retransmission is lost upstream, so TLAST comes a beat
       early and the later words hold misplaced LLRs, which are summed into
       the stored codeword and poison every later retransmission.
     - Medium
     - A length error or an abort clears its process's valid flag in the
       cycle the ingress finds it, before the next first beat can be
       accepted. The frame is still decoded and delivered with its flags.
     - Top-level test ``harq_len_err``: early TLAST, late TLAST, wrong
       TKEEP and abort on new-data and combined frames, each followed at
       once by a retransmission of the same process, which misses.
   * - 29
     - Rate 3/4 with 20% of first transmissions failing at eight iterations
       and the rest at five gives a mean of 5.6, but combined
       retransmissions converge in about two, so the window reads about 5.0
       and link adaptation sees a better channel than first transmissions
       meet.
     - Medium
     - The windowed mean takes only frames that were not combined. The
       histogram counts every frame.
     - Top-level test ``harq_window``: WIN_MEAN0 over mixed traffic equals
       the model's mean over the uncombined frames. Statistics unit bench
       (``make stat-test``, ``btn_fh`` runs).
   * - 30
     - A live miss counter counted at the decision beside combined counts
       taken at delivery splits a frame across two intervals, so no
       interval gives a consistent ratio.
     - Low
     - Misses are counted per MCS entry in ``btn_stat`` at delivery, beside
       the combined counts. The interrupt cause stays at the decision.
     - Top-level test ``harq_snap``: snapshots between a missed frame's
       decision and its delivery.
   * - 31
     - The plan asked for TREADY high only after the first frame and left
       out the reconfiguration run with HARQ traffic, where bank opens now
       invalidate processes under load.
     - Low
     - ``btn_fh`` meets every TRX target unchanged with HARQ traffic,
       reconfiguration included.
     - Not yet run: ``make toptb-long``, ``make toptb-gov`` and ``make
       toptb-reconfig`` on ``btn_fh`` at Z = 64 with HARQ traffic. At Z = 16
       the smoke test ``harq_tput`` checks TREADY high and the latency
       bound with every kind of decision.
   * - 32
     - The plan said that HARQ = 0 changes no register of the other builds
       and also that VERSION reads 1.1 in every build of the release.
     - Low
     - VERSION is stated as the one register change of the other builds,
       made with the release that adds the feature.
     - Not yet run: VERSION still reads 1.0 in every build. The APB
       register tests of each build read it (``regs``, ``regs_all``,
       ``apb_address``).
