# Batanes-LDPC

Batanes-LDPC is a run-time-programmable quasi-cyclic LDPC codec for a D-band
backhaul modem, in SystemVerilog. Codewords have 40 block columns of lifting
Z = 64 (2,560 bits) at rates 3/4 to 9/10. Eight layered offset min-sum cores of
four interleaved frames each decode up to 32 frames at once, and frames leave
in order per stream. The TRX build also encodes one transmit stream at the
same rate. Firmware loads codes into two code-table banks over APB4 and
switches between them with commits at frame boundaries.

```
 LLR AXIS --> btn_ing --> btn_lbuf --> btn_disp ==load bus==> btn_core x 8 --unload--> btn_rob --> egress AXIS
 (1 or 2)        |            |           |                        ^                      |
                 | ref +1     +--> btn_gov --- iteration limit ----+                      |
                 v                        | rows                                          |
 APB4 <--> btn_csr <--register bus--> btn_ctab <----------------- ref -1 ------------------+
 IRQ  <--      |                          ^ encoder copy
               v                          |
           btn_stat <--events-- btn_enc --+--> coded AXIS (TRX)
                                   ^
                           information AXIS (TRX)
```

Release 1.0 ships two builds as their own top modules: `btn_trx` (one 8Z-lane
LLR port, egress and the encoder ports) and `btn_rx2` (two 4Z-lane LLR ports
sharing the cores, and egress). A third top, `btn_fh`, is the TRX build with
HARQ soft combining on the receive stream for a fronthaul variant. It is
built and tested at Z = 16 but is not part of the release (see Known
issues), and VERSION reads 1.0 in all three. The ports, registers, frame formats and
decoding rules are in [doc/interface.rst](doc/interface.rst), and the internal
buses and pipelines in [doc/architecture.rst](doc/architecture.rst).

## Features

- Ingress with header lookup, saturation, shortening and puncturing
  insertion, length-error handling and abort, taking five 8Z-LLR words a frame
  with no gap between frames.
- A 16-frame LLR buffer in two word-parity banks. A frame and its code rows
  load into a core's load stage in three cycles.
- Layered offset min-sum cores of four interleaved slots, with 8-bit APP in
  the shifted domain, compressed 6-bit check messages in one-port banks, any
  row of up to 32 blocks, full-iteration syndrome with early termination and a
  per-stream iteration limit applied at every iteration boundary. A one-frame
  load stage and result stage per core let a slot take its next frame four
  cycles after it stops. The datapath is built from arrays of identical
  modules, so synthesis maps each of them once.
- A 72-entry reorder buffer with in-order delivery per stream, TKEEP on the
  last beat and the frame status on TUSER.
- Two code-table banks of eight codes with per-code offset and layer order,
  write checks, per-bank reference counts, MCS shadow maps and commits that
  land at each stream's frame boundary.
- An iteration governor per stream that lowers the limit in four programmable
  steps as buffer occupancy rises, only while frames wait for the cores, with
  hysteresis and a floor of 2.
- In RX2, weighted round robin between the streams and per-stream reserves of
  buffer slots, core units and ROB entries. Core parking with drain.
- A streaming encoder for the TRX transmit stream, 8Z coded bits a cycle, with
  shortening, puncturing, its own copy of the code table and commits at its
  own frame boundary.
- Statistics per stream and MCS entry (frames, parity failures, corrected
  bits, governor cuts, backpressure and an eight-bin iteration histogram), a
  one-cycle snapshot and a windowed mean iteration count.
- APB4 registers with wait states for code-table and counter reads, PSLVERR,
  interrupt causes and error counters. The read-only VERSION register at
  0x0074 reads major 1, minor 0, so firmware can tell this release from later
  ones. The C header is [sw/btn_regs.h](sw/btn_regs.h).
