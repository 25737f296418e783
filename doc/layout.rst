Layout and gate level
=====================

We lay the block out with the stock OpenROAD flow on ASAP7 and time it at the
WC (slow) and BC (fast) corners. Every run uses ``syn/pnr/config.mk`` and
``syn/pnr/constraint.sdc``. The flow reads the RTL with the slang front end
and maps the RAM wrappers onto the platform's ``fakeram7`` and
``fakeregfile`` macros.

The core and the top are far past the 40,000 cells above which a block may
be laid out unit by unit, so ``make pnr`` does that. ``PNR_UNIT`` names the
unit and ``PNR_BUILD`` the build (``trx`` or ``rx2``). The config gives the
unit the parameters that ``btn_top`` gives it, at ``PNR_Z`` = 16 with two
cores (``PNR_CORES``). The RX2 build has runs only for the units whose logic
the build changes. These are ``btn_ing`` (half the lanes), ``btn_lbuf`` (two
write ports), ``btn_disp`` (weighted round robin over two streams),
``btn_rob``, ``btn_stat`` and ``btn_csr``. The other units take no build
parameter.

Size of the runs
----------------

About 30,000 cells route in an hour on this machine, and a block past 40,000
cells may be laid out at a reduced size or unit by unit. We sized the
designs with the flow's own synthesis (``make pnr-size``). The core is far
past the limit even at Z = 4, the smallest size we build and test, so
neither the core nor the top can be laid out whole or at a reduced size.
Nor can the top be laid out with its cores as macros, because OpenSTA and
Icarus refuse the parameters that the flow writes on the black-box cores
(STA-0171).

.. list-table::
   :header-rows: 1

   * - Design
     - Cells after synthesis
     - Flops
     - Area (um\ :sup:`2`)
     - Synthesis time
   * - ``btn_core`` at Z = 4
     - 187,237
     - 25,793
     - 24,635
     - 40 min, 1.1 GB
   * - ``btn_core`` at Z = 16
     - not finished, 561,144 generic gates before mapping (167,026 at
       Z = 4)
     -
     -
     - stopped after 84 min, 76 of them in ABC
   * - ``btn_trx`` at Z = 16 less its two cores
     - not finished, 190,829 generic gates before mapping (149,969 at
       Z = 4)
     -
     -
     - still in ABC after 2 h
   * - ``btn_trx`` at Z = 4 less its two cores
     - 197,874 and 45 macros
     - 27,495
     - 51,360 with the macros
     - 93 min, 0.8 GB

These synthesis times were measured while the machine ran about 24 jobs on
eight cores, so each job had about a third of a core. The Z = 16 core run
was stopped to free the machine. Its size follows from the Z = 4 run, which
maps about 1.1 cells per generic gate.

The core's parts are laid out as modules of their own. Each datapath module
(``btn_core_code``, ``btn_core_col``, ``btn_core_channel``,
``btn_core_read``, ``btn_core_lane`` and ``btn_cnu``) is laid out once,
because every instance is the same layout. ``btn_core_own`` is ``btn_core``
with those modules and the control modules as black boxes
(``SYNTH_BLACKBOXES``). ``btn_cnu`` synthesizes to 41,538 cells at Z = 16,
so it is split the same way into ``btn_cnu_check`` and ``btn_cnu_own``.

The code table and the encoder are past 40,000 cells at Z = 16 too (102,989
and 59,446 cells after synthesis), so their submodules and their own logic
are laid out on their own. These are ``btn_ctab_bank`` (one of the two
identical banks, with six ``fakeram7_64x256``), ``btn_ctab_mask`` (the
block masks of one bank), ``btn_ctab_commit``, ``btn_ctab_own``,
``btn_enc_in``, ``btn_enc_acc``, ``btn_enc_par``, ``btn_enc_out`` and
``btn_enc_own``. The block masks are a module of their own
(``btn_ctab_mask``, 33,138 cells), because the code table's own logic is
85,300 cells with them and 12,137 without.

