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
make ci          # lint, test, elab and mutants: the CI command
make lint        # Verilator -Wall and slang on both builds at Z = 64 and 16
make test        # model self-tests, core unit tests, top-level tests
make elab        # Yosys: no latch, loop, undriven or multiply driven net
make model       # accuracy of the fixed-point model (outside CI)
make mutants     # the 30 planted faults of dv/mutants/table.csv
make synth       # core and top timing at Z = 64 (outside CI, hours)
make formal      # SymbiYosys proofs at Z = 4 (outside CI)
```

`make formal` stays outside `make ci` until every unit runs at the top
level. The proofs and what each leaves out are in
[doc/formal.rst](doc/formal.rst).

`.ci/run` installs the Python packages into a virtual environment under
`build/` and runs `make ci`. Verilator 5.052, slang, Yosys with `read_slang`
and the OpenROAD flow are expected on the machine.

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
| Core timing, whole core at Z = 16, ASAP7 slow corner, synthesis only | 2.5 ns | no negative slack, worst stage P0 with 835 ps | `make synth-core SYN_Z=16` |
| Core modules at Z = 64 on their own (CNU, lane map) | 2.5 ns | 980 ps (CNU), 648 ps (lane map with a 500 ps input budget) | `make synth-core SYN_Z=64 SYN_TOP=btn_cnu` (or `btn_core_map`) |
| Mutants, 30 planted one-line faults across the units | every fault caught or waived with a reason | 28 caught, 2 survivors waived (one equivalent, one not visible at the ports) | `make mutants` |
| Frame-path units at Z = 64 (dispatcher, ROB, code table, registers), RAMs as timed black boxes | 2.5 ns | no negative slack, worst 645 ps (an input-to-output path of the dispatcher), measured before the last small fixes to these units | `make synth-units` |

## Known issues

Features not built yet:

- The encoder (`btn_enc`). In `btn_trx` the encoder input holds TREADY low
  and the encoder output holds TVALID low. The plan's check of code-table
  read bandwidth with the encoder running has not been run.
- The iteration governor (`btn_gov`). Every core sees a limit of 8, so the
  governor-cut flag is never set, and the rate 3/4 target with governor cuts
  under 1% of frames is not measured.
- Statistics (`btn_stat`) with the counter snapshot and the windowed mean
  iteration count, and their registers.
- RX2 weighted round robin with per-stream reserves of buffer slots, core
  slots and ROB entries. Dispatch alternates between the streams, and one
  stream can take all 16 buffer slots.
- Coverage and layout (`make coverage`, `make pnr`). The formal proofs
  cover the ROB, dispatcher, code table and core on their own, not the
  ingress or the LLR buffer.

Measurements not made or missed:

- The whole core has not been synthesized at Z = 64, only its CNU, lane map
  and unload block on their own. Nothing has been placed except the
  dispatcher and register block alone.
- The top with black-box cores at Z = 64 was timed (940 ps of slack, worst
  path TUSER to TREADY) on an earlier revision of the frame path. The
  current `syn/top` script has not run to completion.
- The reconfiguration target (commits every third frame on both streams
  while every core is parked and unparked under full load) has not been run
  as one test. Commits every third frame and parking under load are tested
  separately.
- CI takes longer than the ten minutes aimed at, mostly to build the Z = 64
  simulators.

Failing tests kept in the suite (`make toptb-known-fail`):

- `reset_first_setup`: an APB transfer whose setup phase falls in the last
  reset cycle takes one wait state in its access phase. The specification
  does not yet say whether that transfer must complete with none.
- `egress_alt_stagger` (RX2, Z = 16): after a long egress stall, two frames of
  the stream that was ready first leave in a row before the streams
  alternate. The ROB picks the next frame up to two beats before the egress
  shows it, so the choice can be made before the other stream is ready.

Weaknesses found by review:

- TREADY of an LLR port depends combinationally on TUSER through the header
  lookup. It meets timing before placement but takes budget from the source.
- The dispatcher's ROB allocation is combinational from the park bits and the
  ROB's ready, with 51 ps of slack after placing the dispatcher alone with
  30% I/O budgets.
- The ROB starts one unload per core start-to-beat latency plus one (four
  cycles), which leaves 25% headroom over the arrival rate. A register stage
  on the unload bus would remove it, so the unload bus is not registered.
- The RAM wrappers have no macro mapping, so synthesis treats the RAMs as
  black boxes or flops.
- `btn_rob` lints clean only for depths of 65 to 128 entries.
- Assertions that use `$isunknown` never fire in Verilator, which is
  two-state.
- The core testbench's check that a lowered limit is obeyed at the next
  iteration boundary assumes the plan's one layer every four cycles.
- At Z = 4 some information lengths are not whole bytes, so TKEEP rounds the
  last partial byte up.
- The mutant of the core's phase counter direction is waived, and so is an
  equivalent saturation compare for which the equivalence proof did not
  finish.