- In `btn_fh`, HARQ soft combining over 16 processes of the receive stream
  (`btn_harq`). TUSER of the first LLR beat names the process and whether
  the frame is a retransmission. A retransmission of a valid process with
  the same bank, code and shortening is combined as sat(stored + new) in the
  codeword domain, so a punctured first transmission and an unpunctured
  retransmission give incremental redundancy. The decision is made at header
  acceptance and travels with the frame to the egress TUSER (process,
  combined, miss, transmission count). Length errors, aborts, HARQ_FLUSH and
  bank opens invalidate processes, HARQ_VALID shows them, a miss raises
  IRQ_STATUS.HARQ_MISS, and the statistics count combined, failed combined
  and missed frames per MCS entry and keep combined frames out of the
  windowed mean.
- RAM wrappers that tile every array over 4,096 bits from the ASAP7
  `fakeram7` and `fakeregfile` macros, with simulation models in `rtl/macros`.

## Running

```
make ci          # lint, test, elab, formal, mutants and coverage: the CI command
make lint        # Verilator -Wall and slang on the three tops at Z = 64, 16 and 4
make test        # model, core, encoder, statistics, dispatcher and HARQ unit tests, top-level tests
make elab        # Yosys: no latch, loop, undriven or multiply driven net
make formal      # SymbiYosys proofs (Z = 4, statistics at the product size)
make mutants     # the planted faults of dv/mutants/table.csv marked for CI
make coverage    # line and branch coverage of the RTL and the cover points
make model       # accuracy of the fixed-point model and the Chase combining gain (outside CI)
make toptb-long  # long throughput runs (outside CI)
make toptb-gov   # the governor target at Z = 64 (outside CI)
make toptb-reconfig  # commits and parking under full load, Z = 64, both builds (outside CI)
make toptb-fh-trx    # every TRX top-level list on btn_fh with HARQ traffic off (outside CI)
make synth       # core and top timing at Z = 64 (outside CI)
make synth-units # the units of both tops at Z = 64 (outside CI)
make pnr         # layout unit by unit on ASAP7 (outside CI)
make gl          # gate-level reset from X and one top-level test (outside CI)
```

`.ci/run` installs the Python packages (NumPy, galois and pytest) into a
virtual environment under `build/venv` and runs `make ci`. The targets outside
CI need the same packages, for example with `build/venv/bin` first on PATH
after one `.ci/run`. It expects Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys with Yices and the OpenROAD flow on the machine, and
compiles every Verilator build through ccache (`build/ccache`).

The proofs are described in [doc/formal.rst](doc/formal.rst), synthesis and
the RAM macro mapping in [doc/synthesis.rst](doc/synthesis.rst), layout and
gate level in [doc/layout.rst](doc/layout.rst), the tests and CI time in
[doc/testplan.rst](doc/testplan.rst), and coverage in
[doc/coverage.rst](doc/coverage.rst).

## Results

Targets are the requirement's figures and are not adjusted to results. Each
figure names the make target that measured it.

