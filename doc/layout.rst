Layout and gate level
=====================

We run the stock OpenROAD flow on ASAP7 with one ``config.mk`` and one SDC
per design, kept in ``syn/pnr/core`` and ``syn/pnr/top``. The flow reads the
RTL with the slang front end, maps the RAM wrappers onto the platform's
``fakeram7`` and ``fakeregfile`` macros, and times the WC (slow) and BC
(fast) corners. The top's config also lays out a single unit of the top
(``PNR_UNIT``) with the parameters that the top gives it, so every unit runs
from the same config and SDC.

Constraints
-----------

Both SDC files give the 2.5 ns clock on ``i_clk`` and the same port timing.
Every other port carries a minimum and a maximum external delay, and this
includes the reset and the APB and AXI-Stream ports.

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

The port delays count from the clock at a register of the design
(``-reference_pin``), not from the clock's source. The registers on the far
side of each port sit on the same clock tree, so they see the same insertion
delay. The first layout of the LLR buffer counted from the source. Its
inputs drive the write data of the RAM macros directly, and 2,517 endpoints
missed hold after the clock tree was built. The flow stopped at its limit of
2,200 hold buffers (RSZ-0060) with -202 ps left.

There are no timing exceptions.

Size of the runs
----------------

About 30,000 cells have been seen to route in an hour here, and a block past
40,000 cells may be laid out at a reduced size or unit by unit. We sized the
designs with the flow's own synthesis before any layout. The core is far
past the limit even at Z = 4, the smallest size we build and test, so neither
the core nor the top can be laid out whole or at a reduced size. The layout
runs unit by unit instead.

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
   * - ``btn_lbuf`` (TRX) at Z = 16
     - 6,122 and 20 ``fakeregfile_64x64``
     - 1,073
     - 5,410
     - 1 min

The synthesis times were measured while the machine ran about 24 jobs on
eight cores, so each job had about a third of a core. The Z = 16 core run
was stopped to free the machine. Its size follows from the Z = 4 run, which
maps about 1.1 cells per generic gate.

Running
-------

.. list-table::
   :header-rows: 1

   * - Make target
     - What it runs
   * - ``make pnr``
     - the layout of each unit in ``PNR_UNITS`` (``btn_lbuf`` for now) at
       ``PNR_Z`` = 16 in the TRX build, then ``syn/pnr/report.tcl`` on it
   * - ``make pnr-core PNR_Z=4``
     - the whole core, for a machine that can route it
   * - ``make pnr-size PNR_Z=16``
     - synthesis only of the core and of the rest of the top
   * - ``make gl``
     - ``gl-reset`` and ``gl-test`` (below)

``syn/pnr/report.tcl`` runs in OpenROAD inside the flow's environment
(``make run``). It loads the final database and its SPEF, prints the worst
setup and hold slack at each corner, and then the cell and macro count, the
area, the number of unrouted nets and the router's DRC count from
``5_route_drc.rpt``. It fails on a missing file, a corner without paths, a
DRC line it cannot parse, a negative slack, an unrouted net or a DRC
violation. The flow runs with ``NUM_CORES=4`` (``PNR_JOBS``).

Gate level
----------

Two checks run on netlists from the flow's synthesis:

- ``gl-reset`` puts the TRX top with two cores together from the synthesis
  of the core and of the rest of the top, at ``GL_Z`` (4, because the core's
  synthesis at Z = 16 did not finish here). It runs
  ``dv/gl/btn_gl_reset_tb.sv`` in Icarus with the platform's RVT cell models,
  ``empty.v`` and the macro models of ``rtl/macros``. Every register starts
  unknown. The inputs are held idle through 16 reset cycles, and for 64
  cycles after reset the bench checks that TVALID and TREADY of every port,
  PREADY, PSLVERR and the interrupt are known.
- ``gl-test`` runs the top-level testbench in Verilator on the TRX top with
  two cores at Z = 16, with the LLR buffer taken from its synthesized netlist
  and the rest from the RTL. The test is ``rates`` (``GL_TESTS``). Verilator
  cannot read the platform's flop models, which are UDP tables, so Yosys
  writes flop models from the SS Liberty file in their place. The assertions
  bound into the RTL are left out, because they name the buffer's internal
  signals.

The flow writes the RTL parameters on each black-box core of the rest of
the top. Icarus refuses them on the core's netlist, so ``gl-reset`` cuts
them from the two instances with ``sed``. OpenSTA refuses them as well
(STA-0171), so the flow's synthesis of the rest of the top stops after the
netlist is written, and a layout of the top with its cores as macros would
need the cores as Liberty cells instead.

The whole two-core top at Z = 16 would be well over a million cells, which
does not fit a Verilator build here. At Z = 4 ``rates`` fails on the RTL as
well (``make -f dv/top/top.mk toptb-run TOPTB_CONFIG=trx_z4 TOPTB_CORES=2``),
because TKEEP rounds up a last partial byte there. This is why ``gl-test``
mixes the netlist of one unit with the RTL.

Results
-------

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Make target
   * - Reset from X, TRX top with two cores at Z = 4 (netlist of 572,348
       cells and 45 macros), Icarus
     - passed. TVALID, TREADY, PREADY, PSLVERR and the interrupt were known
       on each of the 64 cycles after reset, with both TREADY high and the
       rest low. Build and run 7 min, 5.4 GB
     - ``make gl-reset``
   * - ``rates`` on the TRX top with two cores at Z = 16, LLR buffer from its
       synthesized netlist, Verilator
     - passed, 40 frames checked. Build 13 min 19 s on two threads, run
       33 s
     - ``make gl-test``
   * - Layout of ``btn_lbuf`` (TRX) at Z = 16
     - not finished. The first run stopped in CTS at the limit of 2,200 hold
       buffers (2,517 endpoints, -202 ps at the macros' write data). The
       second, with the port delays counted from a register's clock, passed
       CTS with 1,651 hold buffers and a worst setup slack of 1,101.7 ps, but
       placement ended with a weighted routing congestion of 1.83 and global
       routing was still in its overflow iterations when this was written
     - ``make pnr``
