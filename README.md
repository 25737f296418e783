# Batanes-LDPC

Batanes-LDPC is a run-time-programmable quasi-cyclic LDPC codec for a D-band
backhaul modem, in SystemVerilog. Codewords have 40 block columns of lifting
Z = 64 (2,560 bits) at rates 3/4 to 9/10. Eight layered offset min-sum cores
of four interleaved frames each decode up to 32 frames at once, and frames
leave in order per stream. The TRX build also encodes one transmit stream at
the same rate. Firmware loads codes into two code-table banks over APB4 and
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

Two builds are shipped as their own top modules: `btn_trx` (one 8Z-lane LLR
port, egress, and the encoder ports) and `btn_rx2` (two 4Z-lane LLR ports
sharing the cores, egress). The ports, registers, frame formats and the
bit-exact decoding rules are in [doc/interface.rst](doc/interface.rst), the
internal buses and pipelines in [doc/architecture.rst](doc/architecture.rst).

## Features

- Ingress with header lookup, saturation, shortening and puncturing
  insertion, length-error handling, abort, and five 8Z-LLR words a frame with
  no gap between frames.
- A 16-frame LLR buffer in two word-parity banks, and three-cycle loads of a
  frame and its code rows into a core's load stage, which feeds the core's
  slots as they free.
- Layered offset min-sum cores: four interleaved slots, 8-bit APP kept in the
  shifted domain, compressed 6-bit check messages in two one-port banks,
  order-preserving lane selection for any row of up to 32 blocks,
  full-iteration syndrome with early termination, and a per-stream iteration
  limit input applied at every iteration boundary. Each core has a one-frame
  load stage and a one-frame result stage, so a slot turns over to its next
  frame four cycles after it stops, and results are unloaded beside the
  running slots. The datapath is built from arrays of identical modules (an
  APP column and a code-row store per block column, a lane read and a lane
  update per lane, and a check node per check), so synthesis maps each of
  them once.
- A 72-entry reorder buffer with in-order delivery per stream, egress TKEEP on
  the last beat and the frame status on TUSER.
- Two code-table banks of eight codes with per-code offset and layer order,
  write checks on block masks held in flops, per-bank reference counts, MCS
  shadow maps and commits that land at each stream's frame boundary.
- An iteration governor per stream that lowers the iteration limit in four
  programmable steps as the stream's buffer occupancy rises, only while
  frames wait for the cores, with hysteresis and a floor of 2.
- In RX2, weighted round robin between the streams and per-stream reserves
  of buffer slots, core units and ROB entries, held back only while their
  stream has a frame waiting. Core parking with drain.
- A streaming encoder for the TRX transmit stream: eight block columns a
  cycle into ten parity accumulators, pipelined staircase back-substitution,
  shortening and puncturing, 8Z coded bits a cycle, its own copy of the code
  table, bank references and commits at its frame boundary.
- Statistics per stream and MCS entry in RAM (frames, parity failures,
  corrected bits, governor cuts, backpressure cycles and an eight-bin
  iteration histogram), a snapshot that freezes every counter in one cycle,
  and a windowed mean iteration count per stream.
- APB4 registers with wait states for code-table and counter reads,
  PSLVERR, interrupt causes and error counters. The C register header is
  [sw/btn_regs.h](sw/btn_regs.h).
- RAM wrappers that tile every array over 4,096 bits from the ASAP7
  platform's `fakeram7` and `fakeregfile` macros, with simulation models in
  `rtl/macros`.

## Running

```
make ci          # lint, test, elab, formal, mutants and coverage: the CI command
make lint        # Verilator -Wall and slang on both builds at Z = 64, 16 and 4
make test        # model, core, encoder, statistics and dispatcher unit tests, top-level tests
make elab        # Yosys: no latch, loop, undriven or multiply driven net
make formal      # SymbiYosys proofs (Z = 4, statistics at the product size)
make mutants     # the planted faults of dv/mutants/table.csv marked for CI
make coverage    # line and branch coverage of the RTL and the cover points
make model       # accuracy of the fixed-point model (outside CI)
make toptb-long  # long throughput runs (outside CI)
make toptb-gov   # the governor target at Z = 64 (outside CI)
make toptb-reconfig  # commits and parking under full load, Z = 64, both builds (outside CI)
make synth       # core and top timing at Z = 64 (outside CI)
make synth-units # the units of both tops at Z = 64 (outside CI)
make pnr         # layout unit by unit on ASAP7 (outside CI)
make gl          # gate-level reset from X and one top-level test (outside CI)
```

