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
channel module, and each of these nets drives one flop per module. The wide
multiplexers that the slot selects steer then sit inside the modules behind
their own flops, where Yosys buffers them. Without the copies the core
missed the clock by 606.5 ps, on ``enter_slot[1]``, which one ``BUFx2``
drove into 313 loads in the 40 column modules. The copies carry ``keep``,
so that a flat run does not merge them back into one net.

The copies leave the slot states, the slot turn, the completion bound and
the unload timing at the core's ports as they are. The entry is written into
the slot one cycle after the decision, from the load stage that still holds
the frame, and the moved slot is read into the result stage one cycle after
the move, before the first beat of its unload.

The code rows of every slot (mask bit and shift of each block column) are
held in the 40 ``btn_core_code`` modules. With them the core's own logic was
138,782 cells at Z = 64, against 92,456 without. Each code module registers
the slot and row of the next cycle's P0 itself (the core forms them from
``row_nxt``), as the column modules do with the entry and move decisions,
because a row read with the core's current P0 slot and row left ``phase_r``
driving 289 loads from one ``BUFx2``, and P0 missed by 201.1 ps.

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

The core's runs use the flow's area script in ABC (``ABC_AREA = 1`` in
``syn/core/config.mk``). The glue of the tops and the units keep the speed
script, which maps the design five times over. The area script was chosen
when the APP registers of the core were one module, on which the speed
script ran for 38 minutes at Z = 64 without finishing. The core's modules
are far smaller, but the machine was shared with other long jobs while these
runs were made, so we kept the area script for the core.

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
the macros, and the worst path into the read address of the LLR buffer.
There is no report of the paths through the pins of each module or unit
instance, because each took minutes at Z = 64. Inputs and outputs of the
core and the tops carry 20% of the period as external delay (30% for a unit
alone).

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

Front end
---------

Three coding patterns scale badly with Z in the Yosys front end, and the
core avoids them:

- The unload read picks the slot once. Indexing the APP registers by slot
  inside the loop over bits gives one multiplexer over the whole APP array
  for every bit.
- The CNU merge writes its selects as conditional operators. Written as
  if-else inside one process over every check, it took the front end 570 s
  on the CNU alone at Z = 64 on a loaded machine, against 3.5 s.
- The APP register update is one process per slot and column, not one
  process over every slot and column.

The flow's read of the core at Z = 64 (its canonicalize step) takes
1 min 7 s and 0.7 GB. The P1 and P4 loops of ``btn_core`` stay single
processes, because one process per lane doubled Verilator's memory for the
core.

Results
-------

The rows come from one run of ``make synth`` on the current RTL. It calls
``make synth-units``, ``sh syn/core/run.sh 64 4 FOLDER`` and
``sh syn/top/run.sh BUILD 64 8 FOLDER UNITS CORE`` in turn, and took
50 min 23 s in all. The machine was shared with a CI run and top-level
simulations (load averages of about 7 to 15 on eight cores), so run times
are those of a loaded machine.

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
     - 653.1 ps
     - 2,463,527
     - 24
     - 341,058.1 um\ :sup:`2`
     - 1 min 18 s, 0.7 GB (own logic)
     - 7 min 35 s, 8.3 GB
     - ``make synth``
   * - ``btn_trx`` at Z = 64
     - 369.7 ps
     - 564,368 (8 core models)
     - 172, and 24 in each core
     - 2,859,101.3 um\ :sup:`2` with the cores
     - 34 s, 0.2 GB (glue)
     - 1 min 21 s, 2.2 GB
     - ``make synth``
   * - ``btn_rx2`` at Z = 64
     - 770.9 ps
     - 546,899 (8 core models)
     - 164, and 24 in each core
     - 2,856,998.6 um\ :sup:`2` with the cores
     - 55 s, 0.2 GB (glue)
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
     - 2,404.1
     - 1,203.0 ps
     - 24 s
   * - ``btn_core_channel``
     - 36
     - 1,692
     - 238.3
     - 1,733.8 ps
     - 10 s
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
     - 46 s
   * - ``btn_cnu_check``
     - 64
     - 3,396
     - 350.4
     - 1,221.9 ps
     - 13 s
   * - ``btn_core_map``
     - 1
     - 5,453
     - 581.3
     - 567.5 ps
     - 25 s
   * - ``btn_core_unload``
     - 1
     - 70,952
     - 8,760.7
     - 975.8 ps
     - 49 s

