Batanes-LDPC test plan
======================

The decoder and encoder are checked against the fixed-point reference model
in ``dv/model``, frame by frame and bit for bit, by a core bench, an encoder
bench and a top-level testbench that drives each shipped top through its
ports. The statistics unit, the register block and the dispatcher have
benches of their own. ``make test`` runs every suite below, and ``make ci``
runs it together with lint, elaboration, the proofs of ``doc/formal.rst``,
the mutants of ``doc/mutants.rst`` and the coverage report of
``doc/coverage.rst``.

==============  ==============================================================
Target          Bench and configurations
==============  ==============================================================
``model-test``  pytest of the model (``dv/model/tests``) and of the register
                header against the RTL package (``dv/tests/test_regmap.py``)
``core-test``   ``btn_core`` alone (``dv/core``) at Z = 16 and 64 with four
                and with two slots, ten sets
``enc-test``    ``btn_enc`` alone (``dv/enc``) at Z = 16 and 64, seven sets,
                and the duplex run of the whole TRX top at Z = 16
``stat-test``   The statistics unit and the register block (``dv/stat``), each
                for TRX, RX2 and FH, on seeds 1, 2 and 3, and a fixed run of
                the HARQ registers per build
``disp-test``   The dispatcher, governor and ROB with behavioural cores
                (``dv/disp``) at Z = 4, nine runs (one with the HARQ status)
``harq-test``   ``btn_harq`` alone (``dv/harq``) at Z = 16 and 4, seeds 1, 2
                and 3, against a scoreboard of the decision table, the
                invalidations and the stored words
``toptb-test``  The top-level testbench (``dv/top``) on ``trx_z16``,
                ``rx2_z16``, ``trx_z64``, ``rx2_z64`` and ``fh_z16``
==============  ==============================================================

The core, encoder and dispatcher benches are described in the ``README.rst``
of their folders, and the figures they measure are under Results. The
register block bench runs random accesses against a model of the register
rules, in which VERSION is a read-only register that reads 0x00000100.

Top-level testbench
-------------------

The top-level testbench drives a shipped top (``btn_trx`` or ``btn_rx2``)
through its ports only. Expected frames come from the model, which is run on
the LLRs that the ingress is specified to use, so a frame with a length error
is checked against the model on its padded LLRs. The bench never reads a
value from inside the design, with one exception that checks nothing:
``btn_turn_mon`` is bound into every core and prints three lines starting
with ``turnover:`` at the end of a run. They give the mean and largest number
of cycles a slot was held beyond 4 x M x iterations, a staged frame waited
for a slot and a done slot waited for the result stage, over all frames of
all cores.

The bench is ``dv/top/btn_top_tb.sv`` with its classes in
``dv/top/btn_tb_pkg.sv``. A Python generator (``dv/top/gen_top.py`` and the
tests in ``dv/top/top_tests.py``) writes each test's inputs into the build
folder, and the bench reads them at time 0.

- The sequencer runs a script of APB accesses (with the expected PSLVERR),
  polls, resets, backpressure settings and synchronization points.
- The source model drives each LLR port from a file of beats, back to back or
  with gaps, and can hold a frame until the sequencer releases it. Length
  errors, bad headers and aborted frames are written into the beats by the
  generator.
- The sink drives the egress TREADY from a fixed-seed generator, with an
  optional periodic stall burst and a hold for long stalls.
- The scoreboard keeps one queue per stream. Every egress frame is compared
  with the head of its stream's queue: beat count, TKEEP of every beat, TLAST,
  TUSER on every beat, and the kept information bits. Anything left in a
  queue at the end, and any frame with no expectation, fails the test.
- When a status reports fewer iterations than the model with the governor-cut
  flag set, the frame is compared with the model's state after that
  iteration, and the cut is itself an error while no governor is built.
  Tests written for a fixed iteration cap write 0 to GOV_THR0 and GOV_THR1
  in their setup, because the governor is on after reset.
- A watchdog fails the test when the cycle limit is reached, and every wait
  in the script has its own limit.
- In TRX the encoder source drives the encoder input from its own file of
  beats, and the coded sink drives its TREADY from a second fixed-seed
  generator or holds it. The coded scoreboard compares every coded beat with
  the model's encoder output for the frame: the transmitted bits under TKEEP,
  TKEEP, TLAST and TUSER ({len_err, stream, entry}). The generator applies the
  length-error rules to the information bits before it encodes them.
- The statistics monitor keeps its own counts of the current interval and of
  the whole run since reset, and ``btn_model.stats`` gives the same counters
  and windowed means from the model's expected frames. A port counts the
  cycles with TVALID high and TREADY low and adds them to the entry of its
  frame when the frame's TLAST is accepted or an ING_ABORT write closes it.
  Encoder input stalls count against stream 1 and the entry of the first
  beat. Delivered frames are counted from the egress TUSER (which the
  scoreboard has checked against the model) and encoded frames from the
  coded TUSER.
- At a STAT_SNAP write the monitor ends its interval in the access cycle,
  after the events of that cycle, and restarts the interval's counts from 0.
  A later check reads every STAT register against the completed interval,
  and per entry the iteration bins must sum to FRAMES. At the end of a test
  the run counts are compared with the model's expected frames, and every
  interval must have been read.
- The monitor also keeps the windowed mean of each stream. A WIN_MEAN read
  must show every window whose last frame was delivered at least
  ``WIN_MEAN_LATENCY`` cycles (``dv/top/tests_codec.py``) before its access
  cycle, may show a window completed since, and never shows a window
  completed in its own access cycle. The latency is 3 cycles, because a read
  with no wait showed the previous window in ``stat_window`` (RX2, Z = 64).
- For the rules of requests that meet, the sink takes a held egress beat in
  one chosen cycle, and an APB access with no wait state is started so that
  its access cycle falls a chosen number of cycles from that delivery. The
  bench fails when the access lands elsewhere.
- At the ingress the bench can gate the first or last beat of a chosen frame
  on a port or the encoder input. The source holds TVALID low before that
  beat, and once TREADY has been high for eight cycles it offers the beat for
  a chosen cycle, around which an APB access is placed. A first beat that
  waits for a buffer slot cannot be gated, so it is placed through the delay
  from a CORE_PARK clear to its acceptance, measured on the same fill in an
  earlier round. The encoder input stalls on a frame's last beat while the
  coded output is held, so that beat is placed in the same way through the
  delay from the end of the hold. The bench fails when the beat or the access
  lands elsewhere.
- Latency is taken per frame from the cycle the last LLR is accepted to the
  cycle the last egress beat is accepted. Throughput is the number of cycles
  TREADY is low between the first and the last TLAST on a port.

These checks hold in every test:

- During reset, from the second reset cycle on, TREADY of every LLR port,
  PREADY and the egress TVALID are low.
- No LLR beat, egress beat or APB access completes at a clock edge in reset,
  the first reset edge included.
- The egress holds TVALID, TDATA, TKEEP, TLAST and TUSER while TREADY is low.
- APB accesses to registers outside the code table and the STAT counters
  complete with no wait state.
- In TRX the encoder TREADY and the coded TVALID are low during reset, no
  encoder or coded beat completes at a clock edge in reset, and the coded
  output holds its data, TKEEP, TLAST and TUSER while TREADY is low.

Every run starts from random initial state (``--x-initial unique``,
``--x-assign unique``, ``+verilator+rand+reset+2``) with assertions on, on a
seed derived from the test name, the build and Z. The core count is left out
of the seed, so a build with fewer cores runs the same stimulus.

We take the first cycle after reset to be the cycle that ends at the first
clock edge with reset released. An LLR or encoder beat offered through reset
must be accepted at that edge. An APB access whose setup phase is in that
cycle, or in the last reset cycle, must complete with no wait state on a
register outside the code table and the STAT counters.

Tests
-----

==================  ===========================================================
Test                Stimulus and checks
==================  ===========================================================
regs                Reset values, VERSION reading 0x00000100 before and after a
                    write to it that must answer PSLVERR, read and write, every
                    PSLVERR case of the code table and the MCS maps that can be
                    reached without traffic, unmapped addresses of the map,
                    CT_DATA and CODE readback, ROWS clearing a code,
                    COMMIT_STS fields (open, active, referenced during a
                    paused frame), a commit closing the open bank, CT_WSEL of a
                    bank that is still referenced after its commit landed,
                    IRQ_STATUS W1C and the interrupt output, an immediate
                    commit of the TRX transmit stream while its encoder input
                    is idle. The legal SHORTEN values stay within 16Z and the
                    CT_DATA shifts within Z, because at Z = 4 the values
                    written at Z = 16 and 64 (SHORTEN of 72 to 120, shifts
                    of 5 and 6) are out of range and answer PSLVERR.
