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
``syn/gz_ifu.sdc``. The clock is 400 MHz (2,500 ps) and every input but the
clock, the reset ``rst_ni`` included, and every output has 40 % of the period
outside the block for its maximum delay and 5 % for its minimum delay, so
each unit gets the same clock and port budgets that the top level gets. The
RAM wrappers (``gz_ram_sp``, ``gz_ram_1r1w``) are not built on
their own, because they are built inside the units that use them. The
synthesis tool, its version and its script are described in
``tools/README.rst``.

The fakeram7 and fakeregfile macros stay black boxes. Synthesis times their
pins with the Liberty models that come with the PDK platform, and the later
layout places them with their LEF views.

The reset ``rst_ni`` asserts asynchronously and is timed as an input. Its
release is checked by recovery and removal at the asynchronous reset pins of
the registers, and the outputs and RAM requests that it qualifies (the ready
outputs, among them ``csr_req_ready_o`` and ``snoop_ready_o``, which equal
``rst_ni``, and the fill-buffer RAM request) are timed as data paths from
it. The layout buffers the reset net like any other.

A unit that is laid out alone keeps the port budgets above on every port.
Between two units of gz_ifu a path from a register of one unit to a register
of the next is therefore allowed 40 % of the period in each unit, and hold
between units is not checked by the layout of a unit. The netlist of the
whole design is timed at both corners by ``make timing-gz_ifu`` for these
paths (section 6.5).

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

``SIZE=reduced`` builds the reduced configuration of section 6.1 instead of
the product (``make SIZE=reduced synth-gz_btb``), with its results in
``build/synth_reduced/NAME``. The define ``GZ_CFG_REDUCED`` selects it in
``rtl/gz_pkg.sv``, so no unit is edited.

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

The reset input is timed in synthesis as in the layout. Synthesis builds no
buffer tree for the reset net and times no hold or removal, and in a unit
alone it times recovery from an ideal driver at ``rst_ni``, so the delay of
the reset net is not in its worst slack. Its layout estimate does buffer the
net. The figures of the reset that a claim rests on are those of the layout
(section 6.4).

Timing is given by two figures. The worst slack is a static timing of the
netlist with ideal clocks, wire loads by fan-out and no buffering of large
nets, and it names the start and end point of each path. The layout estimate
adds estimated wires, a clock tree and port buffers, and it is printed for
each unit by ``make synth``. A unit passes when the worst slack is not
negative. The logic depth of a path counts the cells that it passes.

4.1 Reproducibility
-------------------

Synthesis gives the same netlist, byte for byte, from the same sources and
settings, at any thread count (``tools/README.rst``, section 3). ``make
synth-gz_btb`` on commit 1337a71 repeated the cell count, worst slack and
estimate of section 5.1 exactly, as the draw of seed 0 of ``make
synth-spread-gz_align`` did for gz_align.

Figures move by 100 to 170 ps between runs on small edits, for two reasons.
First, the synthesis tool draws its gates in an order
that follows the text, so any edit draws many cells anew, much as another
seed does. Second, the worst slack of ``report.txt`` is timed with ideal
clocks and wires by fan-out on the nets as synthesis leaves them, and
synthesis builds no buffer trees for wide nets, which it leaves to the
layout. The worst path of one build of ``make synth-gz_ifu`` passes six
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
of gz_ifu was built on an earlier RTL than seeds 1 and 2. In the draw of
seed 1 a
single full adder of size 1 drives a net of 10 loads and 46 fF, which takes
1,307 ps of the worst path, while the estimate of that draw, with the
buffers that the layout adds, is met with 30 ps to spare.

5 Synthesis results
===================

Every unit and the whole design were built on the RTL of commit 388fb9f
with ``rst_ni`` timed, with the figures of section 5.7. Sections 5.1 to 5.6
give the figures of earlier builds, each with the commit that it was
measured on.

5.1 Product size
----------------

The units at the product configuration gave the figures of the following
table, each by ``make synth-NAME`` with four threads. gz_guard, gz_align and
gz_merge were built on commit 634bcf5 and the other units on commit 73935e8,
which differ only in the reduced configuration and the flow scripts. gz_btb
was built again on commit 1337a71, with three threads, after the RAM wrapper
took 64-deep register files. Area is the cell area in um2 and includes the
macros, slack is the setup slack at the slow corner in ps with ideal clocks
and fan-out wires, and the estimate is the synthesis tool's own layout
estimate (wires, clock tree, buffers at the ports) of the spare time at the
worst path.

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 8 11 11 11 10 11

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area
     - Macro area
     - Worst slack
     - Estimate
     - Result
   * - gz_guard
     - 26,440
     - 5,720
     - 0
     - 3,854
     - 0
     - +372.1
     - +86
     - met
   * - gz_align
     - 28,729
     - 3,944
     - 0
     - 3,950
     - 0
     - -60.2
     - -25
     - missed
   * - gz_btb
     - 43,914
     - 6,737
     - 64
     - 26,200
     - 20,180
     - +14.0
     - +25
     - met
   * - gz_merge
     - 62,182
     - 8,762
     - 0
     - 8,662
     - 0
     - +79.5
     - -17
     - met
   * - gz_taint
     - 97,568
     - 11,320
     - 0
     - 12,658
     - 0
     - +11.9
     - +131
     - met
   * - gz_nextpc
     - 111,275
     - 26,291
     - 0
     - 16,413
     - 0
     - -128.2
     - +7
     - missed
   * - gz_uopc
     - 470,335
     - 108,847
     - 48
     - 143,878
     - 72,836
     - -290.3
     - -65
     - missed

The units that miss the clock in synthesis have the worst paths of the
following table, as measured by the same runs. Depth is in cells.

.. list-table::
   :header-rows: 1
   :widths: 14 32 34 8 12

   * - Unit
     - Start point
     - End point
     - Depth
     - Slack
   * - gz_align
     - ``window_i[146]`` (input)
     - ``slot_q[2][165]``
     - 21
     - -60.2
   * - gz_nextpc
     - ``uopc_corr_i[140]`` (input)
     - ``u_ftq.restart_meta_q[71]``
     - 23
     - -128.2
   * - gz_uopc
     - ``u_store.g_bank[1].g_way[4].u_tag`` read data
     - ``f2_q[3977]``
     - 36
     - -290.3