Each module run took at most 0.6 GB, and its timing run alone at most
0.4 GB. With the area script the whole core maps in 4 min 28 s of synthesis
(1 min 18 s of it for the core's own logic). The timing run of the
linked core holds 6.8 GB once the design is linked and timed, and reached
8.3 GB.

The core meets the clock with 653.1 ps, and every report of
``syn/core/report.tcl`` was written. The worst endpoints are the P2
magnitude registers of the lane modules (``o_p2_mag``), behind the reads of
the check-message banks. The stages have P0 879.5 ps, P1 715.8 ps, P2
941.3 ps, P3 2,100.0 ps, P4 1,343.5 ps (lane write-back into ``app_r``), P4
control 994.3 ps (lane flips into ``state_r``) and the unload 975.8 ps. The
paths into the check-message banks have 1,109.8 ps.

The top is linked from 21,096 cells of glue in TRX (21,097 in RX2), the
unit netlists and eight core models. The LLR buffer registers its even and
odd read addresses and read enables next to its tiles, and the dispatcher
gives it each read one cycle ahead (the next value of its read registers).
Every read then happens in the cycle it would without the registers, and the
load data, the free and every port cycle keep their timing. Each read
address bit comes from one ``DFFHQx4`` that drives the 40 tiles directly and
arrives at 424.1 ps (2,025.9 ps of slack in both tops). Formed from the
dispatcher's read slot through the buffer's address arithmetic, the read
address had no buffer tree into the 40 tiles, and ``btn_trx`` missed the
clock by 107.1 ps. The worst path of both tops is the write address from the
ingress:

- ``btn_trx``, 369.7 ps: ``o_wr_slot[3]`` of the ingress drives 44 loads
  (427.4 ps), and one ``AOI21x1`` drives bit 5 of the even write address
  into the 40 tiles (1,442.7 ps).
- ``btn_rx2``, 770.9 ps: the write valid of port 0 passes the grant and a
  buffer chain, and one ``AO21x1`` drives bit 0 of the odd write address
  into the 40 tiles (1,309.3 ps).

These nets get their buffer trees only at placement, which has not
been run at Z = 64. With ideal clocks the worst hold path has 54.9 ps in
TRX, from the ingress word into the tiles, and 55.4 ps in RX2, from the word
register of the statistics frame counters into their tiles.

The unit runs of ``make synth-units`` at Z = 64 use the parameters of the
top instances. The sections below take their figures from the same runs and
describe the worst paths of each unit.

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
     - 1,013.3 ps
     - 524
     - 0
     - 60.0
     - 10 s
     - 0.2 GB
   * - ``btn_ctab``
     - both
     - 593.1 ps
     - 102,286
     - 12
     - 30,498.3
     - 4 min 36 s
     - 0.4 GB
   * - ``btn_csr``
     - TRX
     - 526.6 ps
     - 8,657
     - 0
     - 1,069.4
     - 25 s
     - 0.2 GB
   * - ``btn_csr``
     - RX2
     - 537.2 ps
     - 8,561
     - 0
     - 1,058.8
     - 21 s
     - 0.2 GB
   * - ``btn_disp``
     - TRX
     - 868.1 ps
     - 23,828
     - 0
     - 3,956.0
     - 14 s
     - 0.2 GB
   * - ``btn_disp``
     - RX2
     - 828.7 ps
     - 27,166
     - 0
     - 4,317.0
     - 24 s
     - 0.2 GB
   * - ``btn_enc``
     - TRX
     - 396.7 ps
     - 168,456
     - 8
     - 21,316.8
     - 5 min 10 s
     - 0.6 GB
   * - ``btn_ing``
     - TRX
     - 471.0 ps
     - 144,614
     - 0
     - 20,465.9
     - 3 min 55 s
     - 0.5 GB
   * - ``btn_ing``
     - RX2, stream 0
     - 507.4 ps
     - 141,777
     - 0
     - 19,245.7
     - 2 min 14 s
     - 0.5 GB
   * - ``btn_ing``
     - RX2, stream 1
     - 496.5 ps
     - 142,984
     - 0
     - 19,227.3
     - 2 min 9 s
     - 0.5 GB
   * - ``btn_lbuf``
     - TRX
     - 232.5 ps
     - 7,619
     - 80
     - 19,364.4
     - 16 s
     - 0.2 GB
   * - ``btn_lbuf``
     - RX2
     - 130.0 ps
     - 14,007
     - 80
     - 19,914.8
     - 18 s
     - 0.2 GB
   * - ``btn_rob``
     - TRX
     - 796.9 ps
     - 61,495
     - 48
     - 21,130.3
     - 3 min 9 s
     - 0.3 GB
   * - ``btn_rob``
     - RX2
     - 781.5 ps
     - 61,399
     - 48
     - 21,265.1
     - 1 min 51 s
     - 0.3 GB
   * - ``btn_stat``
     - TRX
     - 899.3 ps
     - 25,802
     - 24
     - 9,075.4
     - 1 min 47 s
     - 0.2 GB
   * - ``btn_stat``
     - RX2
     - 897.2 ps
     - 27,107
     - 24
     - 9,246.8
     - 48 s
     - 0.2 GB

The timing run of a unit alone took at most 1 min 20 s and 0.8 GB.

Governor, ingress and LLR buffer
--------------------------------

``btn_gov``, ``btn_ing`` and ``btn_lbuf`` are run with the unit flow at
Z = 64 and the same constraints as the other units. The ingress run contains
``btn_ing_align``, ``btn_ing_shift`` and ``btn_mcs_lookup``, and the buffer
run contains ``btn_lbuf_fifo`` and the 1R1W wrapper on its macros. The
table comes from the unit runs of ``make synth``, with the parameters of the
instances in each top. With ``FLOW_HOME`` set as in the top Makefile, a unit
can be run alone with its default parameters:

.. code-block:: sh

   sh syn/units/run.sh btn_gov 64 1 FOLDER
   sh syn/units/run.sh btn_lbuf 64 1 FOLDER
   sh syn/units/run.sh btn_ing 64 1 FOLDER
   sh syn/units/run.sh btn_lbuf 64 0 FOLDER
   sh syn/units/run.sh btn_ing 64 0 FOLDER

None of the three has a ``BUILD`` parameter. For a run alone,
``syn/units/config.mk`` turns the build argument into the parameters that
``btn_top`` gives them. In RX2 an ingress port carries 4 x Z lanes and the
LLR buffer has two write ports. In TRX it is 8 x Z lanes and one port. The
governor has no parameters, so it is run once. The two ingress ports of RX2
get one run each because ``PORT_STREAM`` differs.

Each bank of the LLR buffer maps to 40 ``fakeregfile_64x64`` tiles, which
gives 80 macros. The area includes them at 229.3 um2 each. The ingress and
the governor have no RAM. The ingress run times are those of a machine
loaded with other jobs.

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
     - 1,013.3 ps
     - 0
     - 524
     - 60.0
     - 0
     - 10 s
     - 0.2 GB
   * - ``btn_ing``
     - RX2, stream 0
     - 507.4 ps
     - 0
     - 141,777
     - 19,245.7
     - 0
     - 2 min 14 s
     - 0.5 GB
   * - ``btn_ing``
     - RX2, stream 1
     - 496.5 ps
     - 0
     - 142,984
     - 19,227.3
     - 0
     - 2 min 9 s
     - 0.5 GB
   * - ``btn_ing``
     - TRX
     - 471.0 ps
     - 0
     - 144,614
     - 20,465.9
     - 0
     - 3 min 55 s
     - 0.5 GB
   * - ``btn_lbuf``
     - RX2
     - 130.0 ps
     - 0
     - 14,007
     - 19,914.8
     - 80
     - 18 s
     - 0.2 GB
   * - ``btn_lbuf``
     - TRX
     - 232.5 ps
     - 0
     - 7,619
     - 19,364.4
     - 80
     - 16 s
     - 0.2 GB

The worst paths of the governor and the ingress start at inputs with 750 ps
of external delay:

- In ``btn_gov`` it runs from a threshold of ``i_cfg`` through the step
  compares into ``limit_r``, with the path from ``i_occupancy`` 3.6 ps
  behind. The worst register path, from ``entered_r`` to ``limit_r``, has
  1,857.9 ps.
- In ``btn_ing`` it runs from ``i_llr_tuser`` through the MCS map and the
  code check of ``btn_mcs_lookup`` to the output ``o_ref_inc``, in both
  builds. In TRX the worst register path runs from ``state_r`` into
  ``fifo_err_r`` with 1,687.5 ps. In RX2 it runs from ``beat_r`` into
  ``fifo_err_r`` with 1,778.1 ps on port 1, and on port 0 from the shift
  amount of ``btn_ing_shift`` into the output word with 1,800.6 ps.

The LLR buffer forms the even and odd write addresses of each port ahead of
the grant, so the grant only selects one of them. Formed behind the grant,
the path from the write valid through the round-robin grant and the port
select into the adder for slot x 3 + word / 2, which drives the 40 tiles,
missed the clock in RX2 by 94.0 ps. The read addresses are registered in
the buffer (see the top results above). In RX2 the worst path starts at a
port's write valid and passes the grant and a buffer chain before bit 0 of
the odd write address, a single AO21 cell that drives the 40 tiles
(1,309.3 ps). In TRX it runs from ``i_wr_slot`` to bit 4 of the even
write address, where one AO21 cell drives the 40 tiles (1,297.5 ps). The
40-tile nets are only buffered at placement, which has not been run for
these units at Z = 64, and their slack moves by tens of picoseconds with
their mapping.

Dispatcher and ROB
------------------

``btn_disp`` and ``btn_rob`` are run with the unit flow at Z = 64. The
table comes from the unit runs of ``make synth``. With ``FLOW_HOME`` set as
in the top Makefile, each can be run alone with its default parameters:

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
     - 828.7 ps
     - 0
     - 27,166
     - 4,317.0
     - 0
     - 24 s
     - 0.2 GB
   * - ``btn_rob``
     - TRX
     - 796.9 ps
     - 0
     - 61,495
     - 21,130.3
     - 48
     - 3 min 9 s
     - 0.3 GB

The worst paths of both start at inputs with 750 ps of external delay and
end at outputs: the FIFO head valid to ``o_head_pop`` in ``btn_disp``, and
the reset to ``o_out_tvalid`` in ``btn_rob``. In ``btn_disp`` the worst
register path is the core choice tree, from the key registers to the
candidate, which arrives at 1,012.1 ps, and the free-unit sum arrives at
979.1 ps. In ``btn_rob`` the worst register path, from the valid of the read
return (``side_valid_r``) to the read enables of the result RAMs, arrives at
866.9 ps. In the other build the dispatcher has 868.1 ps (TRX) and the ROB
781.5 ps (RX2), on the same paths between the pins.

Code table
----------

``btn_ctab`` is run with the unit flow at Z = 64, with its RAMs on their
macros. Its parameters are equal in both builds, so ``make synth`` runs it
once. Alone, it is run with::

   sh syn/units/run.sh btn_ctab 64 1 FOLDER

It meets the clock with 593.1 ps of slack (1,525.6 ps on the worst register
path), in 102,286 cells, 12 macros and 30,498.3 um\ :sup:`2`. Synthesis took
4 min 36 s with 0.4 GB. The worst path runs from ``i_reg_wdata[0]``, which
picks the bank of a CT_WSEL write, through its busy check to
``o_bank_open``. The path from ``i_in_frame`` to ``o_commit_landed`` follows
with 808.1 ps. The worst register path runs from ``open_r`` into the mask
registers of ``btn_ctab_mask``. A read of the decoder copy reaches
``o_row_rd_rows`` with 1,475.5 ps.

Ingress cells
-------------

At Z = 64 the ingress of one port is 144,614 cells with 25,400 flops and
20,466 um\ :sup:`2` in TRX, and 141,777 cells with 22,362 flops and
19,246 um\ :sup:`2` in RX2 (port 0). ASAP7 has no flop with an enable and
the flow excludes the clock-gating cells, so each flop that holds its value
also gets a hold multiplexer, mapped as an AND2 and an AO21. Buffers and the
datapath make up the rest. The datapath holds the lane masking and
saturation, the funnel shifter, the merge of information and parity LLRs,
and the header lookup.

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

The shifter takes the low half of its window, the previous chunk, from
``s_info_r``. Every chunk passes the shift stage exactly once and in order,
so at each load of the shifter ``s_info_r`` already holds that chunk. A
register of its own for it in the chunk stage cost 8,512 cells in TRX and
4,265 in RX2, a word register with its hold multiplexers.

We found no other register that copies another word. Removing one more
would take a pipeline stage out and change the cycle timing at the ports,
which we keep fixed.

Statistics unit and register block
-----------------------------------

``btn_stat`` and ``btn_csr`` are run with the unit flow at Z = 64, with the
same constraints as the other units, in both builds. The table comes from
the unit runs of ``make synth``. Alone, each is run by
``sh syn/units/run.sh UNIT 64 BUILD FOLDER``. The TRX build of
``btn_stat`` differs, because stream 1 counts encoded frames and has no
window. In ``btn_csr`` the build only changes the ID value.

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
     - 897.2 ps
     - 0
     - 27,107
     - 24
     - 48 s
   * - ``btn_stat``
     - TRX
     - 899.3 ps
     - 0
     - 25,802
     - 24
     - 1 min 47 s
   * - ``btn_csr``
     - RX2
     - 537.2 ps
     - 0
     - 8,561
     - 0
     - 21 s
   * - ``btn_csr``
     - TRX
     - 526.6 ps
     - 0
     - 8,657
     - 0
     - 25 s

Peak memory was 0.2 GB in every run. The worst paths start at inputs that
carry 750 ps of external delay:

- In ``btn_stat`` it is the stall-cycle count of a port, from TREADY through
  the 32-bit increment into ``stall_count_r``.
- In ``btn_csr`` it runs from ``i_pwdata`` through the ING_ABORT
  look-ahead to ``o_abort_next``. The worst path to ``o_prdata`` follows at
  662.0 ps in RX2 (from ``i_win_mean``) and 705.8 ps in TRX (from
  ``i_win_count``). This is the read of a transfer taken in reset, which is
  answered from the registers in its response cycle, so the read multiplexer
  sits between the pins.

Inside ``btn_stat`` the worst register path is the update stage of the
frame counters. It compares the addresses of the stages for forwarding,
selects the old word and adds the increment (1,097.3 ps of slack in RX2 and
1,248.8 ps in TRX). From a macro output the same stage has 1,409.4 ps in RX2
and 1,386.3 ps in TRX. In ``btn_csr`` the worst register path is the 32-bit
LEN_ERR counter with 1,834.7 ps in RX2 and 1,882.3 ps in TRX. Neither unit
needed pipelining. These are netlist figures before placement, without wires
or fanout buffering.

Encoder
-------

``btn_enc`` exists only in the TRX build. We run it at Z = 64 with eight
codes, together with ``btn_enc_in``, ``btn_enc_acc``, ``btn_enc_par``,
``btn_enc_out`` and ``btn_mcs_lookup``, with the same constraints as the
other units. The figures below come from its unit run in ``make synth``,
in the TRX build. Alone, it is run with::

   sh syn/units/run.sh btn_enc 64 0 FOLDER

The encoder has no build parameter, so the build argument of
``syn/units/run.sh`` has no effect on it.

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
     - 5 min 10 s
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