rates               All four rates of family a, 16 entries with shortening,
                    puncturing and MAX_ITER 1 to 8, AWGN frames with early
                    termination, random egress backpressure.
rates_noet          As rates with early termination off and the egress
                    ready, and CORE_STS sampled until every core was busy.
rates_gaps          Gaps between and within frames, periodic egress stall
                    bursts, early termination switched off halfway.
hdr_err             Stream mismatch, invalid entry and unconfigured code
                    between good frames, one with a late TLAST. HDR_DROP,
                    LEN_ERR, IRQ_STATUS and the interrupt output.
len_err             TLAST early, TLAST late, a cleared TKEEP byte on a middle
                    beat and on the last beat, an extra TKEEP byte. LEN_ERR
                    counts and interrupt causes.
abort               A source stops mid-frame while a commit is pending.
                    PSLVERR on the shadow map and the old bank, then
                    ING_ABORT: the frame is delivered with len_err, the commit
                    lands and the old bank opens. An abort of a frame being
                    dropped for its header.
abort_tail          On every port in turn, a frame with TLAST on its first
                    beat, then a good frame that stops without TLAST after
                    two or three beats. Those beats wait in the port while
                    the first frame's zero words are written, and ING_ABORT
                    is written as soon as the last one is accepted. Both
                    frames are delivered with len_err, then two good frames
                    follow. LEN_ERR counts both per round, HDR_DROP stays 0
                    and ING_ABORT reads 0.
abort_held          As abort_tail with the aborted frame stopping after one
                    beat, which is held in the word builder behind the first
                    frame when the abort lands.
reset               Reset in mid-traffic, an APB access and a first LLR beat
                    in the first cycle after reset, reset values after
                    traffic, reset during a CT_DATA write with frames in
                    flight and the egress stalled, traffic after each reset.
reset_first         Reset while the egress streams at full rate, a CTRL write
                    and an ID read starting in the first cycle after the
                    reset, and a first beat on every port accepted there (its
                    frame meets an empty map and is dropped). HDR_DROP and
                    CTRL confirm that the beat and the write took effect.
reset_first_setup   As reset_first, but each APB setup phase is placed in the
                    last reset cycle, so the access phase is the first cycle
                    after reset and must end there with no wait state.
regs_all            Every register outside the code table: reset value, a
                    random legal value written and read back, out-of-range
                    fields and reserved bits refused with the old value kept,
                    a write with PSTRB 0x7 refused, writes to read-only
                    registers refused (VERSION with 0x00000100 and
                    0xFFFFFFFF, after which it still reads 0x00000100 and no
                    other register has changed), STAT_SNAP reading 0, the
                    STAT counters of every entry reading 0 before the first
                    snapshot, unmapped STAT words. After a reset, an access
                    in the first cycle and every register back at its reset
                    value. A WIN_CFG read, a VERSION read and a STAT_SNAP
                    write whose access phase is the first cycle after reset.
hdr_wait            Pairs of a bad-header frame and a good frame, released one
                    pair at a time with the egress held until a first beat has
                    waited 400 cycles. That beat must be a bad header, and
                    HDR_DROP must not count it while it waits.
enc_rates           TRX only, as are all enc tests. The 16 entries of rates on
                    the encoder input, two frames each, and an all-zero and
                    all-one frame, with 70% coded output ready.
enc_hdr             Stream bit 0, invalid entry and unconfigured code between
                    good frames, one with a late TLAST. HDR_DROP1, HDR_ERR1
                    and the interrupt output.
enc_len             Every length-error kind twice, each followed by a good
                    frame. LEN_ERR1, LEN_ERR1 cause and the interrupt output.
enc_abort           An encoder frame stops mid-frame with a stream 1 commit
                    pending. ING_ABORT bit 1 sends it with len_err and the
                    missing bits 0, the commit lands and the old bank opens.
                    An abort of a frame being dropped for its header.
enc_bp              The coded output ready 25% of the time, three holds of up
                    to 500 cycles, gaps at the source.
enc_commit          A commit written in the middle of an encoder frame lands
                    at its TLAST. With the coded output held, one-beat frames
                    are released one at a time until a first beat has waited
                    200 cycles, and a commit then must not land before that
                    frame's TLAST, which keeps the old map.
enc_wsel            CT_WSEL of bank 0 fails while a held one-beat encoder frame
                    references it, before and after the commit that leaves
                    the bank inactive, and succeeds once the frame is sent.
enc_reset           Reset with the encoder idle, in the middle of a frame,
                    and with coded frames held at the output. An encoder beat
                    in the first cycle after reset is accepted and its frame
                    is dropped for its header.
enc_tput            Rate 9/10 with no shortening and the output ready, 120
                    frames. Paced at five cycles a frame, the source must
                    never see TREADY low after the first frame. Back to back,
                    the coded output must carry a beat every cycle from its
                    first beat to its last.
enc_tput_long       The same with 2,000 frames at Z = 64 (not in CI).
codec_load          Rate 3/4, 240 decoder frames and 480 encoder frames at
                    once. The LLR port must never hold TREADY low after the
                    first frame and the coded output must carry a beat every
                    cycle.
stat_mixed          Both streams (the encoder in TRX), every header and
                    length error kind on every port and random ones, egress
                    and coded output backpressure with stall bursts, early
                    termination on then off. After each half, 100 frames of
                    random LLRs at full rate with the egress ready make the
                    governor cut. It takes 100 because the load stages absorb
                    eight frames before the buffer reaches the first
                    threshold. Then, with every core parked, each port
                    takes 16 frames and the first beat of the next waits for
                    40 cycles. That frame stops without TLAST and is closed
                    by ING_ABORT, and the snapshot right after must hold its
                    stall cycles. Snapshots under traffic (each with at least
                    one frame) and after the run are checked against the
                    monitor. FRAMES of every entry since reset must match the
                    model, HDR_DROP and LEN_ERR of both streams must match
                    the frames sent, and the run must hold 200 frames, a
                    parity failure, a governor cut on every receive stream
                    and backpressure on every stream.
stat_window         With the governor steps disabled, windows of 4 and 8
                    frames, then 1 and 2, then 4,096. WIN_MEAN is read
                    ``WIN_MEAN_LATENCY`` cycles after the last delivery and
                    must match the model's iteration counts, reads under
                    traffic must match the monitor, WIN raises the
                    interrupt, and every counter but BACKPRESSURE must match
                    the model.
stat_stall          The egress is held until every port stalls, with a
                    snapshot in the stall and one just after the release.
                    Then one-beat frames (S = 16Z at rates 4/5 and 3/4) with
                    header and length errors are released after a 2,500-cycle
                    stall, with snapshots during the back-to-back delivery.
                    FRAMES of every entry since reset must match the model.
stat_reset          Counts after traffic, then a reset: every count reads 0,
                    WIN_CFG is back at its reset value and a snapshot of the
                    new interval reads 0.
stat_reset_traffic  Mixed traffic with errors and backpressure, a snapshot
                    under traffic, then a reset with frames in flight and
                    stall cycles not yet added. Every count and WIN_MEAN read
                    0, and so does a snapshot taken before new traffic. The
                    snapshots after new traffic hold only events after the
                    reset. FRAMES of every entry, HDR_DROP and LEN_ERR must
                    match the frames sent after it.
stat_meet           One-beat frames held at the egress and taken one at a
                    time, with windows of one frame, on every receive stream.
                    A STAT_SNAP write in the cycle a last beat is accepted
                    (the frame counts in the ending interval), WIN_MEAN read
                    in that cycle (previous window) and ``WIN_MEAN_LATENCY``
                    cycles later (new window), and W1C writes of
                    IRQ_STATUS.WIN one cycle before, in and one cycle after
                    the cycle the cause arrives. That cycle is found from
                    o_irq and the delay from a W1C write to o_irq. Every
                    counter but BACKPRESSURE must match the model.
stat_snap_edge      Every core is parked, 16 frames fill the buffer and the
                    first beat of the next frame waits for 40 cycles before
                    the cores are released. A STAT_SNAP write is placed one
                    cycle before, in and one cycle after the TLAST of a good
                    frame, the TLAST of a frame with a length error (late
                    TLAST twice, early once) and the first beat of a frame
                    with a bad header (invalid entry or wrong stream bit). An
                    ING_ABORT write closes a frame in progress with the
                    snapshot two cycles before or after it, because the two
                    writes cannot share an APB access cycle or follow one
                    cycle apart. The next first beat, offered in the abort cycle,
                    must wait. In TRX the encoder input gets the TLAST case
                    on the frame that stalls behind a held coded output, and
                    the abort case on a frame without stall cycles, because
                    in our runs the encoder input stalled only on a last
                    beat. RX2 runs every case on both ports. Last, the
                    TLASTs of every input meet in one cycle. After each
                    snapshot BACKPRESSURE and FRAMES of every set are read
                    (every counter in the first round of each input), so the
                    ending and the next interval are both checked. Every
                    counter but BACKPRESSURE must match the model.
