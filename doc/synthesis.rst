Synthesis and timing
====================

The block is too large for one flat synthesis run on a 24 GB machine, so we
time it in pieces at the slow corner of ASAP7 (RVT, SS) with the 2.5 ns
clock. All figures come from the Yosys netlist before placement, so wires and
fanout buffering are not included.

``btn_core`` at Z = 64 is synthesized hierarchically. Each of its heavy
modules, as listed in ``syn/core/modules``, is synthesized on its own, and
the core's own logic is synthesized with those modules as black boxes.
OpenSTA then reads all the netlists, links them into one hierarchical design
and times the whole core, so every path that crosses a module boundary is
timed through the real cells and loads on both sides. No input or output
budget is set on a module. From the linked core OpenSTA writes a Liberty
model of the core's ports (``write_timing_model``). Each top at Z = 64 is
synthesized with the eight cores as black boxes, every other unit on the RAM
macros, and OpenSTA links the cores to that model.

We link the netlists rather than a Liberty model of each module. A module
model fixes the slew and load at its pins and cannot hold ``btn_core_map``,
which is combinational from its inputs to its outputs, as well as the netlist
does. OpenSTA took 0.8 GB for the linked core at Z = 4 (192,514 cells), and
the module models are the fallback if the linked core at Z = 64 does not fit
in memory. To re-time a changed core, edit ``syn/core/modules`` if its modules
changed and run ``make synth`` again. A module netlist that is newer than
every source is reused.

The technology mapping uses the flow's area script (``ABC_AREA = 1``) for the
core and the tops. The speed script maps the design five times over, and on
the APP registers at Z = 64 it was stopped after 38 minutes in ABC without
finishing. The units keep the speed script.

Runs
----

.. list-table::
   :header-rows: 1

   * - Make target
     - What is synthesized
   * - ``make synth``
     - The modules of ``btn_core`` one by one, the core's own logic, the
       linked core at Z = 64 with four slots, then ``btn_trx`` and
       ``btn_rx2`` at Z = 64 with eight cores as port models
       (``SYN_BUILDS`` picks the builds)
   * - ``make synth-core SYN_Z=16``
     - ``btn_core`` linked from its modules, or one of its modules
       (``SYN_TOP``) on its own
   * - ``make synth-units``
     - ``btn_disp``, ``btn_rob``, ``btn_ctab``, ``btn_csr``, ``btn_stat``,
       ``btn_enc``, ``btn_gov``, ``btn_ing`` and ``btn_lbuf`` at Z = 64

Each run writes ``timing.rpt`` and ``summary.txt`` in its build folder. The
summary holds the worst slack per clock, the cell and macro counts, and the
run time and peak memory of the synthesis (from ``/usr/bin/time -v``). The
core and top summaries add the area, macros included, and the run time and
peak memory of the timing run. ``make synth`` prints every
summary at the end. A module run is also timed alone, with the core's
constraints on its pins, but only the linked core decides. The core report
lists the worst path of each pipeline stage and the worst path into and out
of each module. Inputs and outputs of the core and the tops carry 20% of the
period as external delay (30% for the units).

Timing exceptions
-----------------

There is one. The core's reset input has no input delay, because its fanout
is only buffered at placement. Its paths are timed once the design is placed.

RAM macros
----------

The flow refuses an inferred array over 4,096 bits, so the wrappers tile
every larger array from the platform's macros. Smaller arrays stay in flops.
Rows of tiles split the depth and columns split the width. The one-port
wrapper uses ``fakeram7_64x256`` (no write mask). The 1R1W wrapper picks
``fakeregfile_64x64`` or ``fakeregfile_128x64``, whichever needs fewer
tiles, and the smaller macro on a tie. Its write mask is tied high.

