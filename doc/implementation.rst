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

The summary also holds ``estimate_ps``, the slack of the closing layout
estimate with its sign, and a run whose estimate cannot be read fails.
``SYNTH_SEED`` draws the gates anew (0 is the default draw), and
``make synth-spread-NAME`` builds the unit with each seed of ``SPREAD_SEEDS``
(0, 1 and 2) in ``build/synth/spread/NAME/seed_N`` and prints the range of
worst slack, estimate and cell count over these draws (section 4.1).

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

4.1 Reproducibility
-------------------

Synthesis gives the same netlist, byte for byte, from the same sources and
settings. Two runs of ``make synth-gz_dec`` wrote netlists with the same
SHA-256 sum, and ``make synth-gz_btb`` on the current RTL repeated the cell
count, worst slack and estimate of section 5.1 exactly, as the draw of
seed 0 of ``make synth-spread-gz_align`` did for gz_align. The tool's manual states that the thread
count does not change the result.

Figures still move by 100 to 170 ps between runs on small edits, for two
reasons found here. First, the synthesis tool draws its gates in an order
that follows the text, so any edit draws many cells anew, much as another
seed does. Second, the worst slack of ``report.txt`` is timed with ideal
clocks and wires by fan-out on the nets as synthesis leaves them, and
synthesis builds no buffer trees for wide nets, which it leaves to the
layout. The worst path of ``make synth-gz_ifu`` (section 5.2) passes six
nets of 27 to 63 loads, each driven by a cell of size 1 or 2, which take
917 of its 2,652 ps. Which nets are left so changes with every draw, and the
layout buffers and resizes all of them.

For that reason every synthesis figure that a claim rests on is given with
its spread over three seeds, measured by ``make synth-spread-NAME``, and a
timing claim is made only from the layout. The spreads measured are listed
in the following table, with the worst slack and the layout estimate of
seeds 0, 1 and 2 in ps.

.. list-table::
   :header-rows: 1
   :widths: 14 16 26 22 22

   * - Unit
     - Cells, seed 0
     - Worst slack
     - Estimate
     - Range of worst slack
   * - gz_dec
     - 10,471
     - +29.4, +74.9, +59.7
     - +24, +3, +32
     - 45.5
   * - gz_align
     - 27,278
     - -13.2, -35.1, -37.0
     - 0, +7, +3
     - 23.8
   * - gz_nextpc
     - 106,556
     - -13.3, -35.0, +23.3
     - +45, +26, +42
     - 58.3
   * - gz_ifu
     - 1,074,273
     - -165.6, -1,052.7, -133.7
     - +23, +30, +2
     - 919

gz_align misses the clock by this figure in every draw, and gz_nextpc in two
of three, while the layout estimates of both are met in every draw. Seed 0
of gz_ifu is the run of section 5.2, taken over as the same settings give
the same netlist. In the draw of seed 1 a single full adder of size 1
drives a net of 10 loads and 46 fF, which takes 1,307 ps of the worst path,
while the estimate of that draw, with the buffers that the layout adds, is
met with 30 ps to spare.

5 Results
=========

The results of each unit are listed in the following table. Every figure was
measured by ``make synth``. Area is the cell area in um2 and includes the
macros, slack is the setup slack at the slow corner in ps with ideal clocks
and fan-out wires, and the estimate is the tool's own layout estimate (wires,
clock tree, buffers at the ports) of the spare time at the worst path.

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
     - 14,515
     - 3,753
     - 0
     - 2,182
     - 0
     - +241.5
     - +22
     - met
   * - gz_ifetch
     - 213,574
     - 43,051
     - 16
     - 55,382
     - 24,279
     - +170.1
     - +5
     - met
   * - gz_align
     - 27,307
     - 3,934
     - 0
     - 3,780
     - 0
     - +11.0
     - -3
     - met
   * - gz_dec
     - 11,571
     - 1,277
     - 0
     - 1,320
     - 0
     - +20.7
     - +60
     - met
   * - gz_uq
     - 89,141
     - 19,878
     - 0
     - 12,482
     - 0
     - +286.6
     - +113
     - met
   * - gz_ifu
     - 332,978
     - 68,240
     - 16
     - 72,924
     - 24,279
     - -68.5
     - +22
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
     - ``u_redirect_arb.redirect_valid_o``
     - ``u_ftq.block_q``
     - 19
     - +241.5
   * - gz_ifetch
     - ``fetch_req_i`` (input)
     - ``next_q``
     - 24
     - +170.1
   * - gz_align
     - ``flush_i`` (input)
     - ``corr_q``
     - 14
     - +11.0
   * - gz_dec
     - ``dec_group_i`` (input)
     - ``uop_q``
     - 20
     - +20.7
   * - gz_uq
     - ``flush_i`` (input)
     - ``uop_o`` (output)
     - 2
     - +286.6
   * - gz_ifu
     - ``u_ifetch.u_miss.install_id_q``
     - ``u_ifetch.u_miss.probe_hit_q``
     - 35
     - -68.5

