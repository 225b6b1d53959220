.. ============================================================================
.. implementation.rst: synthesis and layout of the units
.. ============================================================================

======================================
Gazipur-IFU Implementation
======================================

1 Design
========

Every unit that has a file list is synthesized on its own, from that list,
against the slow corner of the ASAP7 PDK and with the block constraints in
``syn/gz_ifu.sdc``. The clock is 400 MHz (2,500 ps) and every data port has
40 % of the period outside the block for its maximum delay and 5 % for its
minimum delay, so each unit gets the same clock and port budgets that the top
level gets. The RAM wrappers (``gz_ram_sp``, ``gz_ram_1r1w``) are not built on
their own, because they are built inside the units that use them. The
synthesis tool, its version and its script are described in
``tools/README.rst``.

The fakeram7 and fakeregfile macros stay black boxes. Synthesis times their
pins with the Liberty models that come with the PDK platform, and the later
layout places them with their LEF views.

2 Running synthesis
===================

``make synth`` builds every unit, prints a closing table and fails if any
unit does not build or misses the clock. ``make synth-NAME`` builds one unit
(``make synth-gz_dec``), so a unit can be rebuilt while others change. A run
removes the earlier results of its unit. The results of unit NAME are listed
in the following table, all in ``build/synth/NAME``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - File
     - Contents
   * - ``TOP.v``
     - gate netlist, with the macros as instances
   * - ``stages/``
     - inner stages of synthesis, which guide a later equivalence check
   * - ``synth.log``
     - messages of the run and its closing layout estimate
   * - ``report.txt``
     - results, memories, cell usage, the ten worst endpoints and their full
       paths, paths into and out of macros, layout estimate
   * - ``summary.txt``
     - cells, registers, macros, area, worst and total negative slack
   * - ``paths.txt``
     - the ten worst paths: slack, logic depth, start and end point

``make pnr-NAME`` takes the netlist of ``make synth-NAME`` through the stock
OpenROAD-flow-scripts with ``syn/config.mk``, in ``build/synth/NAME/pnr``. It
runs outside CI and stops a layout after ``PNR_TIMEOUT`` seconds (1,800 by
default).

3 Library and corner
====================