gz_align met the clock after layout (section 6.4), as the worst slack of
synthesis is taken before the layout buffers its wide nets (section 4.1).

5.2 Reduced size
----------------

The units that are laid out at the reduced configuration of section 6.1
gave the figures of the following table, each by
``make SIZE=reduced synth-NAME`` with four threads on commit a8b8827
(gz_btb on commit 73935e8). gz_merge and gz_taint use no field that the
reduced configuration changes, so their netlists equal those of the product.

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 8 11 11 11 10 11

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area
     - Macro area
     - Worst slack
     - Estimate
     - Result
   * - gz_btb
     - 37,767
     - 5,387
     - 50
     - 22,088
     - 16,970
     - +527.5
     - +67
     - met
   * - gz_merge
     - 62,182
     - 8,762
     - 0
     - 8,662
     - 0
     - +79.5
     - -17
     - met
   * - gz_taint
     - 97,568
     - 11,320
     - 0
     - 12,658
     - 0
     - +11.9
     - +131
     - met
   * - gz_nextpc
     - 90,799
     - 22,650
     - 0
     - 13,582
     - 0
     - -29.4
     - +59
     - missed
   * - gz_uopc
     - 470,335
     - 108,847
     - 48
     - 143,878
     - 72,836
     - -290.3
     - -65
     - missed

5.4 Micro-op cache path
-----------------------

The micro-op cache path is made of gz_uopc and gz_merge. The F2 join keeps
the stored form of the micro-ops (``gz_cuop_t``), and the packet queue holds
it with the FTQ index, the 64-byte line, the predicted target and the lane
flags once a packet. The micro-ops are rebuilt at the queue output. The queue
body of 8 x 1,706 bits needs one read and one write a cycle, so it goes
through ``gz_ram_1r1w`` into 27 register-file macros (fakeregfile 64x64),
with a write register and a copy of one packet in flops. gz_merge joins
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
after). gz_uopc therefore misses the clock in synthesis, while its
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

5.5 Merged design
-----------------

After an earlier set of design changes was merged, and before the last two
fixes of gz_nextpc (the kept entry of a cut and the held kill of a full
queue), ``make synth`` built every unit and the whole design at the product
size once more, with the figures of the following table. Columns are as in
section 5.1. The layouts of section 6 and the proofs of
section 7 were made on the RTL before these changes and were not run again,
except where section 6.4 and section 7 say otherwise.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Unit
     - Cells
     - Area
     - Slack
     - Estimate
   * - gz_align
     - 28,620
     - 3,925
     - +37.1
     - +14
   * - gz_btb
     - 44,155
     - 24,722
     - +171.6
     - +77
   * - gz_guard
     - 26,452
     - 3,865
     - +143.6
     - +91
   * - gz_merge
     - 70,646
     - 9,328
     - -12.1
     - -89
   * - gz_nextpc
     - 113,388
     - 16,746
     - -31.1
     - +50
   * - gz_taint
     - 95,446
     - 12,308
     - +62.3
     - +107
   * - gz_uopc
     - 499,762
     - 153,316
     - -372.5
     - -229

The worst paths of the units that miss the clock are given in the
known-issues list, section 1.3. The micro-op cache grew by the whole-tag
compare of its already-valid check and the next-page hit check.

5.6 Timing changes after the merge
----------------------------------

The paths of section 5.5 were cut in the RTL as follows, without a change of
the clock or the constraints, and with the mispredict latencies of 8 and 11
cycles kept (``top_uopc_mispredict_latency``, ``top_mispredict_latency``).

- The indirect predictor reads its confidence counters and valid bits at
  P1, at an index hashed again from the registered PC bits and path
  history, and delays their writes by one cycle, so a lookup sees the same
  state as a read at P0 would. The P0 hash drives only the entry macro
  addresses,
  through a gate with the lookup valid.
- The history update of gz_nextpc takes its history and step selects from
  copies of the restart flags, apart from the copies behind its valid and
  restore flags, and does not gate those fields by the valid flag.
- The micro-op cache lookup takes line D two steps from line B, which drops
  the third power of the follow relation, and finds the packet count and the
  last delivered micro-op from the runs of delivered slots of each line
  instead of an adder.
- The correction register of gz_nextpc takes each source by its own product
  of the age compares, so the selects of the FTQ read ahead do not wait for
  a choice between the sources.

The units built again gave the figures of the following table, each at seed
0, with the slack of section 5.5 for comparison. Slack and estimate are in
ps, and the commit is the one the figure was taken on.

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 12 11 11 22

   * - Unit
     - Run
     - Commit
     - Cells
     - Slack before
     - Slack
     - Worst path
   * - gz_btb
     - ``make synth-gz_btb``
     - 2d42e54
     - 43,779
     - +171.6
     - +496.9
     - ``t1_set_q`` to the valid bits of the main BTB, estimate +5
   * - gz_nextpc
     - ``make synth-gz_nextpc``
     - 2d42e54
     - 113,690
     - -31.1
     - -55.3
     - ``dec_corr_i`` to ``u_ftq.restart_line_q``, 25 cells, estimate +50
   * - gz_uopc
     - ``make synth-gz_uopc``
     - a1d7a69
     - 493,806
     - -372.5
     - -296.5
     - ``kill_i`` to ``u_steer.held_prev_q``, 25 cells, estimate +1
   * - gz_ifu
     - ``make synth-gz_ifu``
     - 2d42e54
     - 1,282,918
     - -1,219.8
     - -564.3
     - ``u_merge.order_head_q`` to ``u_uopc.u_queue.tail_q``, 17 cells,
       estimate +39