A run of a unit's own logic cannot keep its parts as black-box instances.
The flow writes the RTL parameters on each of them, OpenROAD's Verilog
reader rejects those (STA-0171), and each black box would need a LEF and a
Liberty view of its part. ``syn/pnr/evert.tcl`` therefore runs in the flow's
synthesis (``SYNTH_CANONICALIZE_TCL``) for every run with black boxes. It
flattens the unit and turns every black-box pin into a port of the unit
(``expose -evert``). An output that is wired straight from an input or tied
to a constant is removed, because it runs between two parts or between a
part and the boundary and holds no logic of the unit. A net that leaves for
several parts keeps one output. The SDC then times these ports like those of
any other unit, with the same port delays. A path between the own logic and
a part is therefore timed in two halves, each with the budget of a port, and
never as one path.

Constraints
-----------

The SDC gives the 2.5 ns clock on ``i_clk``. Every other port carries a
minimum and a maximum external delay, and this includes the reset and the
APB and AXI-Stream ports. The combinational parts of the core
(``btn_core_map``, ``btn_core_read``) have no clock port, so their port
delays refer to a virtual clock of the same period, and their minimum
delays need no reference register.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock period
     - 2,500 ps
   * - Clock uncertainty
     - 50 ps for setup, 20 ps for hold
   * - Input delay
     - 500 ps maximum, 50 ps minimum
   * - Output delay
     - 500 ps maximum, -50 ps minimum (a 50 ps hold time at the receiver)

The port delays count from the clock at one register of the design,
the first that OpenSTA lists (``-reference_pin``), and not from the clock's
source. That register stands for the registers on the far side of every
port, which sit on the same clock tree and so see the same insertion delay.
Counted from the source, the inputs of the LLR buffer, which drive the write
data of its RAM macros directly, missed hold at 2,517 endpoints after CTS,
and the repair stopped at its limit of 2,200 buffers with -202 ps left
(RSZ-0060).

There are no timing exceptions.

Hold repair
-----------

The flow repairs hold after CTS and again after global routing, on estimated
parasitics. We repair to a margin of 25 ps (``HOLD_SLACK_MARGIN``), because
the register block and the LLR buffer met hold on the estimates and then
missed it at BC by 5.8 and 10.0 ps on the routed parasitics. The margin is a
setting of the repair, not a constraint, so the report still checks hold
against zero.

Every registered output needs about 70 ps of delay at BC, for the 50 ps hold
at the receiver that the minimum output delay gives and the 20 ps
uncertainty. Units with many registered outputs or macro inputs therefore
need many hold buffers, and by default the repair stops (RSZ-0060) once they
reach 20 % of the design's instances. At that limit the register block
stopped in CTS with hold met to 0 ps but not to the margin, and the LLR
buffer with -21.6 ps left at the write data pins of its macros. The flow's
repair helper takes no setting for the limit, so ``syn/pnr/repair.tcl``
wraps it before CTS and before global routing (``PRE_CTS_TCL``,
``PRE_GLOBAL_ROUTE_TCL``) and passes ``-max_buffer_percent 50``
(``PNR_HOLD_BUFFER_PERCENT``). The register block uses 2,447 hold buffers
in CTS and the LLR buffer 3,945. A repair that stays below 20 % does the
same with either limit, so the runs made with the default limit stand.

The dispatcher repairs to a margin of 60 ps (``hold_margin.btn_disp``). Its
register ``load_rows_r`` drives the output port ``o_load_rows`` with no
logic between them, through the hold buffers and about 110 um of wire from
the 140 um core at the die's centre to a pin on the edge. The routed
parasitics gave that path 26 ps less delay than the global route estimate,
and with the 25 ps margin it missed hold at BC by 1.0 ps.

Floorplans
----------