init_states         Power-on reset from 200 random initial states (Verilator
                    seeds 1 to 200) in turn, each followed by reads of the
                    reset values, ID and VERSION among them. The test stops
                    at the first failing state.
reset_busy          Rate 3/4 frames of random LLRs with the egress held until
                    the buffer peak reaches 16 and CORE_STS shows every core
                    busy. Reset then meets a CT_DATA write in its access phase
                    with PREADY low. Every register reads its reset value,
                    the half-written code is not valid, nothing from before
                    the reset leaves the egress, and new traffic decodes.
dispatch_stall      Rate 3/4 at full load: an egress stall of 600 cycles (long
                    enough to fill the ROB and the buffer), then the upper
                    half of the cores (4 to 7 of eight) parked for 300
                    cycles. After each, LBUF_OCC must return to its
                    pre-stall level and TREADY must stay high for the next
                    60 cycles.
dispatch_stall_910  The same at rate 9/10 with early termination off.
rob_peak            Rate 3/4 at full load with one frame in 40 of random LLRs,
                    which runs to the cap. The ROB_OCC and LBUF_OCC peaks and
                    the TREADY low cycles are reported.
w3                  The rate 9/10 code whose information columns all have
                    weight 3 (rows of 32 blocks), a 33rd block rejected, frames
                    with and without puncturing.
reload              A code written in random column order, used, then
                    reloaded with four rows and a disjoint block pattern and
                    used again, with no PSLVERR and readback of every cell.
commit_wait         The egress is held and frames are sent one at a time until
                    a first beat has waited 400 cycles with TREADY low, which
                    is longer than any decode. A commit then must not land
                    before that frame's TLAST, and the frame uses the old
                    map.
two_offsets         Family a (offset 1) in bank 0 and family b (offset 2) in
                    bank 1, with commits switching between them while frames
                    of both are in flight.
sparse              The rate 3/4 code with sparse rows.
commit_switch       A commit every third frame, alternating banks, with the
                    idle bank rewritten with a random code each time.
erasure             All-zero frames and saturated LLRs of random sign, which
                    must run to their cap with parity failed.
throughput          Rate 9/10, early termination off, eight iterations, back
                    to back, egress ready: no TREADY low cycle after the first
                    frame and every latency within 400 cycles.
throughput_long     The same with 2,000 frames at Z = 64 (not in CI).
commit_mid          A frame sent with 60 idle cycles between beats, and a
                    commit written after its first beat. COMMIT_STS must show
                    the commit pending 80 cycles later, and it must land once
                    the frame's TLAST is accepted.
core_turn           Frames sent one at a time, each delivered before the
                    next. CORE_STS must show each frame in the core after the
                    one that took the previous frame, from core 0, wrapping
                    after the last core.
egress_alt          RX2 only. The egress is held while both streams send
                    frames (12 and 12, then 10 and 4, then 3 and 9), until
                    ROB_OCC counts all of them. After release with random
                    backpressure, the streams of the delivered frames must
                    alternate until the shorter stream runs out.
egress_alt_stagger  As egress_alt, but in each round stream 1's frames are
                    sent and decoded 500 cycles before stream 0's are sent.
hdr_port            Headers whose TUSER stream is not the port's stream, with
                    entries valid in both maps, in the other stream's map
                    only, and in neither. Each counts in HDR_DROP of the
                    port's stream and sets its HDR_ERR, and the other
                    stream's count stays put. In RX2 both ports do this one
                    at a time and then together.
irq                 Every cause the build can raise (HDR_ERR, LEN_ERR and
                    COMMIT per stream), each alone: IRQ_STATUS, o_irq with the
                    cause enabled, disabled and with only other causes
                    enabled, o_irq held as a level, W1C of other bits and of
                    a zero value, then W1C of the cause. A cause that arrives
                    while enabled raises o_irq.
park_toggle         Rates 3/4, 7/8 and 9/10 at full load with early
                    termination and 95% egress ready. CORE_PARK takes 20
                    random masks at random times. Four times, every core is
                    parked while a frame of random LLRs, which runs to its
                    cap, is its stream's oldest. CORE_STS must never show a
                    core parked without its park bit or while it is busy, and
                    where the script polls, the parked cores must match the
                    mask. Every frame is checked in order and bit-exact.
park_toggle_long    The same with 120 masks (not in CI).
reset_busy_long     reset_busy with 200 frames before and 100 after the reset
                    (not in CI).
lane_cover          Sixteen codes from ``dv/tests/cases/lanes`` in both banks,
                    one per MCS entry, with 4 to 10 rows, offsets 0 to 3, rows
                    of 1, 2 and 32 blocks and MAX_ITER 1 to 8. Together they
                    place a block on each of the nine columns every lane can
                    read, and at Z = 16 every shift in every column, every
                    difference between the shifts of two layers that read a
                    column in turn, and every such difference on every lane
                    (each lane rotates on its own). The test refuses codes
                    that miss one. Clean, AWGN, random, saturated and
                    all-zero frames of random entries at full load, early
                    termination on and then off, so that the slots of a core
                    hold different codes and clean frames reach the APP
                    limits.
==================  ===========================================================

Lane coverage
~~~~~~~~~~~~~

The shipped codes at Z = 16 reach only 192 of the 288 lane and column choices
of the datapath, so ``lane_cover`` brings codes of its own. It runs in ``make
toptb-test`` on both Z = 16 builds with 256 frames a stream. Its
``turnover:`` lines were the same on the core before and after the datapath
was split into column, lane and check-node modules. The generator also
places every pair of lane and rotation step at Z = 16, because codes that
reached 508 of the 512 pairs missed a planted fault on one of the other four.

We planted six faults one at a time in the lane reads of ``btn_core`` on a
copy of the tree, each on a lane and column that no shipped code uses, and
ran ``lane_cover`` and ``rates`` against each on ``trx_z16`` and ``rx2_z16``
with ``toptb-run``. The rotation faults of lane 17 also ran with ``w3`` and
``two_offsets``, whose weight-3 and family b codes place blocks on that lane.
Both builds gave the same results, and a test that fails has caught the
fault.

==========================================  ==============  ==================
Fault                                       ``lane_cover``  Other tests
==========================================  ==============  ==================
Lane 0 reads column 7, not 8                fails           ``rates`` passes
Lane 31 reads column 32, not 31             fails           ``rates`` passes
Lane 12 rotates column 14 by 3, not 2       passes          ``rates`` passes
Lane 12 rotates column 14 by 11, not 10     fails           ``rates`` passes
Lane 17 rotates any column by 14, not 15    fails           ``rates`` passes,
                                                            ``w3`` and
                                                            ``two_offsets``
                                                            fail
Lane 17 rotates any column by 2, not 1      fails           ``rates`` and
                                                            ``w3`` fail,
                                                            ``two_offsets``
                                                            passes
==========================================  ==============  ==================

The third fault is missed, because no lane code rotates column 14 by 2 on
lane 12. The codes reach 2,264 of the 4,608 combinations of lane, column
choice and rotation step. Their 2,465 blocks give at most 3,099 such
combinations, so sixteen codes cannot reach them all, and a fault in the
rotation that one lane applies to one of its nine columns is caught only
where a code places that step. At Z = 64, where ``lane_cover`` does not run,
the codes reach 1,614 of the 2,048 lane rotations.

Stress cases
------------

The stress cases aim at the points where two events meet: a reset, commit or
setting change against a first beat, errors back to back, fixed ready
patterns at the outputs, and the two RX2 streams at unequal rates. They sit
in ``dv/top/tests_trx_stress.py``, ``dv/top/tests_rx2.py`` and
``dv/top/tests_prog.py``, and the runner loads them with the other tests.
Expected frames and counts come from the model as in every other test.
``make toptb-test`` runs the cases marked for CI at Z = 16, and ``make
toptb-long`` runs the rest, the RX2 ones also at Z = 4. The CI cases are
kept to about a CPU minute a build (49 CPU seconds on the coverage build of
``rx2_z16``).

=========================  ====  ==============================================
Case                       CI    Stimulus and checks
=========================  ====  ==============================================
stress_reset_mid           yes   Reset after 1, 2 and 4 LLR beats, during an
                                 encoder frame, a part-sent egress or coded
                                 frame, a landing commit and a COMMIT access,
                                 and twice one cycle apart. A first beat on
                                 each input right after reset, then reset
                                 values.
stress_reset_write         yes   A CTRL write whose access phase is held
                                 through reset has no effect, and PREADY stays
                                 low while PSEL is low.