The proofs and what each leaves out are in [doc/formal.rst](doc/formal.rst),
the synthesis runs and the RAM macro mapping in
[doc/synthesis.rst](doc/synthesis.rst), the layout and gate-level runs in
[doc/layout.rst](doc/layout.rst), the tests in
[doc/testplan.rst](doc/testplan.rst), and the coverage measure in
[doc/coverage.rst](doc/coverage.rst).

`.ci/run` installs the Python packages into a virtual environment under
`build/` and runs `make ci`. Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys with Yices and the OpenROAD flow are expected on the machine.
Every Verilator build compiles through ccache (installed by `.ci/run` when
missing), with one cache in `build/ccache`.

## Measured results

Every figure below names the make target that measured it. Targets are the
customer's figures and are not adjusted to results.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Throughput, TRX, rate 9/10, early termination off, 8 iterations, Z = 64 | TREADY high for 2,000 back-to-back frames (184.32 Gb/s) | 2,000 frames with TREADY low for 0 cycles after the first frame, 9,995 cycles from first to last TLAST (5.0 cycles a frame, 184.32 Gb/s at 400 MHz) | `make toptb-long` |
| Latency, same run, last LLR to last information beat | 400 cycles | 161 cycles at most, 159.5 on average. A slot was held 3.50 cycles on average (at most 5) beyond 4 x M x iterations, and no frame waited in a load or result stage | `make toptb-long` |
| Reconfiguration at Z = 64: commits every third frame on both streams (TRX: the decoder stream and the encoder stream), every core parked and unparked in turn under full load, 903 frames a stream | no frame lost, duplicated, reordered or decoded with the wrong code, latency within 400 cycles | every frame bit-exact and in order, no TREADY low cycle. TRX: 300 decoder and 150 encoder commits, 453 coded frames checked, latency at most 161 cycles. RX2: 300 commits a stream, latency at most 164 and 171 cycles | `make toptb-reconfig` |
| Accuracy, fixed-point model against floating layered sum-product at FER 1e-2, 5,000 frames a point | within 0.3 dB | 0.05 dB at rate 3/4, 0.08 dB at rate 9/10 | `make model` |
| Bit-exactness of the RTL against the model | every frame | every frame checked by the core and top-level suites | `make test` |
| Core completion, slot entry to stop | 4 x M x max_iter + 8 cycles | worst 325 of 328 cycles in the core unit suite, and a slot turn of exactly 4 cycles from the last P4 to the next frame's first P0 on every swap at a stop | `make core-test` |
| Backlog after a 600-cycle egress stall, rate 3/4, TRX, Z = 16 | LLR buffer back to its level before the stall | back after 98 cycles, no TREADY stall afterwards | `make toptb-test` (`dispatch_stall`) |
| ROB occupancy peak, rate 3/4 with frames at cap 8 | within 72 entries | 72 | `make toptb-test` (`rob_peak`) |
| Dispatcher and ROB with behavioural cores that have load and result stages, 2,000 frames at one every 5 cycles, rate 3/4, Z = 4, TRX and RX2, with and without a parked core, with cores parked in the cycle after a decision for them, and with more iterations than the cores can carry | every frame delivered in order with its own data, no core shown parked with a load on its way | 8 of 8 runs pass. Unload starts in consecutive cycles: 368 to 538 of the 2,000 in each run. In the runs with a core parked throughout or with the overload, slots sat free behind an empty load stage while a frame waited for 0.60 to 1.13 slot-cycles a frame | `make disp-test` |
| Core at Z = 64, four slots, ASAP7 slow corner, before placement: its own logic and eight module variants (column, code rows, channel, lane read, lane update, check node, lane map, unload), each mapped once, linked and timed in OpenSTA | 2.5 ns | 646.6 ps, from the check-message banks into the lane update at P2. Stage P0 879.5 ps, P1 709.3 ps, P4 1,343.5 ps, the unload 975.8 ps. 2,463,527 cells, 24 macros, 341,055.0 um2. Each module mapped in at most 38 s and 0.6 GB, the core's own logic in 1 min 12 s and 0.7 GB, the linked timing run in 5 min 41 s at 8.3 GB. Before the slot entry, move and P0 selects were registered in every column, channel and code-row module the core missed by 606.5 ps | `make synth` |
| Tops at Z = 64 before placement: glue logic, the unit netlists of `make synth-units` and eight core models, linked in OpenSTA | 2.5 ns | `btn_trx` 369.7 ps (568,193 cells, 172 macros), `btn_rx2` 760.0 ps (553,262 cells, 164 macros), after the LLR buffer's read addresses were registered beside its tiles (-107.1 ps and 3.1 ps before). Both worst paths are ingress write addresses into the buffer's 40 tiles, nets without a buffer tree | `make synth` |
| Governor target: TRX, Z = 64, rate 3/4, early termination on, 3.95 dB (model mean 3.49 iterations), 2,000 back-to-back frames | TREADY high after the first frame, governor cuts in under 1% of frames | TREADY low for 0 cycles, 0 of 2,000 frames cut, latency at most 288 cycles (198.7 on average), LLR buffer peak 3 frames. A slot is held on average 3.90 cycles (at most 11) beyond 4 x M x iterations, a staged frame waits 0.75 cycles on average (at most 59) and a done slot 0.22 (at most 6) for the result stage | `make toptb-gov` |
| Encoder throughput, rate 9/10, no shortening, source at three beats every five cycles | one coded beat every cycle, TREADY high for 2,000 frames | 5.00 cycles a frame over 2,000 frames at Z = 16 and 400 at Z = 64, TREADY low for 0 cycles | `make enc-test` |
| Decoder and encoder at full load together, TRX rate 3/4, one bank, 300 frames each way | no stall on either side | LLR TREADY and encoder TREADY low for 0 cycles, no idle cycle on the coded output | `make enc-test` (duplex) |
| Statistics update rate: every input port ending a frame in about four cycles of five with stalls and aborts, a one-beat egress frame every cycle, an encoder frame every three cycles, snapshots | no lost update | 4,576 counter reads a seed (832 under the worst load) equal to an independent Python model, up to 4 counter words written in one cycle, 3,084 updates of the same word in consecutive cycles (TRX seed 1), 3 seeds per build | `make stat-test` |
| Formal proofs at Z = 4: ROB order and release, dispatcher order and bank use, code-table bank safety and commit landing, core completion bound, LLR buffer order and slot ownership (4 slots), ingress header references, slot takes, word order and frame completion (4 slots), encoder frame order and bank release (2 codes), encoder drain with an idle input, no lost statistics update (4 entries), register block error counters and STAT read wait states (with the statistics unit at the product size); at the product size: governor limit range, step entry and return to 8, statistics event capture, snapshot interval and windowed mean | proved, every run decided | 21 of 21 proved (k-induction or PDR) within a `.ci/run`, the core completion bound counted from a frame's entry into its slot, with the load-stage and result-stage waits. Run alone with `-j2` at a load average near 20: 9 min 12 s, 1,044 s of proof time, of which the ingress, governor and encoder runs took 57 s | `make formal` |
| Code coverage of the RTL: the line and branch totals that `verilator_coverage` prints for the points of `rtl/` after the exclusions of `dv/coverage/exclusions.txt`, each source point counted once over the Z = 16 top-level and unit runs | 90% of lines and of branches, every cover point of the test plan | 602 of 602 line points, 826 of 826 branch points (100%), 29 of 29 cover points hit, within a `.ci/run` | `make coverage` |
| Mutants in CI, 46 planted one-line faults: the 30 first drawn (three of them replaced after their lines were removed), 3 for the encoder, 3 for the statistics, 4 for the governor and 6 for the load and result stages, the dispatcher and the ROB unload. Each row runs against the smallest bench that catches it | every fault caught, proved equivalent or waived with a reason | 44 caught, row 25 proved equivalent by eqy on `btn_core_lane` alone, row 34 waived (not visible at the ports). 46 rows in 729 s within a `.ci/run` on three CPUs | `make mutants` |
| CI cost: `.ci/run` (lint, test, elab, formal, mutants and coverage) on a clean clone with an empty HOME | half an hour, the requirements' aim, with every check kept | missed. 49 min 20 s of wall time and 145.8 CPU minutes (8,403 s user, 344 s system) on three CPUs (`taskset -c 5,6,7`, so `make ci` at -j3), beside one detailed route on three threads. A run on two CPUs (`taskset -c 6,7`), with up to two layout runs on the other six, took 50 min 23 s and 100.4 CPU minutes. An earlier run beside layouts and simulations at a load of 10 to 14 took 1 h 0 min 1 s and 104.2 CPU minutes. An earlier tree, before the stress cases and the proofs added since, took 43 min 34 s and 86.7 CPU minutes on two CPUs of a less loaded machine, and 25 min 22 s on four CPUs. The top-level suite is about half of the CPU time and the mutants about a quarter. The mutant baselines are now the same simulators as the unit coverage builds, which took seven mutant rows with their baselines from 9.3 to 5.7 CPU minutes (`dv/mutants/mutate.py run --only`, two CPUs shared with other jobs) | `.ci/run` |
| Dispatcher and ROB at Z = 64 on their own after the load and result stages were added, RAMs on macros, ASAP7 slow corner, before placement | 2.5 ns | worst slack 791.1 ps (dispatcher, RX2), 834.8 ps (ROB, TRX). The free-unit sum arrives at 986.2 ps and the core choice tree at 964.4 ps | `make synth-units` |
| Code table at Z = 64 on its own, RX2, RAMs on macros, ASAP7 slow corner, before placement | 2.5 ns | worst slack 825.1 ps, 102,465 cells, 12 macros | `make synth-units` |
| Units at Z = 64 on their own (now with the parameters that each top gives them), RAMs on macros, ASAP7 slow corner, before placement: statistics, register block, encoder, governor, ingress, LLR buffer | 2.5 ns | worst slack 961.7 ps (statistics), 675.2 ps (registers), 396.7 ps (encoder), 1,138.5 ps (governor), 460.8 ps (ingress, TRX, 149,933 cells after one word register was removed; 158,445 before), 121.3 ps (LLR buffer, RX2, with the write addresses formed ahead of the port grant and the read addresses registered; -94.0 ps before the first change) | `make synth-units` |
| Gate level: reset from X of the whole TRX top with two cores at Z = 4, hierarchical netlist from the flow (46 distinct modules below the top, 723,268 cells, 45 macros) in Icarus with the platform's cell models | every control output known when reset ends | TVALID, TREADY, PREADY, PSLVERR and the interrupt known on each of the 64 cycles after reset. Build 59 s at 7.0 GB, run 59 s | `make gl-reset` |
| Gate level: one top-level test on the same netlist in Verilator, with the core, its repeated modules and the larger units as hierarchical blocks | `rates` passes | passed, with the same stimulus and figures as on the RTL (40 frames, ROB peak 25, LLR buffer peak 16). Build 13 min at 3.5 GB at most, with the compiler cache of an earlier build (plan 40 s, the hierarchical blocks and the top 10 min 16 s, C++ 2 min 3 s), `rates` 18 s. From a clean folder the build took 25 min on a machine at a load of 20 to 28 | `make gl-test` |
| Layout unit by unit at Z = 16 from one config and SDC, ASAP7 WC and BC (see [doc/layout.rst](doc/layout.rst)) | every net routed, no DRC, no negative setup or hold slack | 33 of the 34 runs of `make pnr` passed with every net routed, no router DRC violation and no negative slack: `btn_gov`, `btn_csr`, `btn_csr-rx2`, `btn_stat`, `btn_stat-rx2`, `btn_lbuf`, `btn_lbuf-rx2`, `btn_disp`, `btn_disp-rx2`, `btn_rob`, `btn_rob-rx2`, `btn_ctab_bank`, `btn_ctab_mask`, `btn_ctab_commit`, `btn_ctab_own`, `btn_enc_in`, `btn_enc_acc`, `btn_enc_par`, `btn_enc_out`, `btn_enc_own`, `btn_ing` and `btn_ing-rx2`, and of the core `btn_core_col`, `btn_core_channel`, `btn_core_read`, `btn_core_lane`, `btn_cnu_check`, `btn_cnu_own`, `btn_core_turn`, `btn_core_unload`, `btn_core_map`, `btn_core_code` and `btn_core_own` (figures in doc/layout.rst). `btn_rob` was laid out before one OR gate was added to its read enable. `btn_csr`, `btn_lbuf` and `btn_stat` passed once hold repair could insert buffers up to half the instances (`syn/pnr/repair.tcl`), and `btn_disp` and `btn_disp-rx2` with a 60 ps hold repair margin. Missed after three attempts: `btn_core_stage`, whose third attempt passed CTS and global routing and had finished the first iteration of detailed routing at a peak of 17.0 GB when it was stopped (the second was killed by the kernel for memory in detailed routing, the first stopped in CTS at the hold buffer limit). | `make pnr` |