| Target | Measured | Make target |
|---|---|---|
| 184.32 Gb/s, TREADY high for 2,000 back-to-back frames (TRX, rate 9/10, 8 iterations, Z = 64) | TREADY low for 0 cycles after the first frame, 5.0 cycles a frame (184.32 Gb/s at 400 MHz) | `make toptb-long` |
| Latency of 400 cycles from last LLR to last information beat (same run) | 161 cycles at most, 159.5 on average | `make toptb-long` |
| Governor cuts in under 1% of frames and TREADY high after the first frame (TRX, Z = 64, rate 3/4, 3.95 dB) | TREADY low for 0 cycles, 0 of 2,000 frames cut | `make toptb-gov` |
| No frame lost, duplicated, reordered or decoded with the wrong code, and latency within 400 cycles, under commits and core parking at full load (Z = 64) | Every frame bit-exact and in order, latency at most 161 cycles (TRX), 164 and 171 (RX2) | `make toptb-reconfig` |
| One coded beat every cycle and TREADY high for 2,000 frames (encoder, rate 9/10) | 5.00 cycles a frame over 2,000 frames at Z = 16 and 400 at Z = 64, TREADY low for 0 cycles | `make enc-test` |
| No stall on either side with decoder and encoder at full load together | Both TREADYs low for 0 cycles, no idle coded cycle | `make enc-test` (duplex) |
| Fixed-point model within 0.3 dB of floating layered sum-product at FER 1e-2 | 0.05 dB at rate 3/4, 0.08 dB at rate 9/10 | `make model` |
| RTL bit-exact against the model on every frame | Every frame checked by the core and top-level suites | `make test` |
| Slot entry to stop within 4 x M x max_iter + 8 cycles | Worst 325 of 328 cycles, slot turn 4 cycles | `make core-test` |
| LLR buffer back to its level after a 600-cycle egress stall (TRX, Z = 16) | Back after 98 cycles | `make toptb-test` (`dispatch_stall`) |
| ROB occupancy within 72 entries (rate 3/4, frames at cap 8) | Peak 72 | `make toptb-test` (`rob_peak`) |
| Every frame in order with its own data, no core shown parked with a load on its way (behavioural cores) | 9 of 9 runs pass | `make disp-test` |
| No lost statistics update | 4,576 counter reads a seed equal to a Python model, 3 seeds per build | `make stat-test` |
| `btn_fh` bit-exact against the model with fresh, combined and missed frames (Z = 16) | 14 of 14 HARQ tests pass on `fh_z16` | `make toptb-test` |
| `btn_fh` TREADY high and latency within 400 cycles with every kind of decision (Z = 16 smoke, rate 9/10) | TREADY low for 0 cycles after the first frame, latency at most 164 cycles over 120 frames | `make toptb-test` (`harq_tput`) |
| Every TRX top-level test passes on `btn_fh` with HARQ traffic off (Z = 16) | 113 of 114 pass, `gov_overload` fails (see Known issues). The six register tests that check the `btn_fh` map were run apart from the other 107 | `make toptb-fh-trx` |
| `btn_harq` decisions, invalidations and stored words under random stalls | 6 of 6 runs pass (Z = 16 and 4, three seeds) | `make harq-test` |
| Chase combining gain at FER 1e-2, two transmissions against one (reported, no target) | 2.99 dB at rate 3/4, 3.01 dB at rate 9/10, 5,000 frames a point | `make model` |
| Every proof decided and proved | 26 of 26 proved (21 of the released builds, 5 of `btn_fh`) | `make formal` |
| 90% of lines and of branches, every cover point | 603 of 603 line points, 826 of 826 branch points, 29 of 29 cover points | `make coverage` |
| Every mutant caught, proved equivalent or waived with a reason | 44 of 46 caught, row 25 proved equivalent, row 34 waived | `make mutants` |
| `.ci/run` within half an hour | 18 min 32 s and 129.7 CPU minutes on eight CPUs, beside a synthesis run on three threads. Missed on three CPUs, 42 min 47 s for the released tree without `btn_fh` | `.ci/run` |
| 2.5 ns for the core at Z = 64 (ASAP7 slow corner) | Worst slack 653.1 ps before placement | `make synth` |
| 2.5 ns for the tops at Z = 64 | Worst slack 369.7 ps (`btn_trx`), 770.9 ps (`btn_rx2`) before placement | `make synth` |
| 2.5 ns for each unit at Z = 64 | Worst slack 130.0 ps (LLR buffer, RX2) at the least, before placement. Registers 526.6 ps, encoder 396.7 ps, ingress 471.0 ps, code table 593.1 ps, dispatcher 828.7 ps, ROB 781.5 ps, statistics 897.2 ps, governor 1,013.3 ps (worst build of each) | `make synth-units` |
| Every net routed, no DRC violation, no negative setup or hold slack (unit by unit at Z = 16, ASAP7 WC and BC) | 34 of 34 runs passed, with every net routed, 0 router DRC violations and no negative slack at either corner | `make pnr` |
| Every control output known when reset ends (gate level, TRX top with two cores at Z = 4) | Known on each of the 64 cycles after reset | `make gl-reset` |
| `rates` passes on the gate-level netlist | Passed: 40 frames, ROB peak 25 and LLR buffer peak 16, as on the RTL | `make gl-test` |