stress_reset_pulse         no    A reset of one cycle while the LLR port
                                 streams, mid-frame and between frames.
stress_reset_pulse_egress  no    A reset of one cycle after the first beat of a
                                 two-beat egress frame, TREADY toggling.
stress_commit_meet         yes   COMMIT from 3 cycles before to 2 after a first
                                 beat, on both inputs.
stress_et_meet             yes   CTRL.ET_EN from 2 cycles before to 1 after a
                                 first beat.
stress_commit_load         yes   A commit at every third TLAST with every rate
                                 and entry over both banks, then bank 1
                                 rewritten under full load.
stress_commit_load_long    no    The same with 90 commits and 300 frames after
                                 the rewrite.
stress_err_mix             no    Length and header errors back to back with
                                 good frames on both inputs.
stress_egress_pat          no    Fixed ready patterns at the egress and coded
                                 output, long holds and single-cycle stalls.
stress_duplex              no    Decoder and encoder together with errors, an
                                 abort of both streams and snapshots.
stress_mix_a/b/c/long      no    Random steps on their own seeds.
rx2_commit_port            yes   A commit waits for its own port's frame
                                 boundary, never the other port's.
rx2_commit_slot            no    The same while the first beat waits for a
                                 buffer slot that the other stream holds.
rx2_len_one                yes   Length and TKEEP errors on one port only.
rx2_rsv_fill               yes   LBUF_OCC split exactly as the reserves allow,
                                 a paused frame keeping its reserve and an idle
                                 port giving it away.
rx2_et_split               yes   CTRL.ET_EN taken per frame at its header.
rx2_abort_split            yes   ING_ABORT of one stream only.
rx2_alt_one_beat           yes   One-beat frames of both streams become ready
                                 behind a held egress, and leave in turn.
rx2_egress_hold            no    The same with one- and two-beat frames mixed.
rx2_skew, rx2_hol          no    Streams at unequal rates and lengths, one
                                 stream's egress held while the other flows.
rx2_wrr_skew(_long)        no    Weighted round robin shares with half the
                                 cores parked.
rx2_commit_load            no    One stream commits every second frame while
                                 the other floods.
rx2_stat_split             no    Statistics per stream.
rx2_reset_odd              no    Resets at odd points on each stream.
rx2_mix_a/b/c/long         no    Random mixes on their own seeds.
prog_ct_errs               no    Every refused code-table write changes
                                 nothing, read back cell by cell, then frames
                                 decode with the same code.
prog_wsel_switch           no    CT_WSEL moves the open bank, and codes stay
                                 per bank.
prog_cfg_bank              no    Entries that name a code not configured in
                                 their bank drop their frames on HDR_DROP and
                                 take no bank reference.
prog_commit_pend           no    Commits on both streams in one write against
                                 paused frames, and every write refused while
                                 a commit is pending.
prog_code_swap             no    A code of the idle bank rewritten in random
                                 order while the same code of the other bank
                                 decodes, then the entries switch to it.
prog_enc_reload            no    A code rewritten from 10 to 4 rows, used by
                                 the encoder and the decoder (TRX).
prog_ref_leak              no    Both banks mixed with every error kind,
                                 aborts, parking and stalls, then both banks
                                 unreferenced.
prog_commit_both           no    Both RX2 ports commit in one write, each at
                                 its own TLAST.
prog_park_one              no    Every core but one parked under load, on four
                                 different cores.
prog_gov_pin               no    Batches held under a governor step by filler
                                 frames that keep the buffer occupied, with
                                 every STAT count equal to the model under
                                 the capped iteration limit, and the limit
                                 back at 8 once the buffer is empty.
=========================  ====  ==============================================

The stress cases found three faults of the RTL, which are fixed. The cases
below check the fixed behaviour.

- An APB access phase held through reset completed after reset and wrote its
  register. ``btn_csr`` now takes only a setup phase in reset
  (``stress_reset_write``).
- Behind a held egress, a one-beat frame read into the empty output let the
  next frame of the same stream follow at once, before a frame of the other
  stream was ready. ``btn_rob`` now counts its read register as part of the
  egress path (``rx2_alt_one_beat``).
- A reset of one cycle fired ``a_load_beats`` of ``btn_disp`` and
  ``a_hold_until_ready`` of ``btn_rob_out``, whose check flags kept a value
  of the reset cycle. Those flags are now cleared in reset
  (``stress_reset_pulse`` and ``stress_reset_pulse_egress``).

The csr proof then showed that a code-table access set up in the last reset
cycle raised its request one cycle late, and that is fixed too.

APB, code-table and edge cases
------------------------------

The cases of ``dv/top/tests_apb.py`` (``make toptb-apb``, outside CI) check
the register block as an APB slave and the code table through random and
refused traffic, and the rate matching and statistics at their edges:

- ``apb_strobe``, ``apb_address``, ``apb_reserved`` and ``apb_random``: every
  partial PSTRB, misaligned address, hole of the map and reserved bit is
  refused and changes nothing, and random legal and illegal accesses back to
  back match a copy of the register rules. ``apb_address`` also reads
  VERSION as 0x00000100, and every write to it, with a full or a partial
  strobe, must answer PSLVERR and leave VERSION and the other registers as
  they were.
- ``irq_commit_meet``: the W1C write of the commit cause placed from 2
  cycles before to 2 after the commit lands.
- ``ct_row_count``, ``ct_random``, ``code_table_full``, ``bank_active``,
  ``commit_close`` and ``ct_load_busy``: row limits, random table traffic,
  all 16 codes of both banks in use, bank state and a bank loaded under
  traffic on the other.
- ``rate_edges``, ``enc_w3``, ``abort_after_last`` and ``abort_both``:
  shortening at the beat edges of every port, the encoder on a dense and a
  sparse code, and aborts after a TLAST and of both streams.
- ``stat_window_cfg``, ``stat_win_burst``, ``stat_snap_coded`` and
  ``stat_enc_stall``: refused and accepted WIN_CFG writes, WIN_CFG and
  STAT_SNAP swept through bursts of deliveries and across a last coded beat,
  and encoder stall counts per entry.
- ``apb_random_long`` and ``ct_random_long`` (TRX): 8,000 random accesses
  instead of 1,500.

Counter wrap at 2^32 and the STAT read wait states are not tested there. The
first needs too many frames, and the bench has no command for the second.

Governor, dispatch policy and parking
-------------------------------------

These tests are generated by ``dv/top/tests_sched.py``. They set ``GOV 1``
in the script, so a frame with the governor-cut flag is accepted when it
matches the model's state after the iteration count it reports, and the
expected frames carry that history at every Z. A monitor in the bench counts
delivered frames, governor cuts and iterations per stream since a mark, and
frames taken per port. Stream shares, cut rates and the delivery of each
stream over a window are checked against it.

Operating points
~~~~~~~~~~~~~~~~

The governor target is rate 3/4 (family a) with early termination, at the
Eb/N0 where the model averages at most 3.5 iterations with MAX_ITER 8. We
found it by decoding 5,000 frames of the generator's channel at each point
on a fixed seed::

    cd dv/top && python tests_sched.py --z 64 3.9 3.95 4.0

=====  ==========  ================  ==========================
Z      Eb/N0 (dB)  Mean iterations   Frames at 6 or more
=====  ==========  ================  ==========================
64     3.90        3.530             0.42%
64     3.95        3.473             0.34%
64     4.00        3.416             0.26%
16     3.60        3.509             3.2%
16     3.75        below 3.5         (used at Z = 16)
=====  ==========  ================  ==========================

We use 3.95 dB at Z = 64 and 3.75 dB at Z = 16. Every test that runs at this
point prints the model's mean over the frames it sends
(``model_stream0_mean_iterations``). The overload point is 3.2 dB at Z = 64
and 3.0 dB at Z = 16, where the model averages about 4.8 iterations, more
than the 32 core slots can carry at one frame every five cycles.

Governor and parking tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  ===========================================================
Test                Stimulus and checks
==================  ===========================================================
gov_load            Every port at the target point, back to back, egress
                    ready, governor at its reset settings. No TREADY low cycle
                    after the first frame and fewer than 1% of frames cut.
gov_load_long       gov_load with 2,000 frames at Z = 64 on TRX (the governor
                    target, ``make toptb-gov``). The ``turnover:`` lines give
                    the slot overhead.
gov_overload        Every port at the overload point. At least one frame of
                    every stream is cut, and every cut frame runs two or more
                    iterations and matches the model at its reported count. In
                    RX2 the thresholds are 4, 6, 8 and 10, because the two
                    streams share 16 slots and only one of them can hold 9.
                    GOV_STS must read a limit below 8 for every stream in 100
                    reads, and FRAMES and GOV_CUT of every statistics set must
                    equal the bench's counts of the egress.
