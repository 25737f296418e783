Synthesis and timing
====================

The block is too large for one flat synthesis run on a 24 GB machine, so we
map it in pieces and let OpenSTA link the pieces again. All timing is at the
slow corner of ASAP7 (RVT, SS) with the 2.5 ns clock. The figures come from
the Yosys netlists before placement, so wires and fanout buffering are not
included.

Method
------

Each distinct module is mapped once and read once by OpenSTA:

- ``btn_core`` is synthesized with the modules of ``syn/core/modules`` as
  black boxes, which leaves the core's own logic (the pipeline registers,
  the control and the check-message banks).
- ``syn/core/variants.pl`` reads the black-box instances of that netlist
  with their parameters. Instances with equal parameters (for example the
  40 instances of a column module) form one variant, and each variant is
  synthesized on its own with exactly those parameters. Every parameter
  and localparam that Yosys lists is passed back, and slang ignores the
  localparams.
- The instances in the core netlist are renamed to their variant
  (``btn_core_map_95b1d5`` at Z = 64, for example), and so is the module in each
  variant netlist. This also drops the instance parameters, which the STA
  reader refuses (STA-0171).
- OpenSTA reads all netlists, links them with ``link_design
  -no_black_boxes`` and times the whole core, so every path between
  modules is timed through the real cells and loads on both sides. A
  module that does not resolve stops the run. No input or output budget is
  set on a module.
- From the linked core OpenSTA writes a Liberty model of the core's ports
  (``write_timing_model``) for the tops.

Yosys does not see the loads inside a black box, so a net of the core's own
logic that reaches every column module gets no buffer tree in the core run.
The decisions of the slot turnover (``enter``, ``enter_slot`` and
``move_slot``) therefore go into a register at the input of every column and
channel module, and each of these nets drives one flop per module. The
copies carry ``keep``, so that a flat run does not merge them back into one
net. The entry is written into the slot one cycle after the decision, from
the load stage that still holds the frame, and the moved slot is read into
the result stage one cycle after the move, before the first beat of its
unload. Slot states, the slot turn, the completion bound and the unload
timing at the core's ports are unchanged.

The tops are built the same way. ``btn_trx`` and ``btn_rx2`` are
synthesized with ``btn_top`` flattened into them and with ``btn_core`` and
every unit as black boxes, which leaves the glue of ``btn_top`` (the load
bus register and the wiring). The unit instances of that netlist give the
unit runs and their parameters, so a unit is always mapped with the
parameters that the top gives it in that build. A unit whose parameters are
equal in both builds (``btn_gov``, ``btn_ctab``) is run once, and the two
ingress ports of RX2 get one run each because ``PORT_STREAM`` differs.
OpenSTA then links the glue netlist, the unit netlists and the core model.
The area of a top adds the area of the core run once per core, because the
model carries none.

A netlist that is newer than its sources is reused together with the run
time and memory of the run that wrote it, so a changed module or unit only
maps itself again. The list in ``syn/core/modules`` is not a dependency of
the flow, so the core folder must be deleted after it changes. Every run
writes ``synth.time`` and ``sta.time`` from
``/usr/bin/time -v``, and ``timing.rpt`` and ``summary.txt`` in its folder.

All runs use the flow's area script in ABC (``ABC_AREA = 1``), except the
glue of the tops and the units, which keep the speed script. The speed
script maps the design five times over. On the old APP module at Z = 64 it
ran for 38 minutes without finishing, and the area script reached 11.8 GB.
With the core split into small modules each run is far smaller, but the
machine was shared with other long jobs while these runs were made, so we
kept the area script for the core.

Runs
----

.. list-table::
   :header-rows: 1

   * - Make target
     - What is run
   * - ``make synth``
     - ``make synth-units``, then the core at Z = 64 with four slots, linked
       from its modules, then ``btn_trx`` and ``btn_rx2`` at Z = 64 linked
       from their glue, their units and eight core models (``SYN_BUILDS``
       picks the builds). It prints every summary at the end.
   * - ``make synth-units``
     - The glue of each top at Z = 64 and every unit variant that it
       instantiates, RAMs on their macros, each unit timed alone
   * - ``make synth-core SYN_Z=16``
     - ``btn_core`` linked from its modules at another size, or one module
       (``SYN_TOP``) with the default parameters