The F1 column checks of gz_uopc, which set its figure of section 5.5, end
with +331.1 ps at ``f2_q[3977]`` in ``make synth-gz_uopc`` and with
+310.7 ps in ``make synth-gz_ifu``. The path from
``u_nextpc.u_stage.hist_back_q`` into the indirect predictor is not among
the worst paths of gz_ifu. A build of gz_ifu on commit 489e099, with
the counter and valid reads at P1 but before the address gate and the flag
copies, gave -300.5 ps, with that path at -149.7 ps into the entry macro
addresses through a full adder of size 1 that drove all eight of them.
``make synth-spread-gz_nextpc`` gave -55.3, -54.0 and -71.9 ps over seeds
0 to 2, each ending at ``u_ftq.restart_line_q``, so the miss of gz_nextpc
is not a draw of the seed. The restart read ahead selects its line and
metadata in gz_ftq by the compare of the restart index with the tail, which
drives about 140 select bits. gz_merge was not changed and keeps the
figure of section 5.5. The gz_uopc steering path of the table was not
among the ten worst paths before the change, and its logic is unchanged.
The layouts, the equivalence runs and the gate-level run were not repeated.

On the RTL that followed the FTQ lap changes, the paths of the table above
and the new worst paths of the units were cut in the RTL as follows, again
without a change of the clock or the constraints and with the mispredict
latencies of 8 and 11 cycles kept (``top_uopc_mispredict_latency``,
``top_mispredict_latency``, ``top_xpage_restart_latency``).

- The merge stage selects the source of its head block by a one-hot copy
  of the block order head, and takes a packet without comparing its FTQ
  index, because a valid packet is always the block at the head of the
  order (assertion ``a_packet_matches_order``). The copy test of a decoded
  lane is worked out for every index and lap, and the take and drop flags
  for every pattern of dropped lanes, so the lane's own lookup only selects.
- The packet queue of the micro-op cache works out its pointers, count and
  slot compares for both cases of the pop, which selects last, and its
  write register loads in every cycle instead of on the push.
- The steering unit registers the write enable of the end before the held
  block and writes the end one cycle later from data picked by flops, so
  the kill compares of F2 end at one register instead of the 60 bits of
  the end.
- The FTQ passes the allocation of the cycle on to the read ahead entry by
  entry, and the restart unit gives the one-hot entry of the next restart
  for every source, a mistaint included, each by a product of its own, so
  the line and metadata of the read ahead are selected by that entry alone.
- The packet count and the last delivered micro-op of a block are found in
  F2 from the registered delivered lanes instead of in F1 behind the line
  picks.
- Each micro-BTB entry keeps the line offset of the address after its block
  end, and whether that address lies in the next line, from its write, so
  the return-stack link at P0 needs no add behind the micro-BTB select.

Synthesis joins registers with the same inputs, so a plain copy of a
register does not split its load. The flag copies of the history update
listed above are one register in the netlist of ``make synth-gz_ifu``, and
the one-hot order head of the merge stage differs from its binary head in
form.

The units and the whole design built on this RTL gave the figures of the
following table. Slack and estimate are in ps, and the commit is the one
the figure was taken on. The figures of commit 8f4a4d9 were built from that
commit alone.

.. list-table::
   :header-rows: 1
   :widths: 12 24 10 11 10 10 23

   * - Unit
     - Run
     - Commit
     - Cells
     - Slack on 8f4a4d9
     - Slack
     - Worst path
   * - gz_merge
     - ``make synth-spread-gz_merge``, seeds 0, 1, 2
     - f356afc
     - 64,882
     - -141.7
     - -86.5, -30.5, -75.5
     - ``ftq_head_i`` to ``dec_bundle_ready_o``, 15 cells, estimate -110
       at seed 0
   * - gz_nextpc
     - ``make synth-spread-gz_nextpc``, seeds 0, 1, 2
     - f356afc
     - 112,762
     - -52.9
     - +24.5, -37.5, +15.0
     - ``btb_rsp_i`` to ``u_stage.p3_q`` (P2 block end), 25 cells,
       estimate +43 at seed 0
   * - gz_nextpc
     - ``make synth-spread-gz_nextpc``, seeds 0, 1, 2
     - 55ca096
     - 113,550
     - -52.9
     - -26.0, +2.6, +73.5
     - ``dec_corr_i`` to ``u_ftq.restart_meta_q``, 25 cells, estimate +52
       at seed 0, and ``u_stage.p3_q`` at seeds 1 and 2
   * - gz_uopc
     - ``make synth-gz_uopc``
     - f356afc
     - 495,402
     - -296.2
     - -410.1
     - tag read register to ``f2_q[3977]`` (packet count), 36 cells,
       estimate -19
   * - gz_uopc
     - ``make synth-gz_uopc``
     - 6464893
     - 490,268
     - -296.2
     - -299.6
     - ``kill_i`` through ``ready_o`` into the read enable of the tag
       registers, 28 cells, estimate -1
   * - gz_ifu
     - ``make synth-gz_ifu``
     - f356afc
     - 1,281,648
     - not built
     - -291.1
     - tag read register to ``u_uopc.f2_q[3977]``, 38 cells, estimate +7

On commit f356afc the paths from ``u_merge.order_head_q`` into the packet
queue of the micro-op cache and from ``u_nextpc.u_p0.pc_q`` into the return
stack values are not among the ten worst paths of ``make
synth-gz_ifu``, the tenth of which is at -152.4 ps. The worst path into the
return stack starts at the registered back-end target
``u_nextpc.u_restart.back_pc_q`` and ends at ``u_ras.value_q`` with
-169.8 ps (32 cells), where one bit of the link drives the value and entry
registers of all three stacks. ``make synth-gz_uopc`` on commit 8f4a4d9
ends with -296.2 ps in the F1 column checks, which met the clock by
331.1 ps before that merge, and the F1 paths also set the figure of
``make synth-gz_uopc`` and of ``make synth-gz_ifu`` on commit f356afc.
On commit 6464893 the F1 paths and the steering path of the first table
are not among the ten worst paths of ``make synth-gz_uopc``, all of which
run from ``kill_i`` through the F1 kill test and ``ready_o`` into
the read enable of the tag registers, which loads about 1,300 flops. Every
draw of ``make synth-spread-gz_merge`` ends at ``dec_bundle_ready_o``,
where the copy test of the decoded lanes starts from ``ftq_head_i`` and the
path from an input to an output has 500 ps. The figures of gz_dec and of
the whole design on the current RTL are those of section 5.7.