A unit is placed at 40 % utilization and a placement density of 0.5 unless
the config gives it a floorplan of its own (``die.``, ``core.``,
``utilization.``, ``density.`` and ``macros.`` followed by the unit's name).
A run with macros uses a 2 um macro halo. The flow places the pins on the
die edge, except for the load stage (below).

.. list-table::
   :header-rows: 1

   * - Unit
     - Floorplan
     - Reason
   * - ``btn_disp``
     - die 360 um square, core a 140 um square at its centre
     - The load bus gives it 5,838 pins, more than the edges of a 40 % die
       can take. The cells are kept at the centre, because a core that
       filled a 340 um die drew the load-bus registers out to the four
       edges, and their BC clock skew of 180 ps needed more hold buffers
       than CTS may insert.
   * - ``btn_csr``
     - die 90 um square
     - At 40 % its 1,140 pins took 1,140 of 2,168 pin slots, and pin access
       before global routing had not finished after 50 minutes.
   * - ``btn_stat``
     - die 110 x 200 um, macros in four columns (``syn/pnr/macros.tcl``),
       one bank to a column and one stream to a facing pair
     - The default macro placer lined its 24 ``fakeregfile_64x64`` along
       the die edges with gaps as wide as the halo, and CTS found no legal
       site for its clock buffers there (DPL-0036), at 40 % and at 30 % with
       a placement density of 0.45. In the columns the gaps are 2 um and the
       halo covers them. The columns set the height. At 110 um wide global
       placement leaves the channels at 32 and 34 % density with a
       congestion estimate of 0.92, against 17 and 21 % and 0.91 at 150 um,
       on 29 % less core.
   * - ``btn_rob``
     - die 160 um square, macros in four columns (``syn/pnr/macros.tcl``)
     - Its 12 ``fakeregfile_128x64`` are stood in the columns of the LLR
       buffer, because the default macro placer leaves gaps as wide as the
       halo between register files along the die edges, where CTS finds no
       legal site for clock buffers (as in ``btn_stat``).
   * - ``btn_core_unload``, ``btn_core_col``, ``btn_core_read``,
       ``btn_core_lane``, ``btn_enc_in``, ``btn_enc_acc``, ``btn_ing``
     - die 140, 90, 80, 60, 100, 80 and 160 um square. The ingress
       cells sit in a 120 um core at the centre of its die
     - Their 1,628, 1,412, 1,293, 907, 1,555, 1,049 and 2,510 (TRX)
       pins would take more than 40 % of the edge slots (about ten a micron
       of edge) of a 40 % die, up to 85 % for the column. The register block
       routed at 31 %, and its pin access did not finish at 53 %. The
       ingress cells fill only three quarters of a full 150 um core. In the
       120 um core global placement reaches 39 % at a congestion estimate of
       0.74, and detailed routing needs less memory. 672 of the ingress pins
       are ``i_code_cfg`` bits that drive no cell after synthesis.
   * - ``btn_core_stage``
     - die 120 um square, core 5 to 115 um, pins over the area on M7
       (``syn/pnr/area_pins.tcl``)
     - Inside the core its 8,559 ports are the load bus and the wires into
       the columns above it, so its pins are placed over its area, as the
       stage sits in the core. The die then follows the logic rather than
       the pin count.
   * - ``btn_cnu_own``
     - die 30 um square
     - Nine cells of logic behind 8 pins. A 40 % die would be too narrow
       for the power grid.
   * - ``btn_ctab_bank``
     - die 200 x 120 um, macros in three columns (``syn/pnr/macros.tcl``)
     - Its six ``fakeram7_64x256`` are stood like the register files of the
       ROB.
   * - ``btn_core_own``
     - die 340 um square for its 5,351 pins, core a 190 um square at its
       centre, macros in three columns (``syn/pnr/macros.tcl``)
     - On a core that filled the die global placement drew the cells
       toward the pins on all four edges and diverged (GPL-0305), and in a
       150 um core the default macro placer left 189 buffers without a site
       (DPL-0036). Its six ``fakeram7_64x256`` are stood as in a code-table
       bank.
   * - ``btn_ctab_own``
     - die 390 um square for its 6,235 ports, core a 70 um square at its
       centre
     - With its parts as black boxes the code table's own logic has more
       ports than the 2,248 pin slots of a 40 % die (PPL-0024). Its
       1,140 um\ :sup:`2` of cells stay at the centre, as for the dispatcher.
   * - ``btn_lbuf``
     - die 180 x 170 um, macros in four columns (``syn/pnr/macros.tcl``)
     - The 20 ``fakeregfile_64x64`` carry a 640-bit write bus and a
       1,280-bit read bus, and every macro has all its pins on one long
       edge. The columns stand in two facing pairs, the even bank on the
       left and the odd bank on the right, so every pin edge faces a channel
       of logic and the clock sinks lie within 170 um. With two columns at
       the core edges the macro clock sinks had 379 um of wire on average,
       against 35 um for the registers, and hold repair in CTS stopped at
       its limit.

Load stage
~~~~~~~~~~

``btn_core_stage`` holds one frame for the core's slots. After synthesis at
Z = 16 it has 19,708 cells and 3,391 um\ :sup:`2` of cells, but 8,559 pins.
Inside the core its ports are the load bus and the wires into the columns
above it, so its pins over its area are how the block sits in the core. The
pins are placed on M7, the top routing layer, over a 120 um die with its
core from 5 to 115 um.

``syn/pnr/area_pins.tcl`` runs before pin placement
(``PRE_IO_PLACEMENT_TCL``). It defines a pin grid of 0.960 x 1.088 um on M7
with 13,875 sites (``define_pin_shape_pattern``), and constrains every pin
to it (``set_io_pin_constraint -region up:*``). The flow's pin placer then
places the pins on the grid, each next to its cells. The steps are 15 M7
pitches across and 17 M6 pitches up, from the first track of each layer, so
every pin centre lies on an M7 track and over an M6 track. On a grid of
0.96 x 1.08 um from the die corner the pin centres missed the tracks, the
router gave 80 maze-route failures on pin nets in its first iteration, and
the run was killed for memory at 18.8 GB. ``PLACE_PINS_ARGS`` is ``-min_distance 1
-min_distance_in_tracks``, because the pin placer checks every pin, area
pins included, against the edge slots before it reads the area constraint.
One track between edge slots gives it 9,880, and no pin is placed on the
edge.

With its pins on the edge of a 560 um die the stage failed on its pins, not
its cells. Detailed routing of the nets from a 200 um core out to the die
edge reached 17.0 GB in its first iteration. Splitting the stage's RTL into
column slices would also have shrunk the die, but the area pins change no
RTL and keep every test and synthesis figure.

With the area pins every registered output still needs hold buffering for
the minimum output delay. Hold repair inserted 1,980 buffers in CTS and
4,526 after global routing, and detailed routing peaked at 14.3 GB.

Running
-------

.. list-table::
   :header-rows: 1

   * - Make target
     - What it runs
   * - ``make -k pnr``
     - every run of ``PNR_RUNS`` in turn, each followed by
       ``syn/pnr/report.tcl`` (without ``-k`` make stops at the first
       failed run)
   * - ``make pnr-unit-btn_disp-rx2``
     - one run, here ``btn_disp`` in the RX2 build (the build defaults to
       TRX)
   * - ``make pnr-core PNR_Z=4``
     - the whole core, for a machine that can route it
   * - ``make pnr-size PNR_Z=16``
     - synthesis only of the core and of the rest of the top
   * - ``make gl``
     - ``gl-reset`` and ``gl-test`` (below)

Each run lands in ``build/pnr/unit`` under the name ``<unit>_<build>_z16``
(``<unit>_z16`` for the core's parts), with its wall-clock time in
``flow_<run>.time`` and its report in ``report_<run>_z16.log``. The flow
runs with ``NUM_CORES=3`` (``PNR_JOBS``), and the target prints the run's
wall-clock time and peak memory from the time file. Detailed routing takes
its thread count from ``PNR_ROUTE_JOBS`` (three by default), because each
thread holds a routing grid of its own. On one thread ``btn_core_map``
routed to the same result at 1.21 GB instead of 1.64 GB, but the larger
units saved little.

``syn/pnr/report.tcl`` runs in OpenROAD inside the flow's environment
(``make run``). It loads the final database and its SPEF, prints the worst
setup and hold slack at each corner, and then the cell and macro count, the
area, the utilization (that area over the core area, fillers and tap cells
left out), the number of unrouted nets and the router's DRC count from
``5_route_drc.rpt``. It fails on a missing file, a corner without paths, a
DRC line it cannot parse, a negative slack, an unrouted net or a DRC
violation.

Layout results
--------------

Every run below was made with ``make pnr-unit-<run>`` (one step of
``make pnr``) at Z = 16. The figures come from ``syn/pnr/report.tcl`` and the
run's time file. Slack is the worst over all paths at the corner, in ps.
Every row but ``btn_gov`` was laid out from the released RTL, and
``btn_gov`` from its current RTL, which also leaves a step when the buffer is
empty. All 34 runs pass with every net routed, no router DRC violation and
no negative slack at WC or BC.

The run time and peak memory depend on how the runs shared the machine
(eight cores):

- ``btn_core_turn`` and ``btn_core_map`` ran with four threads and repaired
  hold to zero, without the 25 ps margin.
- ``btn_gov`` ran with four threads and the 25 ps margin, alone among the
  layouts but beside top-level simulator builds and a unit synthesis.
- ``btn_ctab_bank``, ``btn_ctab_commit``, the four parts of the
  encoder, ``btn_enc_own``, ``btn_core_col``, ``btn_core_channel``,
  ``btn_core_read``, ``btn_core_lane``, ``btn_cnu_check``, ``btn_cnu_own``,
  ``btn_core_unload`` and ``btn_core_code`` ran with three threads and the
  default hold buffer limit of 20 %. These runs and the three above shared
  the machine with other jobs at a load of 13 to 44.
- ``btn_lbuf``, ``btn_disp`` and ``btn_stat`` ran at most three layouts at
  once and no other jobs, with four threads.
- ``btn_disp-rx2``, ``btn_lbuf-rx2``, ``btn_stat-rx2``, ``btn_ctab_mask``,
  ``btn_ctab_own`` and ``btn_core_own`` ran up to three at once with three
  threads each (two for ``btn_core_own``), and for part of the time beside
  a CI run on two CPUs. When memory ran short, a detailed route was held
  stopped until another had finished, and the row says so.
- ``btn_ing``, ``btn_rob-rx2`` and ``btn_ing-rx2`` ran their steps up to
  global routing side by side on two or three threads, at most 1.3 GB each,
  and then their detailed routes one at a time on three threads (six for
  ``btn_ing-rx2``). Detailed routing of the larger units takes 7 to 17 GB,
  and three such routes at once were killed for memory. A CI run on three
  CPUs ran beside ``btn_ing``.

- ``btn_core_stage`` (five threads), ``btn_rob`` (three), ``btn_csr`` and
  ``btn_csr-rx2`` (two each) ran up to three at once, beside the long
  simulations, the synthesis runs and a CI run on three CPUs, at a load of
  7 to 19. With three detailed routes at once the kernel killed that of
  ``btn_rob`` for memory, and the routes were then run at most two at a
  time.

The row of ``btn_core_stage`` gives the conditions of its own run. Its
synthesis, floorplan and the placement made before pin placement came from
the run with the pins off the tracks, which had the same config otherwise.

A run whose detailed route was stopped or killed for memory was run again
from its global route. Its time is then given over its steps, which is the
sum of the flow's step times. ``btn_rob``, ``btn_csr`` and ``btn_csr-rx2``
are timed in this way. ``btn_lbuf`` went on from a placement made with the
same config, and its time is given up to placement and from CTS on.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Macros
     - Utilization
     - WC setup / hold
     - BC setup / hold
     - DRC
     - Run time, peak memory
     - Result
   * - ``btn_gov``
     - 637
     - 0
     - 45.9 %
     - 1,186.3 / 62.3
     - 1,595.9 / 23.3
     - 0
     - 4 min 5 s, 1.3 GB
     - passed
   * - ``btn_csr``, die 90 um square
     - 11,221
     - 0
     - 20.2 %
     - 620.8 / 45.2
     - 1,048.4 / 16.2
     - 0
     - 29 min 3 s over its steps, 5.0 GB, on two threads
     - passed
   * - ``btn_stat``, four macro columns on a 110 x 200 um die
     - 29,455
     - 24
     - 50.3 %
     - 717.8 / 36.6
     - 1,326.0 / 14.0
     - 0
     - 53 min 48 s, 11.0 GB
     - passed
   * - ``btn_rob``, four macro columns
     - 34,003
     - 12
     - 35.5 %
     - 818.8 / 75.7
     - 1,373.2 / 10.3
     - 0
     - 54 min 20 s over its steps, 13.7 GB, on three threads
     - passed
   * - ``btn_ctab_bank``, three macro columns
     - 13,727
     - 6
     - 52.4 %
     - 572.9 / 85.6
     - 1,024.8 / 28.2
     - 0
     - 44 min 52 s, 7.7 GB
     - passed
   * - ``btn_ctab_mask``
     - 31,923
     - 0
     - 40.4 %
     - 809.9 / 78.3
     - 1,378.6 / 11.8
     - 0
     - 48 min 24 s, 10.2 GB
     - passed
   * - ``btn_ctab_commit``
     - 6,552
     - 0
     - 62 %
     - 828.2 / 86.6
     - 1,152.6 / 21.4
     - 0
     - 1 h 0 min 51 s, of which it was held stopped for 46 min 9 s while ``btn_rob`` ran, 2.4 GB
     - passed
   * - ``btn_ctab_own``, 70 um core in a 390 um die
     - 14,817
     - 0
     - 38.2 % of the 70 um core
     - 533.7 / 77.3
     - 877.0 / 3.4
     - 0
     - 1 h 29 min 29 s, of which detailed routing was held stopped for 15 min 36 s while memory was short, 9.2 GB
     - passed
   * - ``btn_enc_in``, die 100 um square
     - 7,753
     - 0
     - 13 %
     - 166.7 / 66.3
     - 1,005.5 / 21.8
     - 0
     - 15 min 47 s, 4.7 GB
     - passed
   * - ``btn_enc_acc``, die 80 um square
     - 15,175
     - 0
     - 36 %
     - 681.2 / 58.8
     - 1,097.4 / 25.6
     - 0
     - 26 min 57 s, 5.2 GB
     - passed
   * - ``btn_enc_par``
     - 8,979
     - 0
     - 43 %
     - 1,335.6 / 62.3
     - 1,672.7 / 21.7
     - 0
     - 15 min 56 s, 3.3 GB
     - passed
   * - ``btn_enc_out``
     - 6,387
     - 0
     - 42 %
     - 1,230.9 / 57.3
     - 1,358.4 / 22.3
     - 0
     - 16 min 30 s, 2.9 GB
     - passed
   * - ``btn_enc_own``
     - 21,134
     - 0
     - 41.3 %
     - 1,050.3 / 53.6
     - 1,510.4 / 15.8
     - 0
     - 1 h 31 min 57 s, 7.5 GB
     - passed
   * - ``btn_disp``, 140 um core in a 360 um die
     - 25,557
     - 0
     - 15.3 % of the 140 um core
     - 757.5 / 77.4
     - 1,275.3 / 15.5
     - 0
     - 54 min 53 s, 10.2 GB
     - passed, with 8,046 hold buffers in CTS and 1,294 after global routing
   * - ``btn_disp-rx2``, 140 um core in a 360 um die
     - 27,642
     - 0
     - 16.5 % of the 140 um core
     - 870.6 / 48.8
     - 1,260.8 / 19.7
     - 0
     - 50 min 35 s, 10.4 GB
     - passed
   * - ``btn_ing``, 120 um core in a 160 um die
     - 37,080
     - 0
     - 37.2 % of the 120 um core
     - 446.0 / 51.8
     - 1,040.5 / 18.9
     - 0
     - 2 h 0 min 52 s, 13.2 GB, beside two runs up to global routing and a CI run on three CPUs
     - passed
   * - ``btn_ing-rx2``, 120 um core in a 160 um die
     - 35,632
     - 0
     - 34.4 % of the 120 um core
     - 526.9 / 55.9
     - 1,053.7 / 15.1
     - 0
     - 1 h 17 min 6 s over its steps, 14.0 GB with six threads in detailed routing, up to global routing beside two other runs
     - passed
   * - ``btn_lbuf``, four macro columns
     - 14,043
     - 20
     - 22.5 %
     - 1,066.7 / 79.6
     - 1,501.5 / 13.5
     - 0
     - 1 min 53 s to placement and 23 min 2 s from CTS on, 11.6 GB
     - passed
   * - ``btn_lbuf-rx2``, four macro columns
     - 15,560
     - 20
     - 23.1 %
     - 822.6 / 80.3
     - 1,311.0 / 17.1
     - 0
     - 27 min 55 s over its steps, 11.9 GB
     - passed
   * - ``btn_csr-rx2``, die 90 um square
     - 11,248
     - 0
     - 20.2 %
     - 749.3 / 60.7
     - 1,107.7 / 15.7
     - 0
     - 25 min 33 s over its steps, 5.0 GB, on two threads
     - passed
   * - ``btn_stat-rx2``, four macro columns
     - 31,368
     - 24
     - 51.5 %
     - 756.9 / 34.0
     - 1,360.3 / 14.3
     - 0
     - 53 min 45 s over its steps, 11.1 GB
     - passed
   * - ``btn_rob-rx2``, four macro columns
     - 34,199
     - 12
     - 35.9 %
     - 804.6 / 76.2
     - 1,321.6 / 15.8
     - 0
     - 1 h 39 min 37 s over its steps, 13.6 GB, up to global routing beside two other runs
     - passed
   * - ``btn_core_col``, die 90 um square
     - 5,311
     - 0
     - 10.3 %
     - 807.4 / 45.2
     - 1,149.2 / 18.2
     - 0
     - 20 min 43 s, 4.9 GB
     - passed
   * - ``btn_core_channel``
     - 426
     - 0
     - 45.2 %
     - 1,484.7 / 47.6
     - 1,748.4 / 28.8
     - 0
     - 4 min 39 s, 1.2 GB
     - passed
   * - ``btn_core_read``, die 80 um square
     - 2,700
     - 0
     - 6 %
     - 739.0 / 120.1
     - 1,087.8 / 49.0
     - 0
     - 9 min 10 s, 2.1 GB
     - passed
   * - ``btn_core_lane``, die 60 um square
     - 7,708
     - 0
     - 37 %
     - 284.0 / 71.0
     - 921.3 / 20.6
     - 0
     - 9 min 32 s, 3.1 GB
     - passed
   * - ``btn_cnu_check``
     - 3,027
     - 0
     - 43 %
     - 797.1 / 70.3
     - 1,307.8 / 25.8
     - 0
     - 11 min 10 s, 3.3 GB
     - passed
   * - ``btn_cnu_own``, die 30 um square
     - 32
     - 0
     - 0.9 %
     - 1,717.9 / 58.1
     - 1,841.9 / 33.1
     - 0
     - 3 min 12 s, 0.9 GB
     - passed
   * - ``btn_core_stage``, pins over the area of a 120 um die
     - 50,963
     - 0
     - 48.5 %
     - 1,095.7 / 66.6
     - 1,525.3 / 19.5
     - 0
     - 55 min 38 s from pin placement on, 14.3 GB, on five threads beside
       three other layouts, simulations and a CI run
     - passed
   * - ``btn_core_turn``
     - 573
     - 0
     - 41 %
     - 922.4 / 56.0
     - 1,345.5 / 1.9
     - 0
     - 27 min 29 s, 1.4 GB
     - passed
   * - ``btn_core_unload``, die 140 um square
     - 15,582
     - 0
     - 12 %
     - 859.7 / 59.6
     - 1,710.4 / 6.8
     - 0
     - 33 min 8 s, 9.4 GB
     - passed
   * - ``btn_core_map``
     - 4,850
     - 0
     - 43 %
     - 338.2 / 85.5
     - 937.3 / 28.7
     - 0
     - 8 min 46 s, 1.8 GB
     - passed
   * - ``btn_core_code``
     - 1,113
     - 0
     - 42 %
     - 1,323.8 / 45.8
     - 1,677.0 / 27.4
     - 0
     - 4 min 48 s, 1.3 GB
     - passed
   * - ``btn_core_own``, 190 um core in a 340 um die, three macro columns
     - 24,768
     - 6
     - 34.7 % of the 190 um core
     - 836.6 / 54.8
     - 1,186.3 / 2.6
     - 0
     - 1 h 59 min 28 s, of which detailed routing was held stopped for 15 min 36 s while memory was short, 12.5 GB on two threads
     - passed

The closest hold slack at BC is 1.9 ps (``btn_core_turn``, repaired to
zero), and 2.6 ps among the runs with the margin (``btn_core_own``). The margin is met
on the global route estimate, and the routed parasitics can take part of it
back.

Gate level
----------

Both checks read one netlist of the whole TRX top with two cores at Z = 4
(``GL_Z``), the smallest size at which the top-level testbench and the model
run. Every unit comes from the flow's synthesis, and only the RAM macros come
from their models in ``rtl/macros``. ``dv/gl/gl.mk`` builds the netlist from
two flow runs with ``dv/gl/config.mk``:

- the core, synthesized once for both instances
- the rest of the top, with the two cores as black boxes

Both runs use the flow's hierarchical synthesis (``SYNTH_HIERARCHICAL``) and
keep every module above 200 NAND2 equivalents
(``SYNTH_MINIMUM_KEEP_SIZE``). read_slang writes one module per instance, so
identical instances would still be mapped once each. Before synthesis,
``dv/gl/canonicalize.tcl`` runs ``dv/gl/merge_modules.py``, which replaces
each module whose body matches another, with its automatic names
renumbered, by the first of them. Every distinct module is then mapped once
and compiled once. A black box has no size for the keep threshold, so the
same script marks the black-box cores of the rest of the top as kept, because
``SYNTH_KEEP_MODULES`` selects no black box. The flow writes the RTL
parameters on each black-box core, and neither simulator accepts them on the
core's netlist, so they are cut from the two instances before the netlists
are joined. The two synthesis runs are independent, and ``make -j2 gl`` runs
them side by side.

- ``gl-reset`` runs ``dv/gl/btn_gl_reset_tb.sv`` in Icarus with the
  platform's RVT cell models and ``empty.v``. Every register starts unknown.
  The inputs are held idle throughout. After 16 reset cycles the bench
  checks for 64 cycles that TVALID and TREADY of every port, PREADY, PSLVERR
  and the interrupt are known. It checks these control outputs only.
- ``gl-test`` runs the top-level test ``rates`` (``GL_TESTS``) in Verilator
  with random initial state. Verilator cannot read the platform's flop
  models, which are UDP tables, so Yosys writes flop models from the SS
  Liberty file in their place. The assertions bound into the RTL name
  internal signals and are left out.

Verilator did not get through the whole netlist as one model (two such
builds were stopped in its own passes, after 31 minutes at 3.9 GB and after
47 minutes at 11 GB), so ``gl-test`` verilates the larger modules as hierarchical blocks
(``dv/gl/hier.vlt``). Each block is verilated once for all its instances:

- the core, and inside it the column, lane, check-node, load stage and RAM
  modules
- the code table, the statistics block and the reorder buffer of the rest of
  the top

Verilator does not match a hierarchical block by an escaped name or by a
name with a double underscore, and it then inlines the module without a
warning. The flow names each module after its instance path
(``\btn_core_col$btn_core.g_col[0].u_col``), so ``gl.mk`` writes a copy of
the netlist with plain module names (``btn_core_col_at_btn_core_g_col_0_u_col``)
for Verilator.

Verilator keeps the whole parsed design (4.0 GB) in memory while its make
runs the blocks, so ``dv/gl/gl.mk`` lets it write the plan only and runs the
blocks after it has exited. Every block run parses the whole netlist again
and takes about 1.9 GB, so the blocks are verilated one at a time. Only the
C++ compile runs in parallel (``GL_JOBS``), at ``-O0`` because the test is
short. This keeps the build below 5 GB.

At Z = 4 the information length K - S ends in half a byte for codes with an
odd number of information columns. The interface keeps every byte that
holds part of the frame on a last beat, because bytes not kept are undefined
and an LLR is used only when every byte it touches is kept. The testbench
therefore rounds the last TKEEP up on the LLR input, the encoder input and
the egress, and checks egress data up to bit K - S only. ``rates`` and
``enc_rates`` pass on the RTL at Z = 4 with two cores
(``make -f dv/top/top.mk toptb-run TOPTB_CONFIG=trx_z4 TOPTB_CORES=2``), and
the Z = 16 lists of both builds pass in ``make toptb-test``.

.. list-table::
   :header-rows: 1

   * - Flow run
     - Distinct modules
     - Cells, one instance of each module
     - Cells in the top
     - Synthesis
   * - ``btn_core`` at Z = 4
     - 11 (40 columns, 32 reads, 32 lanes, 4 checks and the code rows and
       RAM banks share 6 of them)
     - 65,134
     - 247,518 per core
     - 48 s, 0.23 GB
   * - ``btn_trx`` at Z = 4 less its two cores
     - 36
     - 156,316 and 19 macros
     - 229,845 and 45 macros
     - 2 min 20 s, 0.42 GB

The whole top holds 724,881 cells and 45 macros in 46 distinct modules below
the top. The synthesis times were taken beside top-level simulations and
their Verilator builds, at a load of 7 to 9 on eight cores.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Make target
   * - Reset from X, whole TRX top with two cores at Z = 4, Icarus
     - passed. TVALID, TREADY, PREADY, PSLVERR and the interrupt were known
       on each of the 64 cycles after reset, with both TREADY high and the
       rest low. Build 1 min 12 s at 6.7 GB, run 1 min 12 s at 2.7 GB
     - ``make gl-reset``
   * - ``rates`` on the whole TRX top with two cores at Z = 4, Verilator
     - passed, with the same stimulus (40 frames), ROB peak (25) and LLR
       buffer peak (16) as on the RTL. Build from a clean directory 14 min
       7 s at 3.4 GB at most: plan 49 s at 3.4 GB, the blocks and the top
       10 min 55 s at 2.2 GB, C++ compile at -j3 2 min 23 s. The test took
       21 s
     - ``make gl-test``