## Known issues

Features not built yet:

- Layout of the core's load stage. The core and the rest of the top are far past
  40,000 cells at every size we build, so `make pnr` lays out the units of
  the top and the parts of the core one by one at Z = 16, from
  `syn/pnr/config.mk` and `syn/pnr/constraint.sdc`. The code table, the
  encoder and the check-node unit are past 40,000 cells too and are laid out
  as their parts and their own logic. 33 of the 34 runs have passed.
  `btn_core_stage` is missed after three attempts. Its third had finished
  the first iteration of detailed routing at 17.0 GB when it was stopped.
  See [doc/layout.rst](doc/layout.rst).
- The runs of a unit's own logic turn its parts' pins into ports
  (`syn/pnr/evert.tcl`), so a path between the own logic and a part is
  timed in two halves, each against the SDC's port delays, and not as one
  path.
- The formal proofs cover each unit on its own, and each rule that one
  proof assumes of another unit is proven in that unit's proof. The encoder
  drain proof holds while the input is idle, so it does not bound how long
  a frame waits while later frames keep arriving. The MCS entry range rule
  is proven of the shadow maps, and no proof states that the active map
  changes only at a landing. The two-cycle acknowledge of the code table is
  read from its RTL, not proven. See [doc/formal.rst](doc/formal.rst).