5.7 Release RTL
---------------

Every unit and the whole design were built at the product size by ``make
synth`` on commit 388fb9f with three threads (``GATESYN_THREADS=3``). The
units of ``LAYOUT_REDUCED`` were also built at the reduced size by ``make
SIZE=reduced synth-NAME`` on the same commit and with the same setting. The
constraints time ``rst_ni`` as an input. The columns are as in section 5.1,
and the figures are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 12 9 11 10 7 10 10 10 9 9

   * - Unit
     - Size
     - Cells
     - Registers
     - Macros
     - Area
     - Macro area
     - Worst slack
     - Estimate
     - Result
   * - gz_dec
     - product
     - 10,248
     - 1,301
     - 0
     - 1,237
     - 0
     - +74.9
     - +3
     - met
   * - gz_ras
     - product
     - 30,204
     - 6,371
     - 0
     - 4,601
     - 0
     - +81.0
     - -2
     - met
   * - gz_tage
     - product
     - 43,975
     - 9,434
     - 20
     - 10,462
     - 4,586
     - +52.0
     - -25
     - met
   * - gz_uq
     - product
     - 89,430
     - 19,934
     - 0
     - 12,524
     - 0
     - +358.8
     - +97
     - met
   * - gz_uq
     - reduced
     - 49,058
     - 8,601
     - 0
     - 6,501
     - 0
     - +376.0
     - +239
     - met
   * - gz_guard
     - product
     - 26,523
     - 5,736
     - 0
     - 3,869
     - 0
     - +205.5
     - +106
     - met
   * - gz_merge
     - product
     - 64,796
     - 8,829
     - 0
     - 8,949
     - 0
     - -35.7
     - -62
     - missed
   * - gz_merge
     - reduced
     - 64,796
     - 8,829
     - 0
     - 8,949
     - 0
     - -35.7
     - -62
     - missed
   * - gz_taint
     - product
     - 95,298
     - 11,032
     - 0
     - 12,303
     - 0
     - +56.4
     - +96
     - met
   * - gz_taint
     - reduced
     - 95,298
     - 11,032
     - 0
     - 12,303
     - 0
     - +56.4
     - +96
     - met
   * - gz_ifetch
     - product
     - 283,340
     - 46,739
     - 17
     - 66,648
     - 25,796
     - -437.1
     - -439
     - missed
   * - gz_ifetch
     - reduced
     - 244,724
     - 41,430
     - 17
     - 61,260
     - 25,796
     - -481.1
     - -424
     - missed
   * - gz_align
     - product
     - 29,286
     - 4,017
     - 0
     - 3,955
     - 0
     - -21.7
     - +1
     - missed
   * - gz_btb
     - product
     - 43,886
     - 6,771
     - 64
     - 26,173
     - 20,180
     - +14.0
     - +41
     - met
   * - gz_btb
     - reduced
     - 43,048
     - 5,415
     - 50
     - 22,547
     - 16,970
     - +575.5
     - +84
     - met
   * - gz_nextpc
     - product
     - 114,329
     - 26,889
     - 0
     - 16,918
     - 0
     - +40.9
     - +40
     - met
   * - gz_nextpc
     - reduced
     - 94,524
     - 23,105
     - 0
     - 14,043
     - 0
     - -71.3
     - +49
     - missed
   * - gz_uopc
     - product
     - 506,137
     - 118,441
     - 75
     - 157,121
     - 79,027
     - -184.0
     - +21
     - missed
   * - gz_uopc
     - reduced
     - 506,137
     - 118,441
     - 75
     - 157,121
     - 79,027
     - -184.0
     - +21
     - missed
   * - gz_ifu
     - product
     - 1,335,547
     - 260,515
     - 176
     - 321,249
     - 129,590
     - -194.5
     - -45
     - missed

The builds that miss the clock have the worst paths of the following table.
Depth is in cells.

.. list-table::
   :header-rows: 1
   :widths: 16 32 32 8 12

   * - Unit
     - Start point
     - End point
     - Depth
     - Slack
   * - gz_merge
     - ``dec_bundle_i[343]`` (input)
     - ``build_o[1416]`` (output)
     - 12
     - -35.7
   * - gz_ifetch, product
     - ``uopc_next_line_i[2]`` (input)
     - ``uopc_next_hit_o`` (output)
     - 22
     - -437.1
   * - gz_ifetch, reduced
     - ``uopc_next_line_i[3]`` (input)
     - ``uopc_next_hit_o`` (output)
     - 21
     - -481.1
   * - gz_align
     - ``window_i[147]`` (input)
     - ``slot_q[3][204]``
     - 19
     - -21.7
   * - gz_nextpc, reduced
     - ``btb_rsp_i[243]`` (input)
     - ``u_restart.rewind_kept_q``
     - 30
     - -71.3
   * - gz_uopc
     - ``u_store.look_set_q[5]``
     - ``f2_q[3930]``
     - 37
     - -184.0
   * - gz_ifu
     - ``u_uopc.u_build.stage_slot_q[2]``
     - ``u_uopc.u_build.check_hit_q``
     - 45
     - -194.5

The worst path of gz_ifetch is the tag check of the build buffer of the
micro-op cache. It runs from the line that gz_uopc_build sends
(``uopc_next_line_i``) through the set select and tag compare of the I-cache
tag flops to the hit that it returns (``uopc_next_hit_o``), from an input to
an output, which the port budgets of section 1 allow 500 ps. In the whole
design the same logic lies between two registers of gz_uopc_build and sets
the worst path of ``make synth-gz_ifu``, and section 6.5 times it between
units. gz_uopc misses from the set register of the store lookup into the F2
register, gz_align on the slot select from the incoming window into the slot
registers, and gz_nextpc at the reduced size from the BTB response into the
kept flag of the rewind. gz_merge misses from the decoded lanes
(``dec_bundle_i``) to the build port (``build_o``), a path from an input to
an output.

gz_merge, gz_taint and gz_uopc use no field that the reduced configuration
changes, so their netlists at both sizes are the same, byte for byte.

6 Layout
========

6.1 Layout size
---------------