A unit can also be run alone with the build's default parameters, as in
the unit sections below: ``sh syn/units/run.sh UNIT 64 BUILD FOLDER``, with
``BUILD`` 0 for TRX and 1 for RX2. The summary of each run holds the worst
slack per clock, the cell and macro counts, the area (macros included) and
the run time and peak memory of the synthesis and of the timing run. A
module or unit is also timed alone, with the core's or the units'
constraints on its pins, but only the linked core and the linked tops
decide. The core report lists the worst ten endpoints, the worst path of
each pipeline stage and the worst paths into and out of the check-message
banks. The top report lists the worst paths into and out of the cores and
the macros, and the worst path into the read address of the LLR buffer. Reports of the paths through the pins of each module or unit
instance took minutes each at Z = 64, so they were dropped. Inputs and
outputs of the core and the tops carry 20% of the period as external delay
(30% for a unit alone).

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

The rows come from the commands that ``make synth`` and
``make synth-units`` run (``sh syn/core/run.sh 64 4 FOLDER`` and
``sh syn/top/run.sh BUILD 64 8 FOLDER UNITS [CORE]``), started one by one on
the restructured core, not from one pass of ``make synth``. The machine was shared with other long jobs
(load averages of 20 to 38 on eight cores), so run times are those of a
loaded machine.

.. list-table::
   :header-rows: 1

   * - Design
     - Worst slack
     - Cells
     - Macros
     - Area
     - Synthesis
     - Timing run
     - Make target
   * - ``btn_core`` at Z = 64, four slots
     - 646.6 ps
     - 2,463,527
     - 24
     - 341,055.0 um\ :sup:`2`
     - 1 min 12 s, 0.7 GB (own logic)
     - 5 min 41 s, 8.3 GB
     - ``make synth``
   * - ``btn_trx`` at Z = 64
     - 369.7 ps
     - 568,193 (8 core models)
     - 172, and 24 in each core
     - 2,859,365.3 um\ :sup:`2` with the cores
     - 25 s, 0.2 GB (glue)
     - 59 s, 2.2 GB
     - ``make synth``
   * - ``btn_rx2`` at Z = 64
     - 760.0 ps
     - 553,262 (8 core models)
     - 164, and 24 in each core
     - 2,857,400.3 um\ :sup:`2` with the cores
     - 27 s, 0.2 GB (glue)
     - 1 min 1 s, 2.1 GB
     - ``make synth``

The core is one netlist of its own logic (92,456 cells) and eight module
variants, each mapped once:

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Cells each
     - Area each (um\ :sup:`2`)
     - Slack alone
     - Synthesis
   * - ``btn_core_code``
     - 40
     - 1,645
     - 227.9
     - 1,672.9 ps
     - 9 s
   * - ``btn_core_col``
     - 40
     - 17,733
     - 2,404.0
     - 1,201.7 ps
     - 22 s
   * - ``btn_core_channel``
     - 36
     - 1,692
     - 238.4
     - 1,733.8 ps
     - 8 s
   * - ``btn_core_read``
     - 32
     - 12,895
     - 1,482.3
     - 1,142.2 ps
     - 14 s
   * - ``btn_core_lane``
     - 32
     - 25,903
     - 3,048.6
     - 673.1 ps
     - 38 s
   * - ``btn_cnu_check``
     - 64
     - 3,396
     - 350.4
     - 1,221.9 ps
     - 14 s
   * - ``btn_core_map``
     - 1
     - 5,453
     - 581.3
     - 567.5 ps
     - 22 s
   * - ``btn_core_unload``
     - 1
     - 70,952
     - 8,760.7
     - 975.8 ps
     - 36 s