The whole design misses the clock on exactly one endpoint (total negative
slack equal to the worst slack), a path from the fill-install register to the
probe-hit register of the miss entries. The same path meets the clock when
the fetch unit is built alone, and its slack moved by about 130 ps between
runs with unrelated changes elsewhere, so it is sensitive to the tool's
choices. The first synthesis of the units, before the timing rework, missed
the clock by up to 1,746 ps (gz_ifu) in the aligner and the fetch queue. The
aligner has only 11 ps of margin alone, and its layout estimate misses by
3 ps.

5.1 Integrated design
---------------------

The table above was measured before the predictors, the micro-op cache, the
taint map and the guard were added. The later runs of ``make synth-NAME`` are
listed in the following table, each on the RTL of its unit after the timing
work on the integrated design. The layout estimate is the closing line of
``synth.log``.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 42

   * - Unit
     - Cells
     - Worst slack
     - Estimate
     - Note
   * - gz_ifu
     - 1,075,134
     - -156.9
     - +11
     - 131 macros, 273,438 um2; 121 failing endpoints, total -7,372 ps;
       from the registered restart index of gz_nextpc through the FTQ full
       test and the allocate decision into the F0 and F1 registers of the
       fetch unit, and on the held block's loop through the ITLB; missed
   * - gz_btb
     - 43,326
     - +193.1
     - +109
     - 56 macros
   * - gz_tage
     - 38,035
     - +103.9
     - +1
     - port-to-port path from the history update to the answer
   * - gz_ras
     - 28,605
     - +40.7
     - -16
     - port-to-port path from the repair top to the top value
   * - gz_nextpc
     - 106,369
     - +8.6
     - +28
     - BTB answer through the P2 select into the P3 next PC
   * - gz_ifetch
     - 251,619
     - +147.6
     - +23
     - held block into the F1 page number
   * - gz_uopc
     - 327,615
     - +157.3
     - -10
     - port-to-port path from the flush to the ready
   * - gz_merge
     - 62,137
     - +33.1
     - -23
     - port-to-port path from the decode input to its ready
   * - gz_taint
     - 93,877
     - +149.8
     - +176
     -
   * - gz_dec
     - 10,431
     - +18.4
     - +19
     -
   * - gz_align
     - 27,278
     - -13.2
     - 0
     - carry record into the correction register; missed
   * - gz_guard
     - 26,502
     - +214.0
     - +83
     -
   * - gz_uq
     - 89,141
     - +286.6
     - +113
     -

The first run of the whole design in this round gave -248.7 ps over 1,720
endpoints (total -70,382 ps), from the redirect register of gz_nextpc into
the F0 block register, the ITLB and the tag read address of the fetch unit,
and from the taint record into its checkpoints. The next restart is now
worked out a cycle ahead and registered, the fetch unit's paths from the
request were shortened, the merge bundle comes from registers, and the micro-op
cache's F1 pick and F2 hit check were split. Runs of the same logic differ by
100 to 170 ps, because high-fanout selects are timed before buffering, so a
margin below that is not a result to rely on.

5.2 Current RTL
---------------

``make synth-gz_ifu`` on the RTL of this round gave the figures of the
following table, in 16 min 40 s of wall time under a load of 15 to 100 with
four threads (493 s of CPU time, 6.7 GB at most).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells, registers, macros
     - 1,074,273, 212,039, 131
   * - Area, macro area (um2)
     - 273,623, 120,096
   * - Worst slack, total negative slack
     - -165.6 ps, -37,843 ps
   * - Layout estimate
     - met with 23 ps to spare
   * - Worst path
     - ``u_nextpc.back_q`` to ``u_ras.value_q[179]``, 37 cells