gov_inflight        TRX only, because an RX2 port fills the slots too slowly
                    to keep a frame waiting. Every core slot and every load
                    stage takes a frame of random LLRs (early termination off,
                    MAX_ITER 8) and one more frame waits for a slot. Every
                    core is parked, so that frame stays in the buffer and the
                    step is not left. A GOV_THR write then enables step 0 with a threshold of 1, limit 2
                    and then 5, earlier by the time the staged frames take to
                    arrive. GOV_STS must show the limit, and each frame whose
                    stopping point is clear from its timing (within 24 cycles
                    of slack on the boundary) must stop exactly at its next
                    boundary or at the limit. The others are checked against
                    the model's history.
gov_hyst            TRX only. Every core is parked with six frames in the buffer,
                    so the occupancy stays at 6. Step 0 has limit 3 and
                    hysteresis 2. GOV_STS must read 3 at threshold 4, 3 at 7
                    and 8 (6 + 2 is not below them), 8 at 9, 8 at 7 again (not
                    entered from below) and 3 at 6. With hysteresis 0 the
                    limit must return to 8 at threshold 7. The frames then run
                    at the full limit against the model.
gov_empty_release   Every core is parked with four rate 9/10 frames a stream
                    in the buffer, T_0 = 1, L_0 = 3 and H = 2, so GOV_STS reads
                    3. Once the unparked cores have emptied the buffer, GOV_STS
                    must read 8 within 8 cycles, and a frame of random LLRs
                    with early termination off must run all 8 iterations
                    without gov_cut. The same is repeated with five frames, the
                    reset limits and thresholds 2, 4, 6 and 8 (limit 4 while
                    they wait). Both RX2 streams are checked at once.
gov_stall           The target point at full load with egress stalls of 300 and
                    600 cycles. GOV_STS must read 8 for every stream at the end
                    of each stall, and the buffer must be full at the end of the
                    longer one. The backlog after a stall waits for core slots,
                    so its cuts are printed and not bounded.
gov_rx2_mix         RX2: stream 0 at the target point and stream 1 of random
                    LLRs, both at full rate. Stream 0 has fewer than 1% of its
                    frames cut, and stream 1 is cut.
wrr_share           RX2: stream 0 of random LLRs and stream 1 at 5 dB, both at
                    full rate. Over 2,000 cycles no stream 1 frame is cut and
                    its latency stays within 1,000 cycles, and the frames and
                    stall cycles of port 1 are printed. Then the
                    governor is switched off, RSV_CORE and RSV_ROB are set to
                    0 and RSV_LBUF to 8, both streams run to the cap and
                    DISP_WEIGHT is written to 3 and 1, then to 1 and 3. Over
                    3,000 cycles, starting 1,000 cycles after each change, the
                    stream of weight 3 must get at least 70% of the frames and
                    the other at least 20%.
rsv_park            RX2: RSV_CORE of 16 for both streams, both ports at full
                    rate, four and then seven cores parked under load. Each
                    stream must take and deliver frames in every 2,000-cycle
                    window.
park_oldest         The oldest frame of stream 0 (random LLRs, rate 3/4) is
                    decoded alone, and the core that CORE_STS shows busy is
                    parked. Rate 9/10 frames follow at full rate and wait
                    behind it in the ROB. In RX2, 40 frames of stream 1 are
                    held at the egress first, so ROB_OCC must read 72 while
                    the parked core still holds the frame. The core must show
                    parked after it drains, and every frame is delivered.
park_all            Full load with random egress backpressure. Three times,
                    every core is parked: once CORE_STS shows all parked, no
                    frame may leave and no port may take a frame for 500
                    cycles, and the buffer holds 16 slots. After unparking,
                    frames of every stream must leave again within 500
                    cycles. The 500 cycles allow for Z = 4, where about a
                    quarter of the frames run to the cap of 8 iterations (320
                    cycles at rate 3/4) and a stream's frames leave in order.
reconfig            Rate 9/10, early termination off, MAX_ITER 8, back to back,
                    egress ready. Entry 0 of every stream switches between
                    family a in bank 0 and family b in bank 1 with a commit
                    that lands at the TLAST of every third frame, while each
                    core in turn is parked and unparked. Every frame must be
                    bit-exact and in order, and every latency within 400
                    cycles.
                    In TRX the encoder stream commits too, every third
                    encoder frame: its frames go in groups of three released
                    every other decoder commit, and its commit bit goes with
                    the decoder's COMMIT write while its input is between
                    groups. Every coded frame must match the model's encoding
                    with the code of its group. No frame may be cut, because
                    the budget carries rate 9/10 at eight iterations with one
                    core parked.
reconfig_long       reconfig with 300 commits (not in CI, ``make
                    toptb-reconfig`` at Z = 64 on both builds).
commit_full         With the governor off and the egress held, frames of random
                    LLRs fill every core slot and the buffer. A commit to a
                    code in the other bank then lands at once, COMMIT_STS
                    shows the old bank referenced and CT_WSEL of it fails. New
                    frames use the new code, and the old bank opens once the
                    egress has drained.
mixed_core          RX2: every core but core 0 is parked, and stream 0 sends
                    frames shortened by 16Z and punctured while stream 1 sends
                    full-length frames of the other rate. CORE_STS must never
                    show another core busy. A stream that waits for the one
                    unparked core can step the governor, so each cut frame is
                    checked against the model's iteration history.
==================  ===========================================================

Reset with every slot busy during a table write is ``reset_busy`` above.

Parking every core at once breaks the 400-cycle latency bound by design, so
``reconfig`` parks one core at a time, and ``park_all`` covers parking every
core under load.

Slot turnover
~~~~~~~~~~~~~

Each core has a load stage and a result stage beside its slots. The tests
below cover the governor's entry rule, stops on many cores at once, parking
with a staged frame and reset with every stage busy. Every frame is checked
in order and bit-exact, and a cut frame at its reported iteration count.

=====================  ====================================================
Test                   Stimulus and checks
=====================  ====================================================
gov_sink               Rate 3/4 at the target point, 600 frames at full
                       rate, the egress ready one cycle in three (a frame
                       of two beats every six cycles), so the egress is
                       the bottleneck. ROB_OCC and LBUF_OCC must peak at
                       72 and 16, GOV_STS must read 8 for every stream in
                       each of 100 reads, no frame may carry the cut flag,
                       and FRAMES and GOV_CUT of every statistics set must
                       equal the bench's counts. In RX2 the thresholds are
                       4, 6, 8 and 10, so each stream's half of the buffer
                       crosses every step.
gov_sink_long          gov_sink with 2,000 frames at Z = 64 on TRX (not in
                       CI).
gov_egress_stall       Rate 3/4 at about 3.0 model iterations (4.0 dB at
                       Z = 16, 4.2 dB at Z = 64), 600 frames at full rate,
                       egress stalls of 2,000 and 1,000 cycles. GOV_STS
                       must read 8 through each stall and in 40 reads over
                       about 500 cycles after its release, when the buffer
                       is full and the cores are empty. At the end of each
                       stall ROB_OCC must read 72 and no core busy. No
                       frame may be cut. RX2 thresholds as in gov_sink.
gov_egress_stall_long  With 2,000 frames and stalls of 3,000, 600, 2,000
                       and 300 cycles (not in CI). Every core must read
                       idle only at the end of a stall longer than twice
                       4 x M x 8 cycles, because a slot's frame and the
                       staged frame behind it can each run to the cap.
gov_rx2_both           RX2: both ports below the overload point (3.0 and
                       2.8 dB at Z = 16), thresholds 4, 6, 8 and 10. Each
                       stream must read a limit below 8 in 300 reads of
                       GOV_STS and have frames cut, and GOV_CUT must match.
turn_burst             Rate 9/10 shortened by 16Z, one frame every three
                       cycles, early termination and governor off, entry e
                       with MAX_ITER e + 1. First 120 frames of two
                       iterations, then six rounds of 40 to 44 frames whose
                       MAX_ITER falls from 8 to 1 as they arrive, so that
                       the frames of every slot and stage stop within one
                       16-cycle window. Once the buffer is empty, every
                       core is parked while 16 frames fill it and unparked
                       at once. The test waits for the empty buffer
                       because frames of the last round can still wait
                       there, and the 16th frame of the fill would then
                       find no slot.
park_staged            Frames of random LLRs at rate 3/4 (early termination
                       and governor off, about 330 cycles each). Once
                       5 x NUM_CORES frames are sent, one for every slot and
                       load stage, every core is parked with 16 frames in
                       the buffer. CORE_STS must show every core busy and
                       none parked right after the write and 300 cycles
                       later, when only the staged frames can still run,
                       then every core parked, with 16 buffer slots held.
                       Exactly 5 x NUM_CORES frames must be delivered,
                       counted 200 cycles after the cores read parked,
                       because the last results can still be in the ROB
                       when they do.