- A STAT_SNAP write and an ING_ABORT write cannot share an APB access cycle
  or follow one cycle apart, so `stat_snap_edge` places the snapshot two
  cycles before and after an abort. Its aborted encoder frames carry no stall
  cycles, because in our runs the encoder input stalled only on a last beat.
- `stat_reset_traffic`, `stat_snap_edge`, `stat_reset` and `hdr_wait` run
  in CI at Z = 16 only. They passed at Z = 64 on both builds outside CI (see
  [doc/testplan.rst](doc/testplan.rst)).

Weaknesses of the slot turnover:

- The stage and result-stage wait bounds of the core hold only while the ROB
  starts a done core within (NUM_CORES - 1) x 3 cycles, which the core
  asserts (`a_unload_served`). The core unit bench builds the core with
  NUM_CORES = 11, because its unload delays reach 30 cycles.
- The core proof runs with two slots, where at most one done slot can wait
  for the result stage. The stop-order queue of four slots is covered only
  by the `queue` set of `make core-test`.
- `o_next_stop` counts down from 4 x M x max_iter, not from the cap that the
  governor's limit gives.
- The core unit bench reads signals inside the core for its slot-turn and
  wait figures and to place the frames of the `queue` set.

Targets missed or not measured:

- `.ci/run` takes 43 to 60 minutes on two CPUs, against the aim of half an
  hour. Most of it is the top-level suite (Verilator builds of four
  configurations and about 170 runs) and the mutant builds. We found no
  setting that shortens them without weakening a check.