5.3 Units after the latest changes
----------------------------------

The units changed by the micro-op cache rework, the branch length, the replay
slots, the fetch and training fixes and the restart registers were each
synthesized alone on the RTL of their own change, before the changes were
merged, with the results of the following table. A unit changed by two of
them was not run again after the merge.

.. list-table::
   :header-rows: 1
   :widths: 16 22 14 48

   * - Unit
     - Change
     - Worst slack
     - Note
   * - gz_uopc
     - micro-op cache rework
     - -261.8
     - 473,324 cells, estimate +26; F1 set and tag registers through the
       four-line column checks into F2; missed
   * - gz_merge
     - micro-op cache rework
     - +79.5
     - estimate -17 on a port-to-port path
   * - gz_nextpc
     - restart registers
     - +10.4
     - estimate +14; +33.8 with the branch length instead
   * - gz_btb
     - branch length
     - +214.3
     - estimate +63; +156.2 and +33 with the per-way write instead
   * - gz_tage
     - training hold
     - +93.0
     - estimate +9
   * - gz_ifetch
     - held-block match
     - +219.4
     - estimate -15 on ``ftq_head_i`` to ``fetch_info_o``; +193.7 with the
       dead queue windows instead
   * - gz_align
     - passed blocks
     - +61.1
     - estimate +8; -2.8 with the branch length instead
   * - gz_dec
     - passed blocks
     - +62.3
     - estimate +3
   * - gz_taint
     - replay slots
     - +11.9
     - estimate +131
   * - gz_guard
     - replay
     - +372.1
     - estimate +86

5.4 Micro-op cache path
-----------------------

The micro-op cache path is made of gz_uopc and gz_merge. The F2 join keeps
the stored form of the micro-ops (``gz_cuop_t``), and the packet queue holds
it with the FTQ index, the 64-byte line, the predicted target and the lane
flags once a packet. The micro-ops are rebuilt at the queue output. The queue
body of 8 x 1,706 bits needs one read and one write a cycle, so it goes
through ``gz_ram_1r1w`` into 27 register-file macros (fakeregfile 64x64),
with a write register and a copy of one packet in flops. gz_merge still joins
full micro-ops, because the decode path delivers them in that form.

The cells of each submodule were read from the cell usage of ``make
synth-gz_uopc SYNTH_HIER=1``, which keeps every module with its borders, so
its total is 1 to 4 % above that of the flat build. A submodule includes its
RAM wrappers and macros, and gz_uopc stands for the logic of the top module
alone. Both builds were run at seed 0, on the tree before the change and on
this build, with the results of the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Submodule
     - Before
     - After
     - Change
   * - gz_uopc_store
     - 239,771
     - 238,693
     - -1,078
   * - gz_uopc_build
     - 75,788
     - 75,046
     - -742
   * - gz_uopc_queue
     - 73,038
     - 16,427
     - -56,611
   * - gz_uopc_lookup
     - 55,206
     - 55,716
     - +510
   * - gz_uopc_join
     - 22,575
     - 18,638
     - -3,937
   * - gz_uopc
     - 21,985
     - 22,496
     - +511
   * - gz_uopc_corr
     - 1,199
     - 1,201
     - +2
   * - gz_uopc_steer
     - 1,076
     - 1,069
     - -7
   * - Total, hierarchy kept
     - 490,638
     - 429,286
     - -61,352

The figures of the flat builds (``make synth-gz_uopc``, ``make
synth-gz_merge``) are listed in the following table. gz_merge has no
submodules.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Before
     - After
   * - gz_uopc cells, flip-flops
     - 470,335, 108,847
     - 424,615, 92,092
   * - gz_uopc area, macro area (um2)
     - 143,878, 72,836
     - 141,206, 79,027
   * - gz_uopc worst slack, total negative slack
     - -290.3 ps, -57,140 ps
     - -260.3 ps, -2,465 ps
   * - gz_uopc layout estimate
     - -65 ps
     - +11 ps
   * - gz_merge cells, flip-flops
     - 62,182, 8,762
     - 62,368, 8,773
   * - gz_merge worst slack
     - +79.5 ps
     - +44.8 ps
   * - gz_merge layout estimate
     - -17 ps
     - -29 ps