A unit of up to 40,000 cells at the product size is laid out whole. A unit
past that size is synthesized, laid out and proved at the reduced
configuration ``GzCfgReduced`` of ``rtl/gz_pkg.sv``, listed in
``LAYOUT_REDUCED`` of the Makefile, and every run uses the same
``syn/config.mk`` and ``syn/gz_ifu.sdc``. The whole design is laid out by
its units, and ``make pnr`` lays out every unit in turn. The reduced
configuration differs from the product in the fields of the following
table.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Field
     - Product
     - Reduced
     - Units changed
   * - ``UqEntries``
     - 48
     - 16
     - gz_uq
   * - ``ItlbEntries``
     - 48
     - 8
     - gz_ifetch
   * - ``FillBufLines``
     - 16
     - 4
     - gz_ifetch
   * - ``IndEntries``
     - 512
     - 64
     - gz_btb
   * - ``RasDepth``
     - 32
     - 8
     - gz_ras (laid out at product size)
   * - ``UbtbEntries``
     - 32
     - 8
     - gz_nextpc

Every port, lane count and width of the product stays. The I-cache and
micro-op cache sets stay because the I-cache index must lie within the page
offset and the micro-op cache takes its invalidations by I-cache set, so
fewer sets would change the logic. The BTB sets and the I-cache and micro-op
cache ways stay because the unit benches model them at the product size.
With two I-cache ways five micro-op cache tests fail, and with fewer BTB
sets or micro-op cache ways the benches of those units fail. The FTQ keeps
its 24 entries, because gz_nextpc, gz_taint and gz_ifetch, which hold state
for each entry, route with them, and no path of their layouts that misses
the clock runs through that state (section 6.4). The fetch
testbench also runs every test with 16 entries (``ifetch_*_ftq16``), and
those pass. With 64 indirect entries the indirect predictor keeps its
targets in flops instead of register file macros (section 6.3).

With ``GZ_CFG_REDUCED`` defined, ``make lint`` and the elaboration check of
every unit file list are clean, and the 105 unit tests of gz_btb, gz_ifetch,
gz_nextpc, gz_tage, gz_taint, gz_uopc and gz_uq pass in the simulator on
commit 73935e8 (gz_btb) and a8b8827 (the others), the last commit that
changed their configuration. The cells of each unit at both sizes, from
the builds of section 5.7, are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 25 25 30

   * - Unit
     - Cells, product
     - Cells, reduced
     - Layout size
   * - gz_dec
     - 10,248
     - not built
     - product
   * - gz_guard
     - 26,523
     - not built
     - product
   * - gz_align
     - 29,286
     - not built
     - product
   * - gz_ras
     - 30,204
     - not built
     - product
   * - gz_tage
     - 43,975
     - not built
     - product
   * - gz_btb
     - 43,886
     - 43,048
     - reduced
   * - gz_merge
     - 64,796
     - 64,796
     - reduced
   * - gz_uq
     - 89,430
     - 49,058
     - reduced
   * - gz_taint
     - 95,298
     - 95,298
     - reduced
   * - gz_nextpc
     - 114,329
     - 94,524
     - reduced
   * - gz_ifetch
     - 283,340
     - 244,724
     - reduced
   * - gz_uopc
     - 506,137
     - 506,137
     - reduced

6.2 Flow and reports
--------------------

``make pnr-NAME`` takes the netlist of ``make synth-NAME`` at the unit's
layout size through the stock OpenROAD-flow-scripts on the ASAP7 platform
with the settings of ``syn/config.mk`` and the constraints of
``syn/gz_ifu.sdc``, in ``build/synth/NAME/pnr`` or
``build/synth_reduced/NAME/pnr``. ``PNR_SIZE=full`` or ``reduced`` sets one
size for every unit. The fakeram7 and fakeregfile macros are placed by the
flow's macro placer with their LEF views. Setup, hold, recovery and removal
are timed at WC and BC, with the maximum and minimum port delays of section
1 on every port, ``rst_ni`` included. The run uses ``PNR_CORES`` cores (4 by
default), stops after ``PNR_TIMEOUT`` seconds (3,600 by default) and fails.
``PNR_RESUME=1`` goes on from the last finished stage, and ``PNR_FLOW_ARGS``
passes further flow settings.

Whether the flow finished or not, ``make pnr-report-NAME`` then times the
latest finished stage with ``syn/pnr_report.tcl``, with extracted parasitics
where the flow wrote them and placement estimates otherwise, and
``syn/pnr_summary.py`` reads the result and writes ``figures.txt`` beside
it. The figures are listed in the following table. A missing report, a
report without a timed path, a corner without a recovery or a removal check
and a line that is not parsed fail the target with exit 2. A layout that
stopped before the end, a negative slack of any check at either corner, an
unrouted net or a router DRC violation fail it with exit 1. ``make pnr``
closes with a table of every unit read from these files.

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
     - worst of each check at each corner, with the ten worst paths of each
       path group (start, end, slack, cells passed)
   * - Recovery and removal slack
     - worst check at the asynchronous reset pins at each corner, with its
       paths
   * - Reset data paths
     - worst setup and hold of the paths from ``rst_ni`` to data pins and
       outputs at each corner, or none where ``rst_ni`` is no data
   * - Cells, macros, area
     - every instance but fillers, macros apart; cell and macro area in
       um2
   * - Utilization
     - cell and macro area over the core area
   * - Unrouted nets
     - signal nets of two or more pins without a wire
   * - DRC violations
     - the violations in the router's report ``5_route_drc.rpt``

6.3 Macros
----------

The macro halo is 5 um on each side, so that neighbouring macros keep a
channel of about 10 um for the wires to their pins and for their power
straps.

