Batanes-LDPC top-level test plan
================================

The top-level testbench drives a shipped top (``btn_trx`` or ``btn_rx2``)
through its ports only. Expected frames come from the fixed-point reference
model in ``dv/model``, which is run on the LLRs that the ingress is specified
to use, so a frame with a length error is checked against the model on its
padded LLRs. The bench never reads a value from inside the design.

Testbench
---------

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
- A watchdog fails the test when the cycle limit is reached, and every wait
  in the script has its own limit.
- Latency is taken per frame from the cycle the last LLR is accepted to the
  cycle the last egress beat is accepted. Throughput is the number of cycles
  TREADY is low between the first and the last TLAST on a port.

Checks that hold in every test:

- During reset, from the second reset cycle on, TREADY of every LLR port,
  PREADY and the egress TVALID are low.
- The egress holds TVALID, TDATA, TKEEP, TLAST and TUSER while TREADY is low.
- APB accesses to registers outside the code table complete with no wait
  state.
- The TRX encoder ports stay idle (TREADY and TVALID low).

Every run starts from random initial state (``--x-initial unique``,
``--x-assign unique``, ``+verilator+rand+reset+2``) with assertions on, on a
seed derived from the test name, the build and Z.

Tests
-----

==================  ===========================================================
Test                Stimulus and checks
==================  ===========================================================
regs                Reset values, read and write, every PSLVERR case of the
                    register map that can be reached without traffic, CT_DATA
                    and CODE readback, ROWS clearing a code, COMMIT_STS fields
                    (open, active, referenced during a paused frame), a commit
                    closing the open bank, CT_WSEL of a bank that is still
                    referenced after its commit landed, IRQ_STATUS W1C and the
                    interrupt output, immediate commits of the TRX transmit
                    stream.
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
reset               Reset in mid-traffic, an APB access and a first LLR beat
                    in the first cycle after reset, reset values after
                    traffic, reset during a CT_DATA write with frames in
                    flight and the egress stalled, traffic after each reset.
dispatch_stall      Rate 3/4 at full load: an egress stall of 600 cycles (long
                    enough to fill the ROB and the buffer), then cores 4 to 7
                    parked for 300 cycles. After each, LBUF_OCC must return to
                    its pre-stall level and TREADY must stay high for the next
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
commit_wait         The egress is held until a first beat waits with TREADY
                    low. A commit then must not land before that frame's
                    TLAST, and the frame uses the old map.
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
==================  ===========================================================

Cover points
------------

We count a cover point as hit when the figure or check named below is seen
in a passing run.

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
  dropped frame.
- A commit landing between frames, at a TLAST, and after an abort, and a
  commit pending while a first beat waits.
- Two offsets in flight at once, the sparse and weight-3 codes, a code reload
  with another row count.
- Reset in mid-traffic and during an APB write.

Running
-------

``dv/top/top.mk`` builds one simulator per build and Z with Verilator and runs
named test lists. ``toptb-test`` runs every test at Z = 16 on both builds and
a shorter set at Z = 64, less the known failures, which are listed per build
and Z (``TOPTB_TRX16_FAIL`` and so on) and run by ``toptb-known-fail``.
``toptb-long`` runs ``throughput_long``. Each target prints one line per test
with the figures it measured and a closing ``N passed, N failed`` line, and
exits non-zero when a test fails.

``TOPTB_INIT=0`` starts the design from zero instead of random state. It is
meant for separating a reset fault from a later one and is never used in CI.