.. list-table::
   :header-rows: 1

   * - Array
     - Words x bits at Z = 64
     - Macro
     - Tiles
   * - Check-message bank (two per core)
     - 20 x 3,008
     - ``fakeram7_64x256``
     - 12
   * - LLR buffer, even words
     - 48 x 2,560
     - ``fakeregfile_64x64``
     - 40
   * - LLR buffer, odd words
     - 32 x 2,560
     - ``fakeregfile_64x64``
     - 40
   * - ROB result (one per beat, three)
     - 72 x 1,024
     - ``fakeregfile_128x64``
     - 16
   * - Code table, decoder copy (one per bank)
     - 24 x 960
     - ``fakeram7_64x256``
     - 4
   * - Code table, encoder copy (one per bank)
     - 40 x 480
     - ``fakeram7_64x256``
     - 2
   * - Statistics frame counters (four banks)
     - 16 x 384
     - ``fakeregfile_64x64``
     - 6
   * - Encoder word buffer (TRX only)
     - 32 x 512
     - ``fakeregfile_64x64``
     - 8

At Z = 64 this gives 24 macros per core, and 164 in the rest of the block in
RX2 and 172 in TRX.
At Z = 4 the check-message banks (20 x 188) stay in flops.

The wrappers keep their contract with the macros in place. A read returns
the word one cycle later and holds it until the next read. In the 1R1W
wrapper a read of the address written in the same cycle returns the old
word. The row of the last read is registered, so a tiled output holds across
writes and idle cycles too. Both wrappers hold their enables low while
``i_rst_n`` is low, because the users' request state is not yet defined in
the first reset cycle.

