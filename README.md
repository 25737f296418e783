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
  frame and its code rows into a free core slot.
- Layered offset min-sum cores: four interleaved slots, 8-bit APP kept in the
  shifted domain, compressed 6-bit check messages in two one-port banks,
  order-preserving lane selection for any row of up to 32 blocks,
  full-iteration syndrome with early termination, and a per-stream iteration
  limit input applied at every iteration boundary.
- A 72-entry reorder buffer with in-order delivery per stream, egress TKEEP on
  the last beat and the frame status on TUSER.
- Two code-table banks of eight codes with per-code offset and layer order,
  write checks on block masks held in flops, per-bank reference counts, MCS
  shadow maps and commits that land at each stream's frame boundary.
- An iteration governor per stream that lowers the iteration limit in four
  programmable steps as the stream's buffer occupancy rises, only while
  frames wait for a core slot, with hysteresis and a floor of 2.
- In RX2, weighted round robin between the streams and per-stream reserves
  of buffer slots, core slots and ROB entries, held back only while their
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
make test        # model, core, encoder and statistics unit tests, top-level tests
make elab        # Yosys: no latch, loop, undriven or multiply driven net
make formal      # SymbiYosys proofs (Z = 4, statistics at the product size)
make mutants     # the planted faults of dv/mutants/table.csv marked for CI
make coverage    # line and branch coverage of the RTL and the cover points
make model       # accuracy of the fixed-point model (outside CI)
make toptb-long  # long throughput runs (outside CI)
make toptb-gov   # the governor target at Z = 64 (outside CI)
make synth       # core and top timing at Z = 64 (outside CI, hours)
```

The proofs and what each leaves out are in [doc/formal.rst](doc/formal.rst),
the synthesis runs and the RAM macro mapping in
[doc/synthesis.rst](doc/synthesis.rst), the tests in
[doc/testplan.rst](doc/testplan.rst), and the coverage measure in
[doc/coverage.rst](doc/coverage.rst).

`.ci/run` installs the Python packages into a virtual environment under
`build/` and runs `make ci`. Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys with Yices and the OpenROAD flow are expected on the machine.

## Measured results

Every figure below names the make target that measured it. Targets are the
customer's figures and are not adjusted to results.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Throughput, TRX, rate 9/10, early termination off, 8 iterations, Z = 64 | TREADY high for 2,000 back-to-back frames (184.32 Gb/s) | 2,000 frames with TREADY low for 0 cycles after the first frame, 9,995 cycles from first to last TLAST (5.0 cycles a frame, 184.32 Gb/s at 400 MHz) | `make toptb-long` |
| Latency, same run, last LLR to last information beat | 400 cycles | 157 cycles at most, 155.5 on average | `make toptb-long` |
| Accuracy, fixed-point model against floating layered sum-product at FER 1e-2, 5,000 frames a point | within 0.3 dB | 0.05 dB at rate 3/4, 0.08 dB at rate 9/10 | `make model` |
| Bit-exactness of the RTL against the model | every frame | every frame checked by the core and top-level suites | `make test` |
| Core completion, load end to done | 4 x M x max_iter + 8 cycles | worst 325 of 328 cycles in the core unit suite | `make core-test` |
| Backlog after a 600-cycle egress stall, rate 3/4, TRX, Z = 16 | LLR buffer back to its level before the stall | back after 98 cycles, no TREADY stall afterwards | `make toptb-test` (`dispatch_stall`) |
| ROB occupancy peak, rate 3/4 with frames at cap 8 | within 72 entries | 72 | `make toptb-test` (`rob_peak`) |
| Core timing, whole core at Z = 16, ASAP7 slow corner, synthesis only, RAMs as flops, on the core before its processes were split for the synthesis front end (same logic) | 2.5 ns | no negative slack, worst stage P0 with 835 ps | `make synth-core SYN_Z=16` |
| Core modules at Z = 64 on their own (CNU, lane map) | 2.5 ns | 980 ps (CNU), 648 ps (lane map with a 500 ps input budget) | `make synth-core SYN_Z=64 SYN_TOP=btn_cnu` (or `btn_core_map`) |
| Core and tops at Z = 64, ASAP7 slow corner, before placement: `btn_core` linked from its modules, `btn_trx` and `btn_rx2` with eight core models and the RAM macros | 2.5 ns | not reached, `btn_core_app` does not get through ABC (see known issues) | `make synth` |
| Core at Z = 4 linked in OpenSTA from its four module netlists and its own logic | 2.5 ns | 798.2 ps, 192,514 cells, area 25,760.1 um2 | `make synth-core SYN_Z=4` |
| Governor target: TRX, Z = 64, rate 3/4, early termination on, 3.95 dB (model mean 3.49 iterations), 2,000 back-to-back frames | TREADY high after the first frame, governor cuts in under 1% of frames | TREADY low for 0 cycles, 174 of 2,000 frames cut (8.7%), latency at most 337 cycles. Missed, see known issues | `make toptb-gov` |
| Encoder throughput, rate 9/10, no shortening, source at three beats every five cycles | one coded beat every cycle, TREADY high for 2,000 frames | 5.00 cycles a frame over 2,000 frames at Z = 16 and 400 at Z = 64, TREADY low for 0 cycles | `make enc-test` |
| Decoder and encoder at full load together, TRX rate 3/4, one bank, 300 frames each way | no stall on either side | LLR TREADY and encoder TREADY low for 0 cycles, no idle cycle on the coded output | `make enc-test` (duplex) |
| Statistics update rate: every input port ending a frame in about four cycles of five with stalls and aborts, a one-beat egress frame every cycle, an encoder frame every three cycles, snapshots | no lost update | 4,576 counter reads a seed (832 under the worst load) equal to an independent Python model, up to 4 counter words written in one cycle, 3,084 updates of the same word in consecutive cycles (TRX seed 1), 3 seeds per build | `make stat-test` |
| Formal proofs at Z = 4: ROB order and release, dispatcher order and bank use, code-table bank safety and commit landing, core completion bound, LLR buffer order and slot ownership (4 slots), no lost statistics update (4 entries), register block error counters and STAT read wait states (with the statistics unit at the product size); at the product size: statistics event capture, snapshot interval and windowed mean | proved, every run decided | 15 of 15 proved (k-induction or PDR), 410 s of proof time in all within the CI run | `make formal` |
| Code coverage of the RTL, Verilator line and branch points after the exclusions of `dv/coverage/exclusions.txt`, Z = 16 top-level and unit runs | 90% of lines and of branches, every cover point of the test plan | 538 of 538 line points, 768 of 768 branch points (100%), 26 of 26 cover points hit | `make coverage` |
| Mutants in CI, 36 planted one-line faults: the 30 first drawn (two of them replaced after their lines were removed), 3 for the encoder and 3 for the statistics | every fault caught, proved equivalent or waived with a reason | 33 caught, row 25 proved equivalent by eqy (Z = 4, two slots, submodules as black boxes, sby on the 8 of 105 partitions that differ, 42 s), row 34 proved equivalent from reset by a SymbiYosys miter and counted as a waiver, row 19 waived (not visible at the ports). 36 rows in 453 s within the CI run | `make mutants` |
| Frame-path units at Z = 64 (dispatcher, ROB, code table, registers), RAMs as timed black boxes, on an earlier revision without the governor, dispatch policy and new registers | 2.5 ns | no negative slack, worst 645 ps (an input-to-output path of the dispatcher) | `make synth-units` |
| Units at Z = 64 on their own, RAMs on macros, ASAP7 slow corner, before placement: statistics, register block, encoder, governor, ingress, LLR buffer | 2.5 ns | worst slack 961.7 ps (statistics), 675.2 ps (registers), 396.7 ps (encoder), 1,138.5 ps (governor), 460.8 ps (ingress, TRX, 149,933 cells after one word register was removed; 158,445 before), 116.0 ps (LLR buffer, RX2, after the write addresses were formed ahead of the port grant; -94.0 ps before) | `make synth-units` |
| Dispatcher, ROB and code table at Z = 64 on their own, RX2, RAMs on macros, ASAP7 slow corner, before placement | 2.5 ns | worst slack 819.2 ps (dispatcher, an input-to-output path), 835.6 ps (ROB, 48 macros, from `i_rst_n` to `o_out_tvalid`), 825.1 ps (code table, 12 macros) | `make synth-units` |

## Known issues

Features not built yet:

- Layout (`make pnr`).
- The formal proofs cover the ROB, dispatcher, code table, core, LLR buffer,
  statistics unit and register block on their own, not the ingress, the
  governor or the encoder. The register block proof leaves the code-table
  acknowledge free, so the wait states of a code-table access are not
  proven.
- A STAT_SNAP write and an ING_ABORT write cannot share an APB access cycle
  or follow one cycle apart, so `stat_snap_edge` places the snapshot two
  cycles before and after an abort. Its aborted encoder frames carry no stall
  cycles, because in our runs the encoder input stalled only on a last beat.
- `stat_reset_traffic`, `stat_snap_edge`, `stat_reset` and `hdr_wait` run
  in CI at Z = 16 only. They passed at Z = 64 on both builds outside CI (see
  [doc/testplan.rst](doc/testplan.rst)).

Targets missed or not measured:

- Governor target: 8.7% of frames cut at the 3.5-iteration point against
  under 1% (`make toptb-gov`). The slot overhead of dispatch, load, unload
  arbitration and unload puts full-load capacity near 3.4 to 3.5 mean
  iterations, so threshold tuning alone cannot reach the target.
- No core or top timing report exists at Z = 64. `make synth` now
  synthesizes the core's heavy modules apart and links their netlists in
  OpenSTA (run end to end at Z = 4), but the APP register module
  `btn_core_app` does not get through ABC on this machine. The speed script
  ran 38 minutes without finishing, and the area script was killed at 4.7 GB
  after 31 minutes and stopped at 11.8 GB in a second run. The tops wait for
  the core's port model. See [doc/synthesis.rst](doc/synthesis.rst).
- The top with black-box cores at Z = 64 was timed (940 ps of slack) on an
  earlier revision only. The unit figures are before placement, where the
  nets that drive 40 RAM tiles carry no buffering yet.
- CI takes longer than the ten minutes aimed at for lint, test and elab,
  mostly to build the Z = 64 simulators. The whole of `.ci/run`, coverage
  included, took 18 min 38 s and about 138 CPU minutes on a clean clone on
  this 8-core machine (27 min 32 s and about 215 CPU minutes before the
  simulators' hot code was compiled at `-O1` instead of Verilator's `-Os`).
  The CI machine has run the same stages more slowly.
- Coverage counts procedural blocks only, so logic in `assign` statements is
  outside the figure (see [doc/coverage.rst](doc/coverage.rst)).

No top-level test is a known failure at present (`make toptb-known-fail`
runs the empty lists).

Weaknesses found by review:

- With the reset thresholds only one RX2 stream can reach a governor step
  when both are overloaded, because the two share 16 buffer slots.
- A port whose source pauses in the middle of a frame keeps its stream's
  buffer reserve from the other stream until the frame ends.
- The ROB starts one unload per core start-to-beat latency plus one (four
  cycles), which leaves 25% headroom over the arrival rate.
- Assertions that use `$isunknown` never fire in Verilator, which is
  two-state.
- The core testbench's check that a lowered limit is obeyed at the next
  iteration boundary assumes the plan's one layer every four cycles.
- At Z = 4 some information lengths are not whole bytes, so TKEEP rounds the
  last partial byte up.
- The mutant of the core's phase counter direction is waived. The
  statistics mutant that changes a reset value (row 34) is proved equivalent
  by a miter of our own on SymbiYosys, not by eqy or mcy, so it is counted as
  the second waiver. The saturation compare of row 25 is proved by eqy at
  Z = 4 with two slots only. eqy's sby strategy proves the partitions whose
  gold and gate netlists differ, and the others pass on our own comparison
  of the two netlists (see [doc/mutants.rst](doc/mutants.rst)).
- The reset miter of `dv/mutants/miter.py` stops with a multiple-driver error
  on `btn_csr`, where some registers take the name of an output port, so a
  reset-value mutant there could not be proved with it.