## Known issues

Every feature of the requirements, other than the later work that they
list, is built, tested at the top level and laid out.

HARQ combining, the first of the later work, is built in `btn_fh` and tested
at Z = 16 only. These checks of `btn_fh` have not been run:

- No proof of `btn_harq`. Its rules are checked by its concurrent
  assertions in `make harq-test` and in the `fh_z16` runs.
- `make coverage` reads the `trx_z16` and `rx2_z16` runs and the unit
  benches, and neither `btn_harq` nor the HARQ logic of the other units is in
  its figures. No mutant row lies on the HARQ lines.
- No synthesis, timing or layout of `btn_fh` or `btn_harq`, and no gate-level
  run.
- None of the Z = 64 targets (`make toptb-long`, `make toptb-gov`, `make
  toptb-reconfig`) with HARQ traffic. The throughput and latency of
  `btn_fh` are measured only by `harq_tput` at Z = 16.
- VERSION reads 1.0 in every build, because `btn_fh` is not yet released.
- `gov_overload` fails on `fh_z16` in `make toptb-fh-trx` (listed in
  `TOPTB_FH_TRX_FAIL`). Every frame is bit-exact, but `btn_fh` cuts 116 of
  300 frames where `btn_trx` cuts 104, so the overload has drained before
  the test samples GOV_STS. The cause is taken to be the three cycles of
  `btn_harq` ahead of the buffer, and no run has confirmed it.
- Reset clears the maps and the code table, so a retransmission in the first
  cycle after reset is dropped for its header and cannot show a miss.
  `harq_reset` checks that drop and the misses once the table is loaded.

Limits of the checks:

- Paths between a unit's own logic and its parts are not timed whole. The
  own-logic runs turn the parts' pins into ports (`syn/pnr/evert.tcl`), so
  such a path is timed in two halves against the SDC's port delays. Those
  count from the clock at the first register that OpenSTA lists, which
  stands for the registers on the far side of every port.
- The formal proofs cover each unit on its own. A rule that one proof assumes
  of another unit is proven in that unit's proof or listed as left out in
  [doc/formal.rst](doc/formal.rst). The encoder drain bound holds only while
  the input is idle, so it does not bound how long a frame waits while later
  frames keep arriving. The MCS entry range rule is proven of the shadow maps,
  and no proof states that the active map changes only at a commit landing.
  The code table's two-cycle acknowledge is read from its RTL, not proven.
- A STAT_SNAP write and an ING_ABORT write cannot share an APB access cycle or
  follow one cycle apart, so `stat_snap_edge` places the snapshot two cycles
  before and after an abort. Its aborted encoder frames carry no stall
  cycles, because the encoder input stalled only on a last beat in these
  runs.
- `stat_reset_traffic`, `stat_snap_edge`, `stat_reset` and `hdr_wait` run in
  CI at Z = 16 only. They passed at Z = 64 on both builds outside CI (see
  [doc/testplan.rst](doc/testplan.rst)).

Targets missed or not measured:

- `.ci/run` misses the half-hour aim on three CPUs, and took 18 min 32 s on
  eight. Most of its time is the top-level suite
  (Verilator builds of five configurations and about 180 runs) and the mutant
  builds, and no setting was found that shortens them without weakening a
  check. `btn_fh` has not been timed on three CPUs.
- The Z = 64 timing is before placement. The worst paths of both tops are
  the ingress write addresses into the LLR buffer's 40 tiles, each driven by
  one cell without the buffer tree that placement would add. No Z = 64 run
  has been placed.
- The top cannot yet be laid out with its cores as macros, because OpenSTA
  and Icarus refuse the parameters that the flow writes on the black-box
  cores (STA-0171).
- Plain `assign` statements carry no Verilator line or branch point, so most
  of the logic of the 495 `assign` statements in `rtl/` is outside the
  coverage figure. Verilator's `--coverage-expr` would count part of it and
  is not built (see [doc/coverage.rst](doc/coverage.rst)).