The register files are 64x64 and 32x46 macros. gz_ram_1r1w builds a table
of more than 64 words from rows of 64-deep macros and never uses the
fakeregfile_128x64, whose 210 signal pins lie on M4 at a pitch of 0.144 um
along one edge with its M4 power rails beginning 0.024 um inside that edge.
A wire that lands on such a pin breaks the end-of-line, corner and metal
spacing rules of M4 against VDD or VSS of the same macro, and no die, halo
or pin setting moves a pin away from a rail of its own macro. gz_tage with
ten of them ended with 712 router violations, 455 of them against VDD or
VSS, and a layout of gz_btb with two of them with 602, 599 of them on M4
along their pin edges. The rails of the fakeregfile_64x64 begin 0.096 um
inside its pin edge, and its pins route clean. The 64-deep macro holds half
the words in 83 % of the area of the 128-deep one, so gz_tage holds 20 of
them and gz_btb at the product size 16. The wrapper gives each macro row of
a folded table a write mask of its own, and each row of a table of more than
eight macros its own read and write address, gated by the row's enable, so
that one net drives the pins of one row only. Without them, one fold slot of
the mask of a tagged TAGE table drives 64 macro pins and misses the clock in
synthesis by 902.3 ps, one bit of the write address of the indirect targets
of gz_btb drives 16 macros and misses it by 212.4 ps, and one bit of the read
address misses it by 104.1 ps once the write address is gated (``make
synth-gz_tage``, ``make synth-gz_btb``).

6.4 Results
-----------

gz_ifetch was laid out on its reduced netlist of section 5.7, on commit
388fb9f, gz_nextpc on commit 8a8465d and gz_uopc on commit 5c860dc, each by
``make pnr-NAME`` with three cores and a limit of 7,200 s (``PNR_CORES=3``,
``PNR_TIMEOUT=7200``), one at a time on a shared machine. The reduced
netlists of gz_nextpc and gz_uopc on commit 388fb9f are the same, byte for
byte, as on their layout commits. Every other unit keeps the layout of the
commit given in the table, because its netlist on commit 388fb9f is the same
as on that commit. The sources of gz_align, gz_btb, gz_guard, gz_taint and
gz_uq are unchanged since their layout commits (``git diff``). Those of
gz_dec, gz_merge, gz_ras and gz_tage differ from their layout commits in
format, comments and the written form of one decrement select in
``gz_dec_fuse``, and each gives the same netlist, byte for byte, when ``make
synth-NAME`` (``SIZE=reduced`` for gz_merge) is run on the sources of both
commits. Those layouts were made by the same target with two to four cores,
and the synthesis and layout settings have not changed since.

The figures are listed in the following table. Slack is in ps, recovery and
removal are the worst of both corners, cells are counted after layout (with
buffers, tie and tap cells), and the flow time is that of the flow before
the corner report.

.. list-table::
   :header-rows: 1
   :widths: 9 7 8 8 6 7 7 7 7 8 7 4 7 8

   * - Unit
     - Size
     - Commit
     - Cells
     - Util.
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Recovery
     - Removal
     - DRC
     - Result
     - Flow time
   * - gz_dec
     - product
     - e29328d
     - 13,673
     - 35.8 %
     - +404.0
     - +455.1
     - +43.7
     - +36.9
     - +1,525.0
     - +69.0
     - 0
     - met
     - 65 s
   * - gz_guard
     - product
     - 93f368d
     - 43,668
     - 39.7 %
     - +357.4
     - +433.8
     - +31.3
     - +39.9
     - +1,429.0
     - +67.3
     - 0
     - met
     - 85 s
   * - gz_ras
     - product
     - e29328d
     - 36,713
     - 33.3 %
     - +14.9
     - +237.2
     - +46.8
     - +42.5
     - +1,290.0
     - +74.1
     - 0
     - met
     - 170 s
   * - gz_tage
     - product
     - 7dd8a1d
     - 57,178
     - 32.2 %
     - +52.1
     - +282.9
     - +54.1
     - +36.0
     - +820.3
     - +153.1
     - 0
     - met
     - 192 s
   * - gz_uq
     - reduced
     - da6f2a6
     - 62,178
     - 33.9 %
     - +290.6
     - +402.6
     - +50.3
     - +41.3
     - +1,388.0
     - +55.9
     - 0
     - met
     - 11 min 3 s
   * - gz_merge
     - reduced
     - 90e1d2c
     - 120,958
     - 44.8 %
     - +11.2
     - +259.3
     - -23.9
     - +13.3
     - +1,393.0
     - +70.0
     - 0
     - missed
     - 307 s
   * - gz_taint
     - reduced
     - 93f368d
     - 133,517
     - 37.0 %
     - +364.6
     - +435.9
     - +72.0
     - +35.3
     - +923.5
     - +91.3
     - 0
     - met
     - 190 s
   * - gz_align
     - product
     - 4225bd8
     - 34,865
     - 33.0 %
     - +202.7
     - +351.0
     - +55.7
     - +34.6
     - +1,157.0
     - +60.9
     - 0
     - met
     - 176 s
   * - gz_btb
     - reduced
     - 7778661
     - 74,684
     - 32.3 %
     - +621.5
     - +1,072.0
     - +65.7
     - +15.1
     - +979.3
     - +164.0
     - 0
     - met
     - 253 s
   * - gz_nextpc
     - reduced
     - 8a8465d
     - 119,813
     - 34.0 %
     - +110.8
     - +308.7
     - +53.5
     - +23.1
     - +1,040.0
     - +87.8
     - 0
     - met
     - 217 s
   * - gz_uopc
     - reduced
     - 5c860dc
     - 750,268
     - 33.5 %
     - -485.7
     - -21.7
     - +53.0
     - +29.4
     - +203.5
     - +154.6
     - 0
     - missed
     - 25 min 32 s
   * - gz_ifetch
     - reduced
     - 388fb9f
     - 328,784
     - 33.1 %
     - -590.3
     - -84.8
     - +50.3
     - +32.2
     - +490.0
     - +121.7
     - 0
     - missed
     - 18 min 22 s

Every one of these layouts routes every net with no router violation, and
its timing is taken from extracted parasitics. In the layouts of gz_ifetch,
gz_nextpc and gz_uopc the finish report of the flow also counts no slew,
capacitance or fanout violation, and the router finds no antenna violation.
These counts were not read for the other layouts.