park_rotate            The target point with one frame of random LLRs in
                       16, full load, governor at its reset settings.
                       CORE_PARK takes every single core, every adjacent
                       pair, all cores and all but one, and a single
                       core's bit is also cleared and set again before it
                       drains. Right after each write the parked cores
                       must read busy and not parked, then parked once
                       drained, and never parked outside the mask or while
                       busy.
park_rotate_long       Six rounds of these masks (not in CI).
reset_staged           Four rounds, each after a reset. Even rounds fill
                       every slot, stage and buffer slot with frames of
                       random LLRs, the egress held, and reset. Odd rounds
                       reset inside the burst of stops of a turn_burst
                       round, when result stages are full. Three frames
                       are offered from the first cycle after each reset,
                       must be taken in that cycle and dropped for the
                       empty map (HDR_DROP), CORE_STS, ROB_OCC and
                       LBUF_OCC must read 0, and 60 frames decode after the
                       code is loaded again.
=====================  ====================================================

``gov_load`` and ``gov_load_long`` measure the governor target itself, and
``gov_overload`` checks that full load beyond the cores' capacity is still
cut. ``reconfig`` and ``reconfig_long`` keep their latency bound of 400
cycles at rate 9/10 with eight iterations while each core in turn is parked.

HARQ combining
--------------

The HARQ tests run on ``fh_z16`` in CI. Expected frames come from the model's
process state (``dv/model/btn_model/harq.py``), which the generator updates
at each frame's place in the script, so each test orders its frames, flushes,
bank opens, commits and resets at the port as in the script. Every test also
checks at generation that the model decides each frame as the test intends
(fresh, combined or miss), so weak stimulus fails instead of passing. Egress
backpressure is random unless the test says otherwise.

=====================  ========================================================
Test                   Stimulus and checks
=====================  ========================================================
harq_fresh_combined    Fresh, combined and missed frames for each miss cause
                       (never written, HARQ_FLUSH, a bank open, bank or code
                       changed by a commit, S changed). HARQ_VALID after each
                       step, IRQ_STATUS.HARQ_MISS set by each miss and cleared
                       by W1C.
harq_ir                A punctured first transmission combined with an
                       unpunctured retransmission of the same bank, code and
                       S. Nine first transmissions that fail alone decode
                       once combined.
harq_b2b_empty         Back-to-back frames, combined ones among them, into an
                       empty buffer with idle cores and the egress ready, so
                       each frame loads in the first cycle it can.
harq_b2b_process       New data and then retransmissions of one process with
                       no gap between frames.
harq_interleave        New data for all 16 processes, then retransmissions in
                       shuffled order, repeated, with source gaps and a round
                       with every core parked until the buffer fills.
harq_len_err           Early TLAST, late TLAST, wrong TKEEP and ING_ABORT on
                       new-data and combined frames, each followed at once by
                       a retransmission of the same process, which misses.
                       After an abort the retransmission's first beat is
                       accepted one cycle after the ING_ABORT write.
harq_window            Mixed fresh, combined and missed frames. WIN_MEAN0
                       equals the model's mean over the frames that were not
                       combined.
harq_snap              STAT_SNAP between a missed frame's decision and its
                       delivery with the egress held. COMBINED,
                       COMBINED_FAIL, MISS and the other counters of stream 0
                       per interval.
harq_saturate          Stored and new LLRs near +15 and -15, of the same and
                       of opposite signs.
harq_reset             Reset in mid-frame with processes valid, a read of
                       HARQ_VALID (0) and ID (BUILD 2) in the first cycle
                       after reset, then retransmissions, which miss.
harq_tput              Back-to-back frames at rate 9/10 with fresh, combined
                       and missed frames, egress ready. TREADY stays high
                       after the first frame and latency stays within 400
                       cycles.
harq_order_flush       A HARQ_FLUSH of the process with its PREADY cycle three
                       cycles before to three after a retransmission's first
                       beat. The frame combines at offsets of 0 or more and
                       misses before, and the next retransmission misses. The
                       bench measures each offset and fails on a mismatch.
harq_order_wsel        The same with a CT_WSEL that opens the process's bank.
harq_order_move        A new-data frame accepted in the completion cycle of a
                       CT_WSEL of the other bank keeps its process valid.
=====================  ========================================================

The maps and code valid flags are cleared by reset, so a retransmission in
the first cycle after reset is dropped for its header. ``harq_reset`` checks
that this drop leaves HARQ_VALID at 0 and HDR_DROP0 at 1, and the
retransmissions that must miss follow once the code table and map are loaded
again.

The unit bench ``make harq-test`` drives ``btn_harq`` alone with random
stalls on both sides (every other cycle, one in four, bursts of 20 to 200
cycles), back-to-back frames of one process, all 16 processes interleaved,
flushes, drops and bank opens in the cycle of a decision, saturating data and
resets of one to four cycles in mid-frame. It fails when one of 18 listed
scenarios is never reached, on its cycle watchdog and when the latency with
the output always ready exceeds three cycles.

Cover points
------------

We count a cover point as hit when the figure or check named below is seen
in a passing run. ``make coverage`` checks each one from the run logs and
cover properties listed in ``dv/coverage/cover_points.txt``.

- Every rate, with and without shortening and puncturing, S of 0 and 16Z,
  MAX_ITER 1 and 8 (rates, rates_noet).
- Frames that stop early, frames that run to the cap, and frames that end with
  parity failed (model status of each frame).
- Frames completing out of order: the ROB_OCC peak is above one while frames
  of different iteration counts are in flight (rates, rob_peak).
- Every core busy at least once (rates_noet, from CORE_STS).
- An egress stall of at least 150 cycles, a TKEEP check on a partial last beat,
  a frame gap of up to 11 cycles.
- Every length-error kind, every header-error kind, an abort in a good and in a
  dropped frame, and an abort while the good frame's last beats still wait in
  the port or in the word builder.
- A commit landing between frames, at a TLAST, and after an abort, and a
  commit pending while a first beat waits.
- Two offsets in flight at once, the sparse and weight-3 codes, a code reload
  with another row count.
- Reset in mid-traffic, with the egress streaming, with every core busy and
  the buffer full, and during a CT_DATA write held with PREADY low (printed as
  ``reset_met_write_with_pready_low``).
- Streams alternating at the egress, seen as ``egress_streams``.
- Every core shown parked at least once under load, seen as
  ``cores_seen_parked``.
- A STAT_SNAP write in the cycle a frame's last beat is accepted
  (``snapshot_minus_delivery 0``), snapshots with frames delivered in their
  interval under traffic, and governor cuts counted in GOV_CUT
  (``stat_run_counter3``).

Running
-------

``dv/top/top.mk`` builds one simulator per configuration with Verilator and
runs named test lists. A configuration is named by build and Z (``trx_z16``,
``rx2_z64``), with ``_c`` and the core count added when it is not 8
(``trx_z16_c2``). Builds use ``TOPTB_JOBS`` compiler jobs, and the runner
runs ``TOPTB_TEST_JOBS`` simulations at once.

==========================  ===================================================
Target                      Runs
==========================  ===================================================
``toptb-test``              The CI target, less the known failures. Every test
                            of the Z = 16 lists on both builds, a shorter set
                            at Z = 64 (``TOPTB_Z64_TESTS`` and
                            ``TOPTB_CODEC64_TESTS``), the governor and parking
                            lists (``toptb-sched``, with ``gov_load`` at
                            Z = 64 on TRX) and the CI stress cases
                            (``toptb-stress`` and ``toptb-rx2-stress``), and
                            the 14 HARQ tests on ``fh_z16``. That is 179 runs
                            on five configurations.
``toptb-long``              Everything outside CI: ``throughput_long`` and
                            ``enc_tput_long`` at Z = 64, ``park_toggle_long``
                            and ``reset_busy_long`` at Z = 16, and the targets
                            below.
``toptb-gov``               ``gov_load_long`` on ``trx_z64``.
``toptb-reconfig``          ``reconfig_long`` on ``trx_z64`` and ``rx2_z64``.
``toptb-turnover-long``     ``gov_egress_stall_long`` and ``park_rotate_long``
                            at Z = 16 on both builds, ``gov_sink_long`` on
                            ``trx_z64``.
``toptb-stress-long``,      The stress cases outside CI, the RX2 ones also on
``toptb-rx2-stress-long``   ``rx2_z4``.
``toptb-prog``,             The cases of ``tests_prog.py`` and
``toptb-apb``               ``tests_apb.py`` at Z = 16 on both builds.
``toptb-fh-trx``            Every TRX list of ``trx_z16`` (CI and outside) on
                            ``fh_z16`` with HARQ traffic off. Every frame is
                            fresh on process 0, so TUSER bits 31:24 read
                            0x40. The register tests check the map of
                            ``btn_fh`` there (HARQ_FLUSH, HARQ_VALID, IRQ
                            bit 8 and STAT counters 13 to 15 of stream 0).
                            ``toptb-fh-long`` runs its long tests alone.