- No test list runs at Z = 4 in CI. Run by hand, every top-level test but
  `lane_cover`, which has no Z = 4 codes, passes at Z = 4 on both builds
  (see [doc/testplan.rst](doc/testplan.rst)).

No top-level test is a known failure (`make toptb-known-fail` runs empty
lists).

Weaknesses of the slot turnover:

- The stage and result-stage wait bounds hold only while the ROB starts a
  done core within (NUM_CORES - 1) x 3 cycles, which the core asserts
  (`a_unload_served`). The core unit bench builds the core with NUM_CORES =
  11, because its unload delays reach 30 cycles.
- The core proof runs with two slots, where at most one done slot can wait
  for the result stage. The stop-order queue of four slots is covered only by
  the `queue` set of `make core-test`.
- `o_next_stop` counts down from 4 x M x max_iter, not from the cap that the
  governor's limit gives.
- The core unit bench reads signals inside the core for its slot-turn and
  wait figures and to place the frames of the `queue` set.

Other weaknesses:

- The gate-level reset bench holds every input idle and checks control
  outputs only.
- With the reset thresholds (9, 11, 13 and 15) only one RX2 stream can reach a
  governor step when both are overloaded, because the two share 16 buffer
  slots. With thresholds of 4 to 10 both streams step and are cut
  (`gov_rx2_both`).
- A port whose source pauses in the middle of a frame keeps its stream's
  buffer reserve from the other stream until the frame ends.
- A stream that waits for the one unparked core is held back by the cores, so
  the governor may step in `mixed_core` (RX2, seven cores parked). The test
  checks each cut frame against the model's iteration history, as the
  governor tests do.
- The top-level twin of the governor wait rule (`a_wait_no_room`) checks TRX
  only, because the RX2 core reserve cannot be seen at the ports. The
  dispatcher proof checks the rule in both builds.
- The dispatcher proof does not check the core choice (a free slot first,
  then the nearest next stop) or the core unit counts. Only `make disp-test`
  exercises them, and its behavioural cores draw each frame's iteration count
  instead of decoding, so its governor and stall counts say nothing about the
  governor target.
- Assertions that use `$isunknown` never fire in Verilator, which is
  two-state.
- The core testbench's check that a lowered limit is obeyed at the next
  iteration boundary assumes one layer every four cycles.
- Every governor step is left once the stream's buffer is empty, so a
  top-level test can hold a lowered limit only while frames wait.
  `prog_gov_pin` keeps its batches under the limit with filler frames, about
  three times as many as its runs needed at Z = 16. It fails, and never
  passes falsely, if the fillers run out early. `gov_inflight` parks every
  core to keep its waiting frame in the buffer.
- A layer order that names a row twice is accepted and decoded with check
  messages per layer position, but the Python model refuses such an order,
  so no test decodes one.
- Mutant row 34, a reset value in the statistics unit, is waived. eqy cannot
  prove a changed reset value, so the argument that it cannot be seen is
  written in [doc/mutants.rst](doc/mutants.rst) and no tool checks it.
- The eqy proof of the saturation compare (mutant row 25) holds for
  `btn_core_lane` at Z = 4 only.
- The core simulates about 2 to 2.5 times slower with its datapath split into
  modules that Verilator keeps apart, and unrolling their loops would double
  or triple the C++. The top-level builds inline `btn_core_read` and
  `btn_cnu_check` (`rtl/lint/btn_toptb_inline.vlt`), which compiles faster and
  runs as fast. The Z = 16 top-level coverage builds leave the four datapath
  modules without counters (`rtl/lint/btn_toptb_cov.vlt`), which halves those
  runs, and count their points from the core unit runs.
- The shipped codes at Z = 16 reach only 192 of the 288 lane and column
  choices, so `lane_cover` loads 16 codes that reach all of them and every
  rotation step on every lane. These reach 2,264 of the 4,608 combinations
  of lane, column choice and rotation, and of six faults planted in the lane
  reads `lane_cover` misses one, a wrong rotation on a lane and column where
  no code places that step.