gz_align, gz_btb, gz_dec, gz_guard, gz_nextpc, gz_ras, gz_taint, gz_tage and
gz_uq meet every check at both corners. The smallest setup margin is that of
gz_ras, +14.9 ps at WC from ``repair_top_i[4]`` to ``value_o[48]`` (13
cells), a path from an input to an output that the port budgets allow
500 ps. gz_nextpc meets setup by 110.8 ps at WC from ``ras_value_i[62]``
to ``fetch_req_o[67]`` (12 cells), also from an input to an output, and hold
by 23.1 ps at BC.

gz_uopc misses setup at WC by 485.7 ps from ``fetch_info_i[94]`` to
``ready_o`` (33 cells), a path from an input to an output, and by 21.7 ps at
BC on the same path. The next paths at WC run from the same input to
``order_o`` (-394.2 ps) and from ``u_build.head_q[2]`` to
``check_next_line_o[5]`` (-393.9 ps, 32 cells). The data path from
``rst_ni`` to ``ready_o`` misses setup at WC by 428.3 ps (26 cells), and
the paths from ``rst_ni`` into ``f1_q`` by up to 21.9 ps (55 cells). gz_uopc
meets hold at both corners, by 53.0 ps at WC from a read pin of a
fakeram7_64x256 macro of the store into ``f2_q[28]`` and by 29.4 ps at BC,
and meets recovery and removal. The tag check of the build buffer, which
starts in gz_uopc, crosses gz_ifetch and ends in gz_uopc, is timed whole in
section 6.5.

gz_merge meets setup at both corners (+11.2 ps at WC) but misses hold at WC
by 23.9 ps from the input ``pkt_i[305]`` into ``out_uop_q[305]`` and two
more bits of the micro-op register, and meets it at BC (+13.3 ps) on the
same path. gz_ifetch misses setup at both corners, by 590.3 ps at WC from
``uopc_next_line_i[0]`` to ``uopc_next_hit_o`` (29 cells) and by 84.8 ps at
BC from ``uopc_next_line_i[2]`` to ``uopc_next_way_o[1]`` (26 cells). Its
five worst paths at WC are the two tag checks of the micro-op cache, from
``uopc_line_i`` and ``uopc_next_line_i`` through the set select and tag
compare of the I-cache tag flops to ``uopc_hit_o``, ``uopc_next_hit_o`` and
the ways, each from an input to an output (-554.8 to -590.3 ps). In the whole design these paths run from registers of
gz_uopc_build through gz_ifetch back into gz_uopc_build (section 6.5).

The flow buffers the reset net. Every recovery check meets by 203.5 ps or
more, and every removal check by 55.9 ps or more. In gz_uq, ``rst_ni`` is
data to ``csr_req_ready_o``, which meets setup by 405.6 ps at WC, and to the
CSR response registers, whose hold at BC is met by 110.8 ps. In gz_ifetch,
``rst_ni`` is data to ``fetch_req_ready_o``, ``copy_valid_o``,
``snoop_ready_o`` and registers of the I-cache tags and the miss unit, and
the worst of these paths meets setup by 132.8 ps at WC, to
``fetch_req_ready_o`` (10 cells). Its recovery checks, at 490.0 ps and more,
lie behind a reset path of 34 cells. In
gz_guard and gz_taint, ``rst_ni`` is data to ``bundle_ready_o``, which meets
setup by 411.3 ps and 376.0 ps at WC, and in gz_merge to ``order_ready_o``
and ``dec_bundle_ready_o``, whose worst path meets it by 135.0 ps at WC. In
gz_nextpc, ``rst_ni`` is no data.

6.5 Paths between units
-----------------------

``make timing-gz_ifu`` reads the netlist of ``make synth-gz_ifu`` at the
product size and ``syn/gz_ifu.sdc`` into the router's timer and times setup,
hold, recovery and removal at WC and BC with ``syn/top_timing.tcl``.
``syn/top_timing.py`` checks its reports as ``syn/pnr_summary.py`` checks
those of a layout, and a negative slack, a missing report or a line that is
not parsed fail the target. The reports are written to
``build/synth/gz_ifu/timing``.

This run times every path between two units against the whole period, with
setup and hold at both corners, which no layout of a unit does. It is taken
before layout, with ideal clocks and without wire parasitics, so it does not
cover the delay of the wires between units, the buffers and sizes that a
layout chooses or the skew of a clock tree, on which hold between units
depends most. The reset net is timed as synthesis leaves it, so the paths
from ``rst_ni`` are reported apart from those of every other start point.

The run was made on the netlist of gz_ifu of section 5.7 (commit 388fb9f)
with three threads (``TIMING_THREADS=3``), and the timer ran 60 s. The
figures are listed in the following table, in ps.

.. list-table::
   :header-rows: 1
   :widths: 26 12 12 50

   * - Check
     - WC
     - BC
     - Worst path
   * - Setup, other start points
     - +277.6
     - +928.9
     - ``u_uopc.u_build.stage_slot_q[2]`` through the tag check of the
       build buffer in gz_ifetch into ``u_uopc.u_build.check_next_hit_q``
       (WC, 46 cells), and ``mistaint_i[6]`` into
       ``u_nextpc.u_ftq_if.u_ftq.restart_meta_q[78]`` (BC, 23 cells)
   * - Hold, other start points
     - +52.3
     - -0.8
     - ``u_uopc.u_queue.write_q[13]`` to a write data pin of a
       fakeregfile_64x64 macro of the packet queue (3 cells)
   * - Setup, paths from ``rst_ni``
     - -52,740.0
     - -21,470.0
     - ``rst_ni`` to
       ``u_uopc.u_store.g_bank[1].g_way[3].u_tag.g_flops.rdata_q[30]`` (23
       cells)
   * - Hold, paths from ``rst_ni``
     - +125.8
     - +99.2
     - ``rst_ni`` to the chip enable of the fakeram7_64x256 macro of the
       fill buffer of gz_ifetch (3 cells)
   * - Recovery
     - -53,700.0
     - -22,100.0
     - ``rst_ni`` to the set pin of ``u_btb.g_bank[0].g_way[0].idle_q``
       (2 cells)
   * - Removal
     - +28,300.0
     - +13,020.0
     - ``rst_ni`` to ``u_align.block_carry_q[0]`` (2 cells)