The library set follows the ASAP7 platform of OpenROAD-flow-scripts, as
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Setting
   * - Standard cells
     - asap7sc7p5t, RVT, NLDM: AO, INVBUF, OA, SEQ and SIMPLE libraries
   * - Synthesis corner
     - SS, 0.63 V, 100 C (the platform's WC corner)
   * - Layout corners
     - WC for setup and BC (FF, 0.77 V, 25 C) for hold
   * - Macros
     - fakeram7 and fakeregfile, one Liberty corner (TT, 0.7 V, 25 C) each,
       which is used at both layout corners
   * - Cells not used
     - ``*x1p*_ASAP7*``, ``*xp*_ASAP7*``, ``SDF*``, ``ICG*`` (as the platform)
   * - Time unit
     - ps (the macro models in ns are scaled)

4 Settings
==========

Registers keep the polarity of the RTL, because an equivalence check that
matches registers fails on a register that holds its complement.

Register arrays of up to 32,768 bits are built from flip-flops
(``SYNTH_MEMORY_MAX_BITS``). The usual limit is 4,096 bits, but the micro-op
queue (16,944 bits) and the I-cache tags (22,528 bits) are read at several
ports each cycle, which no PDK macro offers. Every array that is built is
listed under "memories" in ``report.txt``.

The reset input is a false path. It is released by the core's reset
synchronizer and its net is unbuffered until placement, so only data pins are
timed before layout.

Timing is given by two figures. The worst slack is a static timing of the
netlist with ideal clocks, wire loads by fan-out and no buffering of large
nets, and it names the start and end point of each path. The layout estimate
adds estimated wires, a clock tree and port buffers, and it is printed for
each unit by ``make synth``. A unit passes when the worst slack is not
negative. The logic depth of a path counts the cells that it passes.

5 Results
=========

The results of each unit are listed in the following table. Every figure was
measured by ``make synth``. Area is the cell area in um2 and includes the
macros, and slack is the setup slack at the slow corner in ps.

.. list-table::
   :header-rows: 1
   :widths: 14 11 11 8 11 11 11 11 12

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area
     - Macro area
     - Worst slack
     - Estimate
     - Result
   * - gz_nextpc
     - 14,628
     - 3,675
     - 0
     - 2,182
     - 0
     - +88.9
     - 0
     - met
   * - gz_ifetch
     - 214,360
     - 43,029
     - 16
     - 55,456
     - 24,279
     - -951.7
     - -689
     - missed
   * - gz_align
     - 25,179
     - 2,844
     - 0
     - 3,138
     - 0
     - -748.2
     - -436
     - missed
   * - gz_dec
     - 9,987
     - 1,272
     - 0
     - 1,167
     - 0
     - -102.0
     - +33
     - missed
   * - gz_uq
     - 89,151
     - 19,878
     - 0
     - 12,486
     - 0
     - -60.6
     - +108
     - missed
   * - gz_ifu
     - 337,936
     - 68,209
     - 16
     - 72,739
     - 24,279
     - -1,746.0
     - -1,362
     - missed

The worst path of each unit is listed in the following table, as measured by
``make synth``. Depth is in cells.

.. list-table::
   :header-rows: 1
   :widths: 14 32 34 8 12

   * - Unit
     - Start point
     - End point
     - Depth
     - Slack
   * - gz_nextpc
     - ``dec_corr_i`` (input)
     - ``fetch_req_o`` (output)
     - 9
     - +88.9
   * - gz_ifetch
     - ``u_queue.head_q``
     - ``u_queue.window_q`` (write)
     - 66
     - -951.7
   * - gz_align
     - ``read_q``
     - ``count_q``
     - 74
     - -748.2
   * - gz_dec
     - ``dec_group_i`` (input)
     - ``uop_q``
     - 28
     - -102.0
   * - gz_uq
     - ``flush_i`` (input)
     - ``count_q``
     - 24
     - -60.6
   * - gz_ifu
     - ``u_align.read_q``
     - ``u_align.count_q``
     - 104
     - -1,746.0

In gz_ifetch the address pins of the I-cache data macros are reached from
the input ``ftq_head_i`` with a slack of -371.9 ps, and in gz_ifu from
``u_ifetch.block_q`` with -356.0 ps, both measured by ``make synth``,
although every SRAM read is meant to start from a register.

6 Layout
========

The layouts of gz_dec and gz_uq were each run once, by ``make pnr-gz_dec``
and ``make pnr-gz_uq``, from the netlists of ``make synth-gz_dec`` and
``make synth-gz_uq``. Their results are listed in the following table. Both
units miss the clock in the synthesis timing and meet it after layout,
because the layout buffers and resizes the paths that synthesis reports
before any repair.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Item
     - gz_dec
     - gz_uq
   * - Run time
     - 1 min 36 s
     - 6 min 47 s
   * - Standard-cell area
     - 1,370 um2
     - 13,873 um2
   * - Utilization
     - 35 %
     - 33 %
   * - Detailed-route DRC violations
     - 0
     - 0
   * - Worst setup slack, WC
     - +219.4 ps
     - +292.9 ps
   * - Worst hold slack, BC
     - +36.8 ps
     - +35.3 ps
   * - Slew, capacitance and fan-out violations
     - 0
     - 0

7 Not run
=========

The following steps were not run, and no figure above rests on them.

- An equivalence check of any netlist against its RTL, synthesized or routed.
- Layout of gz_nextpc, gz_ifetch, gz_align and gz_ifu.
- A second layout run of any unit, so run-to-run spread is not known.
- Simulation of a synthesized netlist, from X or in a top-level test.
- Timing at the fast corner before layout, since synthesis times setup at
  one corner only.