Each module run took at most 0.6 GB, and its timing run alone at most
0.4 GB. With the area script the whole core maps in about 5 minutes of
synthesis (1 min 12 s of it for the core's own logic), against an APP
module that did not finish in ABC before the restructure. An earlier run of
the same flow on a more loaded machine took 17 minutes.
The timing run of the linked core holds 6.8 GB once the design is linked
and timed, and reached 8.3 GB.

The top is linked from 21,079 cells of glue, the unit netlists and eight
core models. The top rows come from the link runs after the change to the
LLR buffer read below, with the dispatcher and buffer netlists mapped again
and the core model of the core row. Linked with the two earlier core models
(the core runs at -606.5 ps and at 425.8 ps, before the code rows left the
core's own logic), the tops gave the same worst slacks.

Before that change ``btn_trx`` missed the clock by 107.1 ps (568,312
cells) and ``btn_rx2`` met it with 3.1 ps (553,404 cells), both on the
path from the dispatcher's read slot (``o_lbuf_free_slot``, the same
register as ``o_lbuf_rd_slot``) through the address arithmetic of the
buffer to the read address of the even bank. In TRX the dispatcher's output
drove 42 loads from one ``BUFx2`` (674.1 ps), which the dispatcher run
alone does not see, and one ``AOI21x1`` drove the address pin of all 40
tiles (1,537.5 ps). Yosys does not see the loads inside the macros, so
neither net had a buffer tree.

The buffer now registers the even and odd read addresses and read enables
next to its tiles, and the dispatcher gives it each read one cycle ahead
(the next value of its read registers), so every read still happens in
the same cycle as before and the load data, the free and every port cycle
are unchanged. Each read address bit now comes from one ``DFFHQx4`` that
drives the 40 tiles directly and arrives at 424.1 ps (2,025.9 ps of slack
in both tops). The worst path of both tops is now the write address from the
ingress:

- ``btn_trx``, 369.7 ps: ``o_wr_slot[3]`` of the ingress drives 44 loads
  (427.4 ps), and one ``AOI21x1`` drives bit 5 of the even write address
  into the 40 tiles (1,442.7 ps).
- ``btn_rx2``, 760.0 ps: the write valid of port 0 passes the grant and a
  buffer chain, and one ``AO21x1`` drives bit 0 of the odd write address
  into the 40 tiles (1,309.3 ps).

These nets still get their buffer trees only at placement, which has not
been run at Z = 64. The worst hold path, from the ingress word into the
tiles, has 54.9 ps in TRX and 55.4 ps in RX2 with ideal clocks.

The core meets the clock with 646.6 ps, and every report of
``syn/core/report.tcl`` was written. The worst endpoints are the P2
magnitude registers of the lane modules (``o_p2_mag``), behind the reads of
the check-message banks. The stages have P0 879.5 ps, P1 709.3 ps, P2
941.3 ps, P3 2,100.0 ps, P4 1,343.5 ps (lane write-back into ``app_r``), P4
control 994.3 ps (lane flips into ``state_r``) and the unload 975.8 ps. The
paths into the check-message banks have 1,109.8 ps.

The code rows of every slot (mask bit and shift of each block column) left
the core's own logic for the 40 ``btn_core_code`` modules, which took the
own logic from 138,782 to 92,456 cells at Z = 64. The first version read
its row with the core's current P0 slot and row, so ``phase_r`` drove 289
loads from one ``BUFx2`` (714.8 ps) and the row select of every code module
followed, and P0 missed by 201.1 ps. Each code module now registers the slot
and row of the next cycle's P0 itself (the core forms them from
``row_nxt``), as the column modules do with the entry and move decisions.
Before that, with the code rows still in the core, the worst path was the
same P0 select at 425.8 ps.

Before the decision copies, the core missed the clock by 606.5 ps in two
paths of the same kind. From ``u_turn.count_r[1]`` the net
``enter_slot[1]`` was driven by one ``BUFx2`` into 313 loads in the 40
column modules (1,319.8 ps) on its way to ``app_r``, and ``move_slot[0]``
drove 466 loads from one ``INVx1`` (1,558.2 ps) on its way to ``state_r``
(-92.1 ps). Yosys did not see these loads inside the black boxes, so the
nets got no buffer tree. With the copies, each of these nets drives one flop
in each of the 76 modules, and the wide multiplexers that the slot selects
steer sit inside the modules behind their own flops, where Yosys buffers
them. The modules hardly grew: the column module went from 17,748 to
17,733 cells and the channel module from 1,686 to 1,692.

The unit runs of ``make synth-units`` at Z = 64 use the parameters of the
top instances. Their figures equal those of the runs on their own below
wherever the parameters are the same.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Worst slack
     - Cells
     - Macros
     - Area (um\ :sup:`2`)
     - Synthesis
     - Peak memory
   * - ``btn_gov``
     - both
     - 1,138.5 ps
     - 466
     - 0
     - 53.3
     - 18 s
     - 0.2 GB
   * - ``btn_ctab``
     - both
     - 825.1 ps
     - 102,465
     - 12
     - 30,543.1
     - 1 h 14 min
     - 0.4 GB
   * - ``btn_csr``
     - TRX
     - 581.0 ps
     - 8,857
     - 0
     - 1,083.5
     - 27 s
     - 0.2 GB
   * - ``btn_csr``
     - RX2
     - 554.8 ps
     - 8,571
     - 0
     - 1,065.7
     - 1 min 17 s
     - 0.2 GB
   * - ``btn_disp``
     - TRX
     - 857.0 ps
     - 23,839
     - 0
     - 3,952.2
     - 24 s
     - 0.2 GB
   * - ``btn_disp``
     - RX2
     - 791.1 ps
     - 27,068
     - 0
     - 4,303.3
     - 32 s
     - 0.2 GB
   * - ``btn_enc``
     - TRX
     - 396.7 ps
     - 168,456
     - 8
     - 21,316.8
     - 7 min 2 s
     - 0.6 GB
   * - ``btn_ing``
     - TRX
     - 460.8 ps
     - 149,933
     - 0
     - 20,936.2
     - 4 min 49 s
     - 0.6 GB
   * - ``btn_lbuf``
     - TRX
     - 232.5 ps
     - 6,178
     - 80
     - 19,170.5
     - 21 s
     - 0.2 GB
   * - ``btn_rob``
     - TRX
     - 834.8 ps
     - 61,353
     - 48
     - 21,114.8
     - 5 min 30 s
     - 0.3 GB
   * - ``btn_stat``
     - TRX
     - 961.7 ps
     - 25,559
     - 24
     - 9,054.9
     - 3 min 24 s
     - 0.2 GB
   * - ``btn_ing``
     - RX2, stream 0
     - 477.0 ps
     - 146,343
     - 0
     - 19,545.0
     - 5 min 0 s
     - 0.5 GB
   * - ``btn_ing``
     - RX2, stream 1
     - 476.5 ps
     - 146,344
     - 0
     - 19,546.2
     - 10 min 36 s
     - 0.5 GB
   * - ``btn_lbuf``
     - RX2
     - 121.3 ps
     - 12,587
     - 80
     - 19,724.1
     - 25 s
     - 0.2 GB
   * - ``btn_rob``
     - RX2
     - 785.8 ps
     - 61,388
     - 48
     - 21,239.3
     - 2 min 51 s
     - 0.3 GB
   * - ``btn_stat``
     - RX2
     - 961.7 ps
     - 26,942
     - 24
     - 9,240.4
     - 1 min 15 s
     - 0.2 GB