The target fails. The hold miss at BC lies inside gz_uopc, between the
write register of the packet queue and its register-file macros, whose
Liberty model holds one corner (TT) that is used at BC as well. The layout
of gz_uopc meets hold at BC by 29.4 ps. The paths between units meet setup
by 277.6 ps at WC, on the tag check of the build buffer, which misses by
437.1 ps in ``make synth-gz_ifetch`` under the port budgets.

The paths from ``rst_ni`` miss by 21.5 to 53.7 ns, because in this netlist
one buffer of size 2 drives the 18,196 reset pins and ``csr_req_ready_o``.
These figures depend on how synthesis leaves the reset net, and they are no
check of the reset. A netlist in which ``rst_ni`` drives the reset pins
directly passes every reset check of this run, because the constraints give
the port no driving cell and the timer then gives the net no delay. The
recovery and removal figures of the unit layouts, which buffer the reset
net, are those of section 6.4.

7 Equivalence
=============

``make equiv-NAME`` proves the netlist of ``make synth-NAME`` at the unit's
layout size against the RTL at that size, guided by the inner stages of
synthesis, with the macros compared at their pins, and then the routed
netlist of ``make pnr-NAME`` against the synthesized one, register by
register. Only a proof passes. A difference, a proof left open within
``EQ_BUDGET`` seconds (3,600 by default) and a missing routed netlist fail
the target.

gz_ifetch was proved on commit 388fb9f, gz_nextpc on commit 8a8465d and
gz_uopc on commit 5c860dc, each on its netlist and layout of section 6.4,
with a budget of 5,400 s and three threads (``EQ_BUDGET=5400``,
``EQ_THREADS=3``). Every other unit keeps the proofs made on its layout
commit of section 6.4, with the default budget and two to four threads,
because its netlist and layout are those of commit 388fb9f (section 6.4).
The results are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 14 11 11 32 32

   * - Unit
     - Size
     - Commit
     - RTL against netlist
     - Netlist against layout
   * - gz_dec
     - product
     - e29328d
     - equivalent, 15 s
     - equivalent, 3 s
   * - gz_guard
     - product
     - 93f368d
     - equivalent, 11 s
     - equivalent, 3 s
   * - gz_align
     - product
     - 4225bd8
     - equivalent, 22 s
     - equivalent, 7 s
   * - gz_ras
     - product
     - e29328d
     - equivalent, 41 s
     - equivalent, 4 s
   * - gz_tage
     - product
     - 7dd8a1d
     - equivalent, 13 s
     - equivalent, 4 s
   * - gz_btb
     - reduced
     - 7778661
     - equivalent, 30 s
     - equivalent, 7 s
   * - gz_merge
     - reduced
     - 90e1d2c
     - equivalent, 38 s
     - equivalent, 5 s
   * - gz_uq
     - reduced
     - da6f2a6
     - equivalent, 234 s
     - equivalent, 11 s
   * - gz_taint
     - reduced
     - 93f368d
     - equivalent, 18 s
     - equivalent, 6 s
   * - gz_nextpc
     - reduced
     - 8a8465d
     - equivalent, 37 s
     - equivalent, 7 s
   * - gz_ifetch
     - reduced
     - 388fb9f
     - equivalent, 91 s
     - equivalent, 18 s
   * - gz_uopc
     - reduced
     - 5c860dc
     - equivalent, 502 s (section 7.1)
     - equivalent, 57 s (section 7.1)

The checker reports the assumptions of each proof. In the proofs of
gz_ifetch, gz_nextpc and gz_uopc against the RTL the registers are left free, the RTL
starts in whichever state matches the netlist, and an unknown value of the
RTL may take any value. The proofs against the layout pair the registers
one to one. No proof checks clock crossings, and the design has one clock
(``clk_i``). The inner stages of synthesis instantiate the macros without
declaring them, so the checker reads none of them as hints in a unit with
macros, and says so in its log.

7.1 Micro-op cache
------------------

gz_uopc is proved at the reduced size on its synthesized netlist of
506,137 cells, 118,441 of them registers, with 75 macros (48
fakeram7_64x256 and 27 fakeregfile_64x64) compared at their pins. The RTL
against that netlist took 502 s and the routed netlist of 750,268 cells
against it 57 s, on a shared machine. A proof by submodules was not needed
and was not set up.

8 Gate-level run
================

``make gatesim`` runs a top-level test on the netlist of
``make synth-gz_ifu`` at the product size from unknown values in every flop
and macro word, as described in the Gazipur-IFU Top-Level Verification,
section 13. On the netlist of gz_ifu of section 5.7 (commit 388fb9f,
1,335,547 cells) the test ``ecall_roundtrip`` passed in 27 s. Reset brought
every control output to a known value at the first clock edge, no unknown
value reached an output in 986 checked cycles, and the 151 micro-ops
committed matched the reference model.

9 Not run
=========

The following steps were not run, and no figure above rests on them.

- A layout and proofs of gz_align, gz_btb, gz_dec, gz_guard, gz_merge,
  gz_nextpc, gz_ras, gz_taint, gz_tage, gz_uopc and gz_uq on commit
  388fb9f. Their netlists are the same as on their layout commits
  (section 6.4).
- A second layout of gz_uopc, gz_ifetch or gz_merge to clear their misses,
  and a mend of their paths in the RTL.
- A layout of gz_ifu. The whole design is laid out by its units, and its
  product-size layout was stopped twice by the machine's memory on an
  earlier build. The paths between units are timed before layout only
  (section 6.5).
- ``make equiv-gz_ifu``, which gave no answer within 1,800 s on an earlier
  build.
- A timing of the reset net of the whole netlist before layout. ``make
  timing-gz_ifu`` times it as synthesis leaves it, with an ideal driver at
  ``rst_ni`` (section 6.5).
- ``make pnr`` as one command. Its units were laid out one by one with
  ``make pnr-NAME``, which is the step that it repeats for each unit.
- A second layout run of the same netlist and settings. A repeated layout
  of gz_merge on an earlier netlist gave the same figures, and no other
  spread is known.
- Hold, removal and the fast corner in the synthesis of a unit, which times
  setup and recovery at the slow corner only. ``make timing-NAME`` times
  them before layout, and figures of it are given for gz_ifu alone.