- The timing figures at Z = 64 are before placement. The worst paths of
  both tops are now the ingress write addresses into the LLR buffer's 40
  tiles, each driven by one cell without a buffer tree, which only
  placement would add. No run at Z = 64 has been placed.
- Plain `assign` statements carry no Verilator line or branch point, so the
  logic they hold (most of the 495 `assign` statements in `rtl/`) is outside
  the coverage figure. Only a conditional operator in one is counted, as a
  branch pair. Verilator's `--coverage-expr` would count part of it and is
  not built (see [doc/coverage.rst](doc/coverage.rst)).
- No test list runs at Z = 4 in CI. Run by hand outside CI, every
  top-level test but `lane_cover`, which has no Z = 4 codes, passes at Z = 4
  on both builds (see [doc/testplan.rst](doc/testplan.rst)).
- OpenSTA and Icarus refuse the parameters that the flow writes on the
  black-box cores of the rest of the top (STA-0171), so the top cannot yet be
  laid out with its cores as macros.

No top-level test is a known failure at present (`make toptb-known-fail`
runs the empty lists).

Other weaknesses:

- The layout's port delays count from the clock at the first register that
  OpenSTA lists, which stands for the registers on the far side of every
  port. The reset bench holds every input idle and checks control outputs
  only.

- With the reset thresholds (9, 11, 13 and 15) only one RX2 stream can
  reach a governor step when both are overloaded, because the two share 16
  buffer slots. With thresholds of 4 to 10 both streams step and are cut
  (`gov_rx2_both`).