The timing run of a unit alone took at most 2 min 28 s and 0.8 GB.

History
~~~~~~~

Before the restructure of the core, ``btn_core_app`` held the APP registers
of four slots (81,920 flops at Z = 64) with the lane read and write-back
multiplexers over them, and its technology mapping did not fit the machine.
With the speed script ABC ran for 38 minutes without finishing, and with
the area script it reached 11.8 GB after 10 minutes. At Z = 4 the same
linked flow, run on the old core, gave 831.7 ps, 204,527 cells and
27,526.5 um\ :sup:`2`, with 5 min 24 s and 1.7 GB for the core's own logic
and 1 min 5 s and 0.9 GB for the linked timing
(``make synth-core SYN_Z=4``).

Governor, ingress and LLR buffer
--------------------------------

``btn_gov``, ``btn_ing`` and ``btn_lbuf`` are run with the unit flow at
Z = 64 and the same constraints as the other units. The ingress run contains
``btn_ing_align``, ``btn_ing_shift`` and ``btn_mcs_lookup``, and the buffer
run contains ``btn_lbuf_fifo`` and the 1R1W wrapper on its macros. The
table comes from these commands, run one after another with ``FLOW_HOME``
set as in the top Makefile:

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
     - 121.3 ps
     - 0
     - 12,587
     - 19,724.1
     - 80
     - 16 s
     - 0.2 GB
   * - ``btn_lbuf``
     - TRX
     - 232.5 ps
     - 0
     - 6,178
     - 19,170.5
     - 80
     - 11 s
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
grant, so the grant only selects one of them. Behaviour is unchanged. This
change met the clock with 116.0 ps in RX2 and 151.2 ps in TRX. A first run
of it, before the address arithmetic was moved into a shared function, gave
150.8 ps, so the figure moves by tens of picoseconds with the mapping of
these nets.

The read addresses are now registered in the buffer as well (see the top
results above), and the dispatcher requests each read a cycle ahead. The
rows above are from the runs after that change. In RX2 the worst path still
starts at a port's write valid and passes the grant and a buffer chain
before bit 0 of the odd write address, a single AO21 cell that drives the 40
tiles (1,309.3 ps). In TRX it runs from ``i_wr_slot`` to bit 4 of the even
write address, where one AO21 cell drives the 40 tiles (1,297.5 ps). The
read enables and addresses now come from registers, so the earlier TRX path
from ``i_rst_n`` through the read enable of the odd bank has dropped out of
the worst paths. The 40-tile nets are only buffered at placement, which has
not been run for these units.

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
     - 791.1 ps
     - 0
     - 27,068
     - 4,303.3
     - 0
     - 22 s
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
register path is the free-unit sum, which arrives at 986.2 ps, and the core
choice tree, from the key registers to the candidate, arrives at 964.4 ps.
The dispatcher row is from the run after the load reads were moved a cycle
ahead (998.5 ps and 997.8 ps for the two paths before).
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
own, with the same constraints as the other units, by
``sh syn/units/run.sh UNIT 64 BUILD FOLDER`` in both builds. The TRX build
of ``btn_stat`` differs, because stream 1 counts encoded frames and has no
window. In ``btn_csr`` the build only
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

``make synth-units`` runs it in the TRX build. The encoder has no build
parameter, so the build argument of ``syn/units/run.sh`` has no effect on
it.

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