``toptb-known-fail``        The known failures, listed per build and Z
                            (``TOPTB_TRX16_FAIL``,
                            ``TOPTB_SCHED_TRX16_FAIL`` and so on).
``toptb-run``               ``TOPTB_TESTS`` on one configuration, set by
                            ``TOPTB_CONFIG`` and ``TOPTB_CORES``.
==========================  ===================================================

For example, a two-core build at Z = 16 that runs two tests::

    make -f dv/top/top.mk toptb-run TOPTB_CONFIG=trx_z16 TOPTB_CORES=2 \
      TOPTB_TESTS="rates regs"

Each target prints one line per test with the figures it measured and a
closing ``N passed, N failed`` line, and exits non-zero when a test fails.

The tests that measure a throughput or latency target (``dispatch_stall``,
``dispatch_stall_910`` and ``throughput``) assume eight cores, because fewer
cores cannot carry full load. The other tests make no assumption on the core
count.

``TOPTB_INIT=0`` starts the design from zero instead of random state. It is
meant for separating a reset fault from a later one and is never used in CI.

``stat_reset_traffic``, ``stat_snap_edge``, ``stat_reset`` and ``hdr_wait``
run in CI at Z = 16 only, and run at Z = 64 by hand.

Known failures
~~~~~~~~~~~~~~

The known-failure lists of the released builds in ``dv/top/top.mk`` are
empty. ``TOPTB_FH_TRX_FAIL`` lists ``gov_overload`` on ``fh_z16``, which
``make toptb-fh-trx-known-fail`` runs. Every frame of it is bit-exact, but
``btn_fh`` cuts 116 of 300 frames where ``btn_trx`` cuts 104 on the same
stimulus, so the overload has drained before the test samples GOV_STS and
every sample reads a limit of 8 (samples 800 cycles earlier read 3). We
take the three cycles of ``btn_harq`` in front of the buffer as the cause,
which no run has confirmed. A test that fails for a reason we accept is
listed for its build and Z with that reason, and leaves the CI list.

Runs at Z = 4
~~~~~~~~~~~~~

No CI list runs at Z = 4, and outside CI only the RX2 stress cases do. We
built ``trx_z4`` and ``rx2_z4`` with eight cores through ``toptb-run`` and ran
every test of the Z = 16 lists and of the governor and parking lists on them,
except ``lane_cover``, whose codes exist at Z = 16 and 64 only. Every one of
the 123 runs passed. In the RX2 run of ``park_all``, stream 0 delivered 41
frames within the 500 cycles after an unpark.

CI cost
~~~~~~~

``.ci/run`` runs ``make ci`` (lint, test, elab, formal, mutants and
coverage) on a clean clone with an empty HOME. The requirements aim at half
an hour with every check kept, and the aim is missed. The top-level suite is
about half of the CPU time and the mutants about a quarter. The top-level
part is the Verilator builds of five configurations and the 181 runs of
``toptb-test``. ``make ci`` starts the longest chains first (the Z = 64
top-level builds and their runs, then the mutant baselines and their rows),
and the short checks fill the gaps. We found no setting that shortens the two
large parts without weakening a check.

.. list-table::
   :header-rows: 1
   :widths: 6 44 14 36

   * - CPUs
     - Conditions
     - Wall time
     - CPU time
   * - 8
     - The current tree, ``make ci`` at -j8 on a clean clone with an empty
       HOME, beside ``make synth`` on three threads at a load average of 12
       to 15
     - 18 min 32 s
     - 129.7 min (7,251 s user, 531 s system), peak 1.8 GB
   * - 3
     - The released tree. ``taskset -c 5,6,7``, so ``make ci`` at -j3,
       beside up to three layout runs, the long top-level simulations and
       unit synthesis at a load average of 7 to 19
     - 42 min 47 s
     - 89.2 min (4,973 s user, 376 s system), peak 1.8 GB
   * - 3
     - An earlier tree, ``taskset -c 5,6,7``, beside one detailed route on
       three threads
     - 49 min 20 s
     - 145.8 min (8,403 s user, 344 s system)
   * - 2
     - An earlier tree, ``taskset -c 6,7``, so -j2, with up to two layout
       runs on the other six CPUs
     - 50 min 23 s
     - 100.4 min (5,643 s user, 378 s system)
   * - 2
     - An earlier tree beside layouts and simulations at a load average of
       10 to 14
     - 1 h 0 min 1 s
     - 104.2 min

The coverage builds and the mutant rows each add to the CPU time, as
``doc/coverage.rst`` and ``doc/mutants.rst`` describe.

Results
-------

Targets are the requirements' figures and are not adjusted to results. Each
row gives the latest figure measured for its target.

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - Target
     - Test
     - Measured
   * - Throughput, TRX, rate 9/10, early termination off, 8 iterations,
       Z = 64: TREADY high for 2,000 back-to-back frames (184.32 Gb/s)
     - ``throughput_long`` (``make toptb-long``)
     - 2,000 frames with TREADY low for 0 cycles after the first frame,
       9,995 cycles from the first to the last TLAST (5.0 cycles a frame,
       184.32 Gb/s at 400 MHz)
   * - Latency in the same run, last LLR to last information beat: 400
       cycles
     - ``throughput_long``
     - 161 cycles at most, 159.5 on average. A slot was held 3.50 cycles on
       average (at most 5) beyond 4 x M x iterations, and no frame waited in
       a load or result stage.
   * - Governor target, TRX, Z = 64, rate 3/4, early termination on,
       3.95 dB, 2,000 back-to-back frames: TREADY high after the first
       frame, cuts in under 1% of frames
     - ``gov_load_long`` (``make toptb-gov``)
     - TREADY low for 0 cycles, 0 of 2,000 frames cut, model mean 3.49
       iterations, latency at most 288 cycles (198.7 on average), LLR buffer
       peak 3 frames. A slot is held 3.90 cycles on average (at most 11)
       beyond 4 x M x iterations, a staged frame waits 0.75 cycles on
       average (at most 59) for a slot and a done slot 0.22 (at most 6) for
       the result stage.
   * - Reconfiguration at Z = 64, commits every third frame on every stream
       and each core parked and unparked in turn under full load, 903 frames
       a stream: no frame lost, duplicated, reordered or decoded with the
       wrong code, latency within 400 cycles
     - ``reconfig_long`` (``make toptb-reconfig``)
     - Every frame bit-exact and in order, no TREADY low cycle. TRX: 300
       decoder and 150 encoder commits, 453 coded frames checked, latency at
       most 161 cycles. RX2: 300 commits a stream, latency at most 164 and
       171 cycles.
   * - Backlog after a 600-cycle egress stall, rate 3/4, TRX, Z = 16: LLR
       buffer back to its level before the stall
     - ``dispatch_stall`` (``make toptb-test``)
     - Back after 98 cycles, no TREADY stall afterwards
   * - ROB occupancy, rate 3/4 with frames at cap 8: within 72 entries
     - ``rob_peak`` (``make toptb-test``)
     - Peak 72
   * - RTL bit-exact against the model on every frame
     - ``make test``
     - Every frame checked by the core and top-level suites
   * - Core completion, slot entry to stop: 4 x M x max_iter + 8 cycles
     - ``make core-test``
     - Worst 325 of 328 cycles, and a slot turn of exactly 4 cycles from the
       last P4 to the next frame's first P0 on every swap at a stop
   * - Dispatcher and ROB with behavioural cores that have load and result
       stages, 2,000 frames at one every 5 cycles, rate 3/4, Z = 4, TRX and
       RX2, with and without a parked core, with cores parked in the cycle
       after a decision for them, and with more iterations than the cores
       can carry: every frame delivered in order with its own data, no core
       shown parked with a load on its way
     - ``make disp-test``
     - 8 of 8 runs pass. Unload starts fall in consecutive cycles for 368 to
       538 of the 2,000 frames of each run. In the runs with a core parked
       throughout or with the overload, slots sat free behind an empty load
       stage while a frame waited for 0.60 to 1.13 slot-cycles a frame.
   * - Encoder, rate 9/10, no shortening, source at three beats every five
       cycles: one coded beat every cycle, TREADY high for 2,000 frames
     - ``make enc-test``
     - 5.00 cycles a frame over 2,000 frames at Z = 16 and 400 at Z = 64,
       TREADY low for 0 cycles
   * - Decoder and encoder at full load together, TRX, rate 3/4, one bank,
       300 frames each way: no stall on either side
     - ``make enc-test`` (duplex)
     - LLR TREADY and encoder TREADY low for 0 cycles, no idle cycle on the
       coded output
   * - Statistics update rate, with every input port ending a frame in about
       four cycles of five with stalls and aborts, a one-beat egress frame
       every cycle, an encoder frame every three cycles and snapshots: no
       lost update
     - ``make stat-test``
     - 4,576 counter reads a seed (832 under the worst load) equal to an
       independent Python model, up to 4 counter words written in one
       cycle, 3,084 updates of the same word in consecutive cycles (TRX,
       seed 1), 3 seeds per build
   * - CI cost: ``.ci/run`` in half an hour
     - ``.ci/run``
     - Missed, 42 min 47 s on three CPUs (see CI cost)