The simulation models are in ``rtl/macros``. They are written from the pin
names of the Liberty views and model a plain registered read. We keep them
apart from the design files because they stand in for platform cells: the
flow reads the Liberty view of each macro and treats the model as a black
box. The Liberty views do not say what ``rd_out`` of a ``fakeram7`` macro
shows after a write, and our model holds it. No user reads it in that cycle.
The macro LEF and Liberty files are named in ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS`` of each ``syn/*/config.mk``.

Synthesis run time
------------------

The first attempt of the unchanged core at Z = 64 spent over 12 minutes in
the first constant-folding pass of the Yosys front end and was stopped. Three
coding patterns scaled badly with Z:

- The unload read indexed the APP registers by slot inside the loop over
  bits, which gave one multiplexer over the whole APP array for every bit.
  The slot is now picked once.
- The CNU merge used if-else inside one process over every check. The
  front end took 570 s on the CNU alone at Z = 64 on a loaded machine. With
  the selects written as conditional operators it takes 3.5 s.
- The APP register update was one process over every slot and column. It is
  now one process per slot and column.

With these changes the flow's read of the core at Z = 64 (its
canonicalize step) takes 1 min 7 s and 0.7 GB, against 37 minutes for the
same step before the CNU change. Splitting the P1 and P4 loops of ``btn_core`` into one process per
lane was tried too, but it doubled Verilator's memory for the core, so they
stay single processes.

Results
-------

.. list-table::
   :header-rows: 1

   * - Design
     - Worst slack
     - Cells
     - Macros
     - Area
     - Synthesis time
     - Peak memory
     - Make target
   * - ``btn_core`` at Z = 64
     - not reached
     -
     -
     -
     - ``btn_core_app`` stopped in ABC (see below)
     - 11.8 GB in ABC when stopped
     - ``make synth``
   * - ``btn_trx``, ``btn_rx2`` at Z = 64
     - not reached, needs the core model
     -
     -
     -
     -
     -
     - ``make synth``
   * - ``btn_core`` at Z = 4, linked from its modules
     - 798.2 ps
     - 192,514
     - 0
     - 25,760.1 um\ :sup:`2`
     - 9 min 6 s (own logic)
     - 1.7 GB
     - ``make synth-core SYN_Z=4``
   * - ``btn_trx`` at Z = 4 with two core models
     - 981.9 ps
     - 217,751
     - 45
     - 104,350.1 um\ :sup:`2` with the cores
     - 31 min 34 s
     - 2.4 GB
     - ``sh syn/top/run.sh trx 4 2 FOLDER CORE_FOLDER``

No core or top report exists at Z = 64 yet. Two earlier runs of the flat
core ran out of memory or time in technology mapping (10.8 GB when stopped).
In the hierarchical flow the first module of the core,
``btn_core_app``, holds the APP registers of four slots (81,920 flops at
Z = 64) and the lane read and write-back multiplexers over them, and its
technology mapping does not fit the machine:

- With the speed script, ABC ran for 38 minutes without finishing and was
  stopped.
- With the area script, ABC was ended by signal 9 after 31 min 37 s of
  synthesis, with 4.7 GB peak. Other jobs held most of the memory at the
  time, so we take it to be the out-of-memory killer.
- A second run with the area script reached 11.8 GB in ABC after 10 minutes
  and was stopped.

The front end and the coarse passes of the same run finish in about 20
minutes with 2.2 GB. At Z = 16 the same module, with the area script, gives
284,828 cells in 6 min 30 s with 2.7 GB peak (1,010.6 ps alone), so a fourfold
Z puts ABC near 11 GB, as seen. The other three modules and the core's own logic wait
behind it in ``make synth`` and have not been run at Z = 64. The next step is to split the APP array into
submodules (per slot, or per group of lanes), which the flow then maps
apart, or to map this module with a lighter ABC script than the flow's.
Both lie with the core rework.

The Z = 4 row shows the linked flow end to end. The four module runs took
5 min 49 s (``btn_core_app``, 63,264 cells), 1 min 26 s (``btn_cnu``, 10,705),
1 min 38 s (``btn_core_map``, 3,555) and 36 s (``btn_core_unload``, 1,480),
each under 0.3 GB. The linked timing took 3 min 1 s and 0.8 GB. The worst
path is in stage P0, from the phase register through ``btn_core_map`` into
``p1_lanes_r``. These runs used the speed script for the modules and the
area script for the core's own logic. The top row checks the top flow on the
model of that core. Its worst path runs from ``i_enc_tuser`` into the input
queue of the encoder, and the timing run took 1 min 29 s and 0.9 GB. Both
rows were run on a machine loaded with other jobs.

The dispatcher and the ROB were run again on their own after the load and
result stages were added (below).

Governor, ingress and LLR buffer
--------------------------------

``btn_gov``, ``btn_ing`` and ``btn_lbuf`` are run with the unit flow at
Z = 64 and the same constraints as the other units. The ingress run contains
``btn_ing_align``, ``btn_ing_shift`` and ``btn_mcs_lookup``, and the buffer
run contains ``btn_lbuf_fifo`` and the 1R1W wrapper on its macros.
``make synth-units`` builds them as RX2, and
``make synth-units SYN_UNITS="btn_gov btn_ing btn_lbuf"`` runs only these
three. The table comes from these commands, run one after another with
``FLOW_HOME`` set as in the top Makefile:

.. code-block:: sh

   sh syn/units/run.sh btn_gov 64 1 FOLDER
   sh syn/units/run.sh btn_lbuf 64 1 FOLDER
   sh syn/units/run.sh btn_ing 64 1 FOLDER
   sh syn/units/run.sh btn_lbuf 64 0 FOLDER
   sh syn/units/run.sh btn_ing 64 0 FOLDER

None of the three has a ``BUILD`` parameter. ``syn/units/config.mk`` turns
the build argument into the parameters that ``btn_top`` gives them. In RX2
an ingress port carries 4 x Z lanes and the LLR buffer has two write ports.
In TRX it is 8 x Z lanes and one port. The governor has no parameters, so it
is run once.

Each bank of the LLR buffer maps to 40 ``fakeregfile_64x64`` tiles, which
gives 80 macros. The area includes them at 229.3 um2 each. The ingress and
the governor have no RAM.

.. list-table::
   :header-rows: 1

   * - Design
     - Build
     - Worst slack
     - TNS
     - Cells
     - Area (um2)
     - Macros
     - Synthesis time
     - Peak memory
   * - ``btn_gov``
     - both
     - 1,138.5 ps
     - 0
     - 466
     - 53.3
     - 0
     - 10 s
     - 0.2 GB
   * - ``btn_ing``
     - RX2
     - 477.0 ps
     - 0
     - 146,343
     - 19,545.0
     - 0
     - 14 min 36 s
     - 0.5 GB
   * - ``btn_ing``
     - TRX
     - 460.8 ps
     - 0
     - 149,933
     - 20,936.2
     - 0
     - 16 min 22 s
     - 0.6 GB
   * - ``btn_lbuf``
     - RX2
     - 116.0 ps
     - 0
     - 12,667
     - 19,729.7
     - 80
     - 31 s
     - 0.2 GB
   * - ``btn_lbuf``
     - TRX
     - 151.2 ps
     - 0
     - 6,252
     - 19,174.2
     - 80
     - 20 s
     - 0.2 GB

The worst paths of the governor and the ingress start at inputs with 750 ps
of external delay:

- In ``btn_gov`` it runs from ``i_occupancy`` through the step compares into
  ``limit_r``. The worst register path, from ``entered_r`` to ``limit_r``,
  has 1,911.4 ps.
- In ``btn_ing`` it runs from ``i_llr_tuser`` through the MCS map and the
  code check of ``btn_mcs_lookup`` to the output ``o_ref_inc``, in both
  builds. The worst register path ends in ``fifo_err_r`` with 1,725.6 ps in
  RX2 and 1,722.4 ps in TRX, from ``state_r``.

The first run of ``btn_lbuf`` missed the clock in RX2 by 94.0 ps (TNS
-11,609 ps, area 19,714.0 um2, 99.7 ps in TRX). All 200 failing endpoints
were write-address pins of the even bank. The path started at
``i_wr_valid[0]``, passed the round-robin grant and the port select of slot
and word, and ended in the adder for slot x 3 + word / 2, which drives the
40 tiles. Two nets on it had no buffering, the selected word bit (43 loads,
673 ps) and each even address bit (40 tiles, 671 ps).

We now form the even and odd write addresses of each port ahead of the
grant, so the grant only selects one of them. Behaviour is unchanged. The
rows above are from the runs after that change, which meet the clock with
116.0 ps in RX2 and 151.2 ps in TRX. In RX2 the worst path still starts at a
port's write valid, but it now passes only the grant and a buffer chain
before bit 0 of the odd write address, a single AO21 cell that drives the 40
tiles (1,309 ps). A first run of the same change, before the address
arithmetic was moved into a shared function, gave 150.8 ps, so the figure
moves by tens of picoseconds with the mapping of these nets. In TRX the
worst path runs from ``i_rst_n``, which the wrapper uses to gate the read
enable of the odd bank, through two AND gates that each drive about 40
tiles. The 40-tile nets are only buffered at placement, which has not been
run for these units.

Dispatcher and ROB
------------------

``btn_disp`` and ``btn_rob`` were run with the unit flow at Z = 64 after the
load and result stages were added, one after the other, with ``FLOW_HOME``
set as in the top Makefile:

.. code-block:: sh

   sh syn/units/run.sh btn_disp 64 1 FOLDER
   sh syn/units/run.sh btn_rob 64 0 FOLDER

The ROB maps each of its three result RAMs to 16 ``fakeregfile_128x64``
tiles, and the area includes them.

.. list-table::
   :header-rows: 1

   * - Design
     - Build
     - Worst slack
     - TNS
     - Cells
     - Area (um2)
     - Macros
     - Synthesis time
     - Peak memory
   * - ``btn_disp``
     - RX2
     - 814.7 ps
     - 0
     - 27,130
     - 4,311.1
     - 0
     - 1 min 22 s
     - 0.2 GB
   * - ``btn_rob``
     - TRX
     - 834.8 ps
     - 0
     - 61,353
     - 21,114.8
     - 48
     - 4 min 57 s
     - 0.3 GB

The worst paths of both start at inputs with 750 ps of external delay and
end at outputs: the FIFO head valid to ``o_head_pop`` in ``btn_disp``, and
the reset to ``o_out_tvalid`` in ``btn_rob``. In ``btn_disp`` the worst
register path is the core choice tree, from the key registers to the
candidate, which arrives at 998.5 ps. The free-unit sum arrives at 997.8 ps.
In ``btn_rob`` the worst register path, from the read flag of the egress
buffer to the result RAMs, arrives at 895.9 ps.

Code table
----------

``btn_ctab`` was run with the unit flow at Z = 64, RX2, with its RAMs on
their macros::

   sh syn/units/run.sh btn_ctab 64 1 FOLDER

It meets the clock with 825.1 ps of slack (1,516.6 ps on the worst register
path), in 102,465 cells, 12 macros and 30,543.1 um\ :sup:`2`. Synthesis took
19 min 5 s with 0.4 GB on a machine loaded with other jobs. The worst path
runs from ``i_in_frame`` to ``o_commit_landed``, and the worst register path
from ``open_r`` to the encoder copy's macros. A read of the decoder copy
reaches ``o_row_rd_rows`` with 1,475.4 ps.

Ingress cells
-------------

The ingress of one port was 158,445 cells in TRX and 150,608 in RX2 at
Z = 64 before the change below. In the TRX run 27,888 of the cells are flops,
which give 10,240 um\ :sup:`2` of its 22,218 um\ :sup:`2`. ASAP7 has no
flop with an enable and the flow excludes the clock-gating cells, so each
flop that holds its value also gets a hold multiplexer, mapped as an AND2
and an AO21 (23,339 and 30,251 cells). Buffers add 14,494. The rest is the
datapath: lane masking and saturation, the funnel shifter, the merge of
information and parity LLRs, and the header lookup.

Most flops are word registers of 8 x Z LLRs (2,560 bits at Z = 64), one per
pipeline stage, because every stage must hold its word while the next one
stalls:

.. list-table::
   :header-rows: 1

   * - Register
     - Bits at Z = 64 (TRX)
     - Job
   * - Beat FIFO in ``btn_ing``, two entries
     - 2 x 2,880
     - Beats taken on a registered TREADY
   * - ``in_data_r``, ``in_keep_r``
     - 2,880
     - Input stage of the word builder
   * - ``eng_tail_r``
     - 640
     - The 2 x Z LLRs that puncturing moves into the next word
   * - ``c_current_r``
     - 2,560
     - Chunk stage
   * - ``kept_r`` in ``btn_ing_shift``
     - 2,840
     - Coarse-shifted window between the two halves of the shifter
   * - ``s_info_r``
     - 2,560
     - Information LLRs of the shift stage
   * - ``delay1_r``, ``delay2_r``
     - 2 x 2,560
     - Shifted words of the last two steps, for whole words of shortening
   * - ``out_data_r``
     - 2,560
     - Word written to the LLR buffer

In RX2 the beat registers (the FIFO and the input stage) are half as wide,
and a half-beat register pairs two beats into one chunk.

The chunk stage kept the previous chunk in a register of its own
(``c_previous_r``) as the low half of the shifter's window. Every chunk
passes the shift stage exactly once and in order, so at each load of the
shifter ``s_info_r`` already holds that previous chunk. The shifter now takes
it from ``s_info_r`` and ``c_previous_r`` is gone. The words, their order and
every cycle at the ports are unchanged. This saves one word register with its
hold multiplexers. In TRX the ingress is now 149,933 cells (8,512 fewer),
25,368 flops and 20,936 um\ :sup:`2` (5.8% less). In RX2 it is 146,343 cells
(4,265 fewer), 22,330 flops and 19,545 um\ :sup:`2` (4.8% less). The unit
table above gives these runs. Their run times of 15 and 16 minutes are
those of a machine loaded with other jobs.

We found no other register that copies another word. Removing one more
would take a pipeline stage out and change the cycle timing at the ports,
which we keep fixed.

Statistics unit and register block
-----------------------------------

``btn_stat`` and ``btn_csr`` are run with the unit flow at Z = 64, on their
own, with the same constraints as the other units. ``make synth-units``
builds them as RX2, and ``make synth-units SYN_UNITS="btn_stat btn_csr"``
runs only these two. The TRX build of ``btn_stat`` differs, because stream 1
counts encoded frames and has no window, so we also run
``sh syn/units/run.sh btn_stat 64 0 FOLDER``. In ``btn_csr`` the build only
changes the ID value.

Each bank of the frame counters (16 entries of twelve 32-bit counters) maps
to six ``fakeregfile_64x64`` tiles, which gives 24 macros in ``btn_stat``.
The backpressure counters (16 x 32 bits per bank) and the stale flags stay
in flops. ``btn_csr`` has no RAM.

.. list-table::
   :header-rows: 1

   * - Design
     - Build
     - Worst slack
     - TNS
     - Cells
     - Macros
     - Synthesis time
   * - ``btn_stat``
     - RX2
     - 961.7 ps
     - 0
     - 26,942
     - 24
     - 1 min 13 s
   * - ``btn_stat``
     - TRX
     - 961.7 ps
     - 0
     - 25,559
     - 24
     - 1 min 9 s
   * - ``btn_csr``
     - RX2
     - 675.2 ps
     - 0
     - 8,627
     - 0
     - 31 s
   * - ``btn_csr``
     - TRX
     - 676.9 ps
     - 0
     - 8,530
     - 0
     - 31 s

Peak memory was 0.2 GB in every run. The worst paths start at inputs that
carry 750 ps of external delay:

- In ``btn_stat`` it is the stall-cycle count of a port, from TREADY through
  the 32-bit increment into ``stall_count_r``.
- In ``btn_csr`` it runs from ``i_win_mean`` to ``o_prdata``. This is the
  read of a transfer taken in reset, which is answered from the registers in
  its response cycle, so the read multiplexer sits between the pins. The
  ING_ABORT look-ahead to ``o_abort_next`` follows at 685.6 ps.

Inside ``btn_stat`` the worst register path is the update stage of the
frame counters. It compares the addresses of the stages for forwarding,
selects the old word and adds the increment (1,164.7 ps of slack in RX2 and
1,321.8 ps in TRX). From a macro output the same stage has 1,491.4 ps. In
``btn_csr`` the read multiplexer of the setup cycle, from ``i_paddr`` to
``prdata_r``, has 1,234.5 ps, and the worst register path is the 32-bit
LEN_ERR counter with 1,889.5 ps. No pipelining was needed, so every latency
of the statistics and the registers is unchanged. These are netlist figures
before placement, without wires or fanout buffering.

Encoder
-------

``btn_enc`` exists only in the TRX build. We run it at Z = 64 with eight
codes, together with ``btn_enc_in``, ``btn_enc_acc``, ``btn_enc_par``,
``btn_enc_out`` and ``btn_mcs_lookup``, with the same constraints as the
other units. The figures below come from this command::

   sh syn/units/run.sh btn_enc 64 0 FOLDER

``make synth-units`` includes the encoder, and
``make synth-units SYN_UNITS=btn_enc`` runs it alone. The encoder has no
build parameter, so the build argument has no effect on it.

The information words between the row sums and the output (32 x 512 bits)
are held in ``btn_ram_1r1w`` on eight ``fakeregfile_64x64`` tiles. The
parity pipeline of ``btn_enc_par`` (eight stages of 640 bits) is read by the
flow as one array of 5,120 bits, which its default limit of 4,096 bits
refuses. The unit configuration raises ``SYNTH_MEMORY_MAX_BITS`` to 5,120 for
``btn_enc`` only, so these pipeline registers stay in flops.

.. list-table::
   :header-rows: 1

   * - Design
     - Build
     - Worst slack
     - TNS
     - Cells
     - Area
     - Macros
     - Synthesis time
     - Peak memory
   * - ``btn_enc``
     - TRX
     - 396.7 ps
     - 0
     - 168,456
     - 21,316.8 um\ :sup:`2`
     - 8
     - 7 min 20 s
     - 0.6 GB

The area includes the eight macros (1,834.6 um\ :sup:`2`), and 14,478 of the
cells are flops. The worst path runs from ``i_enc_tuser`` through the header
lookup of ``btn_enc_in`` to ``o_ref_inc``, which is combinational from the
start beat, with 750 ps of external delay at each end. ``o_hdr_err`` follows
at 495.9 ps and the tag registers of the input queue at 498.2 ps, from the
same input. The worst register path, from the port state of ``btn_enc_in``
into the tag registers, has 1,499.3 ps of slack. The worst path from a macro
output ends in the output queue of ``btn_enc_out`` with 2,170.5 ps. These are
netlist figures before placement, without wires or fanout buffering.