- A port whose source pauses in the middle of a frame keeps its stream's
  buffer reserve from the other stream until the frame ends.
- With the load stages, a stream that waits for the one unparked core is
  held back by the cores, so the governor may step in `mixed_core` (RX2,
  seven cores parked). The test checks each cut frame against the model's
  iteration history, as the governor tests do.
- The top-level twin of the governor wait rule (`a_wait_no_room`) checks
  TRX only, because the RX2 core reserve cannot be seen at the ports. The
  dispatcher proof checks it in both builds, with the reserve taken from the
  dispatcher's own flag.
- The dispatcher proof does not check the core choice (a free slot first,
  then the nearest next stop) or the core unit counts. Only `make disp-test`,
  which runs behavioural cores, exercises them.
- `make disp-test` draws each frame's iteration count in its behavioural
  cores (2 to 5, or 3 to 6 in the overload runs) instead of decoding, so its
  governor and stall counts say nothing about the governor target.
- Assertions that use `$isunknown` never fire in Verilator, which is
  two-state.
- The core testbench's check that a lowered limit is obeyed at the next
  iteration boundary assumes one layer every four cycles.
- One mutant is waived, a reset value in the statistics unit (row 34). eqy
  cannot prove a changed reset value, so the argument that row 34 cannot be
  seen is written in [doc/mutants.rst](doc/mutants.rst) and no tool checks
  it.
- The eqy proof of the saturation compare (row 25) holds for
  `btn_core_lane` at Z = 4 only.
- With its datapath split into modules that Verilator keeps apart, the core
  simulates about 2 to 2.5 times slower than with one datapath module.
  Unrolling the loops of the lane, column and check-node modules doubles or
  triples their C++, so it is not used. The top-level builds inline
  `btn_core_read` and `btn_cnu_check` (`rtl/lint/btn_toptb_inline.vlt`),
  which compiles faster and runs as fast, and the Z = 16 top-level coverage
  builds leave the four datapath modules without counters
  (`rtl/lint/btn_toptb_cov.vlt`), which halves those runs. Their points are
  counted from the core unit runs.
- The shipped codes at Z = 16 reach only 192 of the 288 lane and column
  choices of the datapath, so `lane_cover` loads 16 codes that reach all of
  them and every rotation step on every lane. Of six faults planted in the
  lane reads it catches five. It misses a wrong rotation on one lane and
  column where no lane code places that step, because the codes reach 2,264
  of the 4,608 combinations of lane, column choice and rotation at Z = 16.