With the load and result stages, every test of the governor and parking lists
passes at Z = 16 on both builds, and these runs outside CI pass too:

=====================  ========  =============================================
Test                   Build     Figures
=====================  ========  =============================================
gov_sink_long          TRX Z64   2,000 frames, no cut
gov_egress_stall_long  TRX, RX2  No step during or after the stalls
park_rotate_long       TRX, RX2  Every core seen parked
=====================  ========  =============================================

Figures before the load and result stages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The per-test figures below were taken on the design before each core had its
load and result stages, and for ``gov_inflight`` and ``stat_mixed`` before
those tests were changed for the stages. They were not taken again on the
current design, and the runs at Z = 64 outside the CI lists were not
repeated on it.

At Z = 16 on both builds, and at Z = 64 where marked:

=================  ========  ==================================================
Test               Build     Figures
=================  ========  ==================================================
gov_load           RX2       No TREADY low cycle on either port, no frame cut,
                             model mean 3.34 and 3.28 iterations, latency at
                             most 369 cycles
gov_load           TRX       No TREADY low cycle, 1 of 300 frames cut, latency
                             at most 392 cycles
gov_load           TRX Z64   No TREADY low cycle, no frame cut, model mean 3.45
                             iterations, latency at most 280 cycles
gov_load_long      TRX Z64   2,000 frames, no TREADY low cycle after the first
                             frame, 174 frames cut (8.70%), model mean 3.486
                             iterations, buffer peak 15 slots
gov_overload       RX2       138 and 217 of 300 frames cut, lowest limits 4
                             and 3
gov_overload       TRX       182 of 300 frames cut, lowest limit 6, no TREADY
                             low cycle
gov_stall          RX2       GOV_STS 8 and ROB_OCC 72 at the end of both
                             stalls, no cut after them
gov_stall          TRX       GOV_STS 8 and ROB_OCC 72 at the end of both
                             stalls, 7 and 12 cuts in about 200 frames after
                             them
gov_inflight       TRX       34 frames checked at an exact boundary
gov_hyst           TRX       Every GOV_STS read as expected, 6 frames checked
                             (also at two cores, ``trx_z16_c2``)
gov_empty_release  TRX, RX2  GOV_STS 8 at the first read after the buffer
                             empties, 11 frames checked a stream
gov_rx2_mix        RX2       Stream 0 cut in 2 of 400 frames (0.5%), stream 1
                             in 245
gov_rx2_both       RX2       Model means 5.01 and 5.43 iterations, 183 and 233
                             of 300 frames cut, lowest limit 3 on both
gov_sink           TRX       600 frames, model mean 3.27 iterations, no cut,
                             limit 8 in all 100 reads
gov_sink_long      TRX Z64   2,000 frames, model mean 3.47 iterations, no cut,
                             limit 8 in all 333 reads
wrr_share          RX2       Weights 3 and 1 give stream 0 210 of 281 frames
                             (74.7%), and weights 1 and 3 give stream 1 213 of
                             284 (75.0%). LBUF_OCC reads 8 and 7 slots for
                             streams 0 and 1 at the end of both windows
rsv_park           RX2       106 and 94 frames delivered with four cores
                             parked, 25 and 22 with seven
park_oldest        RX2       ROB_OCC 72 and 16 buffer slots held while the
                             parked core held the oldest frame
reconfig           TRX       183 frames, 60 decoder and 30 encoder commits, 93
                             coded frames, latency at most 163 cycles, the
                             same at Z = 64. An earlier version of the test,
                             without encoder commits, saw no TREADY low cycle
                             and a latency of at most 170 cycles.
reconfig           RX2       183 and 183 frames, 60 commits on each stream, no
                             TREADY low cycle, latency at most 194 and 198
                             cycles, the same at Z = 64
turn_burst         TRX       400 frames, latency at most 218 cycles
turn_burst         RX2       200 and 200 frames, latency at most 231 and 228
                             cycles
park_rotate        TRX       1,980 frames, every core seen parked
park_rotate        RX2       990 and 990 frames, every core seen parked
park_rotate_long   TRX       11,880 frames, every core seen parked
reset_staged       TRX       245 frames after four resets
reset_staged       RX2       123 and 122 frames after four resets
stat_mixed         TRX       263 frames and 23 governor cuts over 9
                             intervals, all read
stat_mixed         RX2       400 frames, 56 and 2 governor cuts
stat_stall         TRX       4,502 and 4,694 backpressure cycles on streams
                             0 and 1
stat_meet          all       The WIN cause arrives 1 cycle after the
                             delivery. A W1C write 1 cycle early or in the
                             same cycle leaves it set, 1 cycle late clears
                             it. WIN_MEAN shows the new window from 3
                             cycles after the delivery.
=================  ========  ==================================================

On that design, ``gov_load_long`` missed the governor target, and
``reconfig_long`` at Z = 64 cut frames on both builds, because with one core
parked the 28 slots left could not carry rate 9/10 at eight iterations.

At Z = 64 we ran every statistics and register test on both builds with
``make -f dv/top/top.mk toptb-run``, for example::

    make -f dv/top/top.mk toptb-run TOPTB_CONFIG=rx2_z64 TOPTB_TESTS="stat_mixed \
      stat_stall stat_reset_traffic stat_snap_edge stat_reset hdr_wait stat_window \
      stat_meet regs_all"

All nine passed on TRX and on RX2, and ``wrr_share`` and ``rsv_park`` passed
on RX2 as well. These tests write the model's per-iteration history at every
Z, so governor-cut frames are checked at Z = 64 as well. On RX2 we also ran
the three long tests again on their generated folders with other simulator
seeds (initial states 902, 200 and 324), and all three passed.

==================  ========  =================================================
Test                Build     Figures
==================  ========  =================================================
stat_mixed          TRX Z64   264 frames and 50 governor cuts over 9
                              intervals, every interval read, 91 s
stat_mixed          RX2 Z64   408 frames, 40 and 40 governor cuts over 9
                              intervals, HDR_DROP 9 and 5, LEN_ERR 19 and 15,
                              107 s
stat_stall          TRX Z64   4,486 and 4,725 backpressure cycles on streams 0
                              and 1, 77 s
stat_stall          RX2 Z64   266 frames, 6,680 and 6,699 backpressure cycles,
                              77 s
stat_reset_traffic  TRX Z64   53 frames after the reset over 4 intervals, 83 s
stat_reset_traffic  RX2 Z64   44 frames after the reset over 4 intervals, 70 s
stat_snap_edge      TRX Z64   20 intervals, 349 frames, 83 s
stat_snap_edge      RX2 Z64   26 intervals, 426 frames, 86 s
wrr_share           RX2 Z64   212 of 283 frames at weights 3 and 1, 146 s
==================  ========  =================================================

On a copy of that design with row 28 of ``dv/mutants/table.csv`` applied (the
completion arbiter of the ROB's unload grants a core that is not done),
``turn_burst`` and ``reset_staged`` fail on TRX at Z = 16, both stopped by an
assertion of ``btn_rob_unload``. Row 13 (a dispatcher register reset to 1)
stops both tests in the first cycles after power-on, which shows nothing
about them in particular.

Register map
------------

The register map is written in three places: the register tables of
``doc/interface.rst``, the firmware header ``sw/btn_regs.h`` and the register
constants of ``rtl/btn_pkg.sv``. ``dv/tests/test_regmap.py``, run by ``make
model-test``, compiles the header with gcc and g++ under ``-Wall -Wextra
-Werror``. It then pairs each header macro with the package constants it must
equal (addresses, array strides, field positions and widths, reset words,
sizes and MCS entry words), prints both sides from a C program and from a
small Verilator module that imports the package, and fails on any pair that
differs. Every header macro and every ``REG_`` constant of the package must
appear in a pair.

The register tables of ``doc/interface.rst`` and the bench's own register
lists in ``dv/top/gen_top.py`` are compared with neither. A table that
drifts from the RTL is caught only where a top-level test reads or writes
the register it describes.