The worst path of gz_uopc runs, before and after, from a tag register of the
store through the column checks of the lookup to the F2 register (41 cells
after). gz_uopc therefore still misses the clock in synthesis, while its
layout estimate is met. The worst path of gz_merge runs from the FTQ index of
a decoded lane at ``dec_bundle_i`` to ``dec_bundle_ready_o``, and its layout
estimate misses the clock by 29 ps on that port-to-port path. The area of
gz_uopc falls less than its cells, because the 27 macros take 6,192 um2.

The first queue with macros wrote the array from the packet of F2 and
compared its slots behind the late pop. Synthesis leaves the nets that drive
the 27 macro pins unbuffered, and those builds gave -3,977 ps, -1,160 ps,
-449 ps and -612 ps on paths through those nets. The write register, the
registered tail and the slot compares registered at the push removed every
queue path from the ten worst.

The throughput figures of ``top_uopc_ipc_*`` (336 figures over all kernels)
and the restart of ``top_uopc_mispredict_latency`` (8 cycles) are equal
before and after the change, kernel by kernel.

6 Layout
========

6.1 Flow and reports
--------------------

``make pnr-NAME`` takes the netlist of ``make synth-NAME`` through the stock
OpenROAD-flow-scripts on the ASAP7 platform with the settings of
``syn/config.mk`` and the constraints of ``syn/gz_ifu.sdc``, the same for
every unit and for the whole design, in ``build/synth/NAME/pnr``. The
fakeram7 and fakeregfile macros are placed by the flow's macro placer with
their LEF views. Setup is timed at WC and hold at both WC and BC. The run
stops after ``PNR_TIMEOUT`` seconds (3,600 by default) and fails.
``PNR_RESUME=1`` goes on from the last finished stage, and
``PNR_FLOW_ARGS`` passes further flow settings.

Whether the flow finished or not, ``make pnr-report-NAME`` then times the
latest finished stage with ``syn/pnr_report.tcl``, with extracted
parasitics where the flow wrote them and placement estimates otherwise, and
``syn/pnr_summary.py`` reads the result. The figures are listed in the
following table. A missing report, a report without a timed path and a line
that is not parsed fail the target with exit 2. A layout that stopped before
the end, a negative setup slack at WC, a negative hold slack at either
corner, an unrouted net or a router DRC violation fail it with exit 1.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Source
   * - Stage, parasitics
     - the latest stage of 6_final, 5_route, 5_1_grt, 4_cts, 3_place,
       3_4_place_resized, 3_3_place_gp, 3_2_place_iop and 2_floorplan whose
       database exists
   * - Setup and hold slack
     - worst of each check at each corner, with the ten worst paths
       (start, end, slack, cells passed)
   * - Cells, macros, area
     - every instance but fillers, macros apart; cell and macro area in
       um2
   * - Utilization
     - cell and macro area over the core area
   * - Unrouted nets
     - signal nets of two or more pins without a wire
   * - DRC violations
     - the violations in the router's report ``5_route_drc.rpt``

6.2 Results
-----------

The runs of this round are listed in the following table, each by
``make pnr-NAME`` on the current RTL, on the shared 8-core machine under a
load of 60 to 110. Slack is in ps.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Item
     - gz_dec
     - gz_btb
     - gz_ifu
   * - Cells after synthesis
     - 10,471
     - 43,326
     - 1,074,273
   * - Stage reached
     - 6_final
     - 6_final, final report failed
     - 3_4_place_resized
   * - Flow time
     - 8 min 38 s
     - 25 min 3 s
     - 31 min, then 34 min (two attempts, both stopped)
   * - Parasitics
     - extracted
     - placement estimate (extraction refused the layout's shorts)
     - placement estimate, ideal clocks (before the clock tree)
   * - Setup slack, WC
     - +403.8
     - +254.0
     - -1,171.0
   * - Hold slack, WC
     - +40.2
     - +6.8
     - +63.2 (ideal clocks)
   * - Hold slack, BC
     - +36.4
     - +22.4
     - +25.2 (ideal clocks)
   * - Cells, macros
     - 13,906, 0
     - 75,766, 56
     - 1,261,414, 131
   * - Cell area, macro area (um2)
     - 1,485, 0
     - 8,094, 19,101
     - 164,636, 123,056
   * - Utilization
     - 35.8 %
     - 32.6 %
     - 31.2 %
   * - Unrouted nets, DRC violations
     - 0, 0
     - 0, 1,146
     - not routed
   * - Result
     - met
     - missed: DRC
     - missed: stopped in placement, setup -1,171.0 ps

The worst setup path of gz_dec runs from the input ``dec_bundle_ready_i`` to
the output ``dec_group_ready_o`` (3 cells). That of gz_btb runs from
``req_i[70]`` to ``u_ind.p1_tag_q[5]`` (40 cells), and its worst hold path
at WC from a read data pin of a 256x32 BTB macro into ``p2_slot_q[323]``.
The router left 1,146 violations in gz_btb, whose 56 macros fill 70 % of
its placed area, and the extraction of the final report refused the 104
shorts among them, so its timing is a placement estimate.

The whole design did not finish layout on the shared machine, whose 24 GB
of memory other work also used. The first attempt, with the flow's
timing- and routability-driven global placement, took 379 s for the
floorplan and 570 s for the macro placement of the 131 macros, and was
ended by the system's memory limit after 461 s of global placement at
7.6 GB. The second attempt went on from the placed pins
(``PNR_RESUME=1``) with ``GPL_TIMING_DRIVEN=0`` and
``GPL_ROUTABILITY_DRIVEN=0`` in ``PNR_FLOW_ARGS``. Global placement took
972 s and the repair of slew, capacitance and fan-out 728 s, and the run was
ended by the memory limit again at the end of detailed placement, whose
report gave a worst setup slack of -1,144.5 ps before the database was
written. The figures of the table are those of the last stage written,
after global placement and repair, with ideal clocks and before the flow's
timing repair, so they are no layout result. Its worst setup path runs from
the input ``mistaint_i[8]`` into ``u_nextpc.back_pc_q[40]`` (33 cells), and
the next ones from the F1 register of the micro-op cache into its F2
register (48 to 56 cells).

The earlier layouts of gz_dec and gz_uq, of the RTL before the timing
rework, met the clock with +219.4 ps and +292.9 ps at WC and hold with
+36.8 ps and +35.3 ps at BC, with no DRC violation.

7 Equivalence
=============

``make equiv-NAME`` proves the netlist of ``make synth-NAME`` against the
RTL, guided by the inner stages of synthesis, with the macros compared at
their pins, and then the routed netlist of ``make pnr-NAME`` against the
synthesized one, register by register. Only a proof passes. A difference, a
proof left open within ``EQ_BUDGET`` seconds (3,600 by default) and a
missing routed netlist fail the target. The results are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Unit
     - RTL against netlist
     - Netlist against layout
   * - gz_dec
     - equivalent, 59 s
     - equivalent, 5 s
   * - gz_btb
     - equivalent, 116 s, 56 macros at their pins
     - equivalent, 22 s, registers paired, 56 macros at their pins
   * - gz_ifu
     - failed: no answer within 1,800 s (``EQ_BUDGET=1800``, exit 2)
     - not run, no routed netlist

The inner stages of synthesis instantiate the macros without declaring
them, so the checker reads none of them as hints in a unit with macros, and
says so in its log. The proofs of gz_btb passed without them, and that of
gz_ifu ran out of its budget without them, which counts as a failure. A
proof of gz_ifu unit by unit, or with stages that declare the macros, was
not tried.

8 Gate-level run
================

``make gatesim`` runs a top-level test on the netlist of
``make synth-gz_ifu`` from unknown values in every flop and macro word, as
described in the Verification Plan, section 13. On the current netlist
(1,074,273 cells) the test ``ecall_roundtrip`` passed: reset brought every
control output to a known value at the first clock edge, no unknown value
reached an output in 959 cycles, and the 151 micro-ops committed matched
the reference model.

9 Not run
=========

The following steps were not run, and no figure above rests on them.

- A layout of gz_ifu past its global placement and resizing, so the whole
  design has no clock tree, no routed netlist, no timing after repair and
  no proof of its layout.
- A reduced-size layout of the whole design. A configuration with smaller
  arrays, set through the ``Cfg`` parameter of gz_ifu in a wrapper of its
  own with the same ``syn/config.mk`` and ``syn/gz_ifu.sdc``, was not
  built.
- Layouts of the units other than gz_dec and gz_btb on the current RTL.
- A second layout run of any unit, so run-to-run spread of the layout is
  not known.
- Timing at the fast corner before layout, since synthesis times setup at
  one corner only.
