=========================
Gazipur-IFU Known Issues
=========================

1 List
======

Failing tests, missed targets, features not yet built and weaknesses found by
review, by probes or by reasoning are listed in the following tables, a line
and a reason each. A test listed here still runs in ``make test`` and is
reported as a known issue (``dv/known_failing.list``).

1.1 Failing tests
-----------------

The tests below fail and stay in the suite.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_uopc_ipc_hot_1``, ``top_uopc_ipc_hot_3``,
       ``top_uopc_ipc_small``,
       ``top_taint_ratio_hotloop_1``
     - the micro-op cache throughput target is missed, see section 1.3
   * - ``nextpc_ras_overflow_trap``
     - the first block after a mispredict is kept even when the micro-BTB
       missed, which the mispredict latency needs, so a return in it is not
       held on an empty stack; the test needs eight such holds and sees one
   * - ``top_weak_rvc_return``
     - a ``c.jalr`` call pushes its ``pc`` plus 4, two bytes past its link,
       because no BTB entry, FTQ record or resolution carries the length of
       the call
   * - ``top_weak_fused_link``
     - a mispredicted fused ``auipc``/``jalr`` call pushes the pair's ``pc``
       plus 4 instead of plus 8
   * - ``top_weak_ras_repair``
     - a restart restores only the top entry of the return stack, so a wrong
       path that pops twice and pushes once leaves its link in the entry
       below the restored top
   * - ``top_weak_fused_uopc``, ``top_weak_fused_uopc_rand``
     - fused ``auipc``/``jalr`` pairs inside one line, at which no branch was
       ever seen, are delivered split across two blocks while the micro-op
       cache warms up (it corrects the lone ``auipc``), which the Interface
       Specification, section 4.5, allows only after a stale prediction
   * - ``top_weak_corr_pair_1``
     - its program does not produce a decode correction one cycle after a
       younger micro-op cache correction, so the case it exists for is not
       reached and the test checks nothing beyond the other direct-jump tests
   * - ``top_policy_rand_policy_1``
     - passes in the simulator, and fails in the Verilator build of
       ``make coverage``, whose random stream differs: a replayed load
       differs from the expected micro-op (section 1.4, replay flag)

1.2 Features not built
----------------------

The features below are specified but not built.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Effect
   * - Block end at the second conditional branch
     - a fetch block runs past its second not-taken conditional to the line
       end or its first predicted-taken branch, because a BTB entry holds no
       instruction length; a third conditional in a block is predicted not
       taken, and the DR-6 test checks the override only
   * - Continuation lookup in the micro-op cache
     - a block that needs more than three lines or 16 micro-ops, or whose
       line ends early, is delivered by decode
   * - Equivalence of synthesized and routed netlists
     - ``make pnr`` runs the layout of one unit but no equivalence check yet

1.3 Targets and checks
----------------------

The items below are measured or run, and miss or are only partly done.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status
   * - Micro-op cache throughput, 7.2 micro-ops a cycle
     - missed: ``make test`` (``top_uopc_ipc_hot_1``) gives 2.6 on the worst
       kernel and up to 4.9 on the others. Probes of the steady kernel
       windows found most cycles on the decode path (about 90% of blocks
       there miss the micro-op cache), because cache writes starve: a ready
       line waits for an empty F1 cycle and for the write slot, and the
       build buffer is full in many cycles and drops its oldest line. The
       packet queue is full in about half of the cycles in micro-op cache
       mode. With a slow back end (commits 40 cycles late) a short loop is
       hardly ever written. Taking decoded lanes in a partial-kill cycle,
       which the decode-path latency needs, lowered the worst kernel from 2.8
       to 2.6
   * - Mispredict latency
     - met: ``make test`` gives 12 on the decode path
       (``top_mispredict_latency``) and 8 on a micro-op cache hit
       (``top_uopc_mispredict_latency``), both at their limits with no
       margin. A restart after an L1 miss is counted apart with no limit
       (Interface Specification, section 11) and takes up to 42
   * - 400 MHz at the slow corner, whole design
     - missed after two attempts: ``make synth-gz_ifu`` gives -156.9 ps
       (1,075,134 cells, 121 failing endpoints, total -7,372 ps), from the
       registered restart index of gz_nextpc through the FTQ full test and
       the allocate decision into the fetch unit's F0 and F1 registers, and
       on the held block's loop through the ITLB. The layout estimate of the
       same run is met by 11 ps. The first run of this session gave
       -248.7 ps over 1,720 endpoints
   * - 400 MHz, units alone
     - met by gz_btb, gz_tage, gz_ras, gz_nextpc (+8.6 ps), gz_ifetch,
       gz_uopc, gz_merge, gz_taint, gz_dec, gz_guard and gz_uq; gz_align
       gave -13.2 ps on its last run (section 1.4, timing margins). The
       layout estimates of gz_ras, gz_uopc and gz_merge miss by 10 to 23 ps
       on port-to-port paths, where the unit constraints leave a fifth of
       the clock
   * - Run time of ``make ci``, 30 minutes aimed at
     - missed: ``.ci/run`` on a clean clone took 42 min 42 s, of which
       ``make coverage`` took 23 min (one serial compile of the top-level
       testbench in Verilator) and ``make formal`` 8 min
       (``taint_prove_small``)
   * - Layout of the integrated RTL
     - not run
   * - Sv48 and walker access faults at the top level
     - covered by the fetch unit bench only; no test program reaches them,
       and their cover points are waived in the coverage run

1.4 Weaknesses
--------------

The weaknesses below were found by probes or by reasoning and are not
mended.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Replay flag across a second redirect
     - a replayed load can be delivered with ``taint`` clear after a
       mistaint and an interrupt taken before the replay; the Verilator run
       of ``top_policy_rand_policy_1`` shows it (section 1.1)
   * - Block order at the merge under other timing
     - with the return stack's restarts timed differently, the merge stage's
       assertion that a decoded block matches the block order fired in a
       Verilator run of ``top_pred_r2_6_squashed_override``, and it fired once
       before in a coverage run during the timing work; the design passes the
       test in both simulators, and the case stays open
   * - Two corrections in consecutive cycles
     - a correction of an older block from the aligner that follows one of a
       younger block from the micro-op cache by one cycle is dropped; the
       test written for it does not reach the case
   * - Kill after taint
     - gz_taint drops the lanes of its input that a kill of the same cycle
       covers, but it cannot recall micro-ops taken in earlier cycles; the
       steering rules keep such micro-ops from being sent, and no assertion
       checks it. The taint proofs hold ``kill_i`` low, so the drop is
       checked by simulation only
   * - Micro-op cache build after a kill
     - lanes that the merge stage takes in a kill cycle are not built into
       the micro-op cache, nor is the rest of their block
   * - Held block after a satp change
     - a block held in F0 waits one cycle after a change of satp, and a
       crossing window into the next page waits one cycle when it follows
       the block's first held cycle; no test changes satp while a block is
       held
   * - Indirect predictor training
     - training without a valid lookup record uses the P2 history rather
       than the P0 lookup path, which misplaces such allocations
   * - TAGE reset sweep under training
     - while training arrives in most cycles of the sweep, up to one
       training transfer in three is dropped
   * - BTB lookup beside a write
     - a lookup in the cycle of a BTB write answers no hit for the whole
       bank, not only for the way written
   * - Mutants caught by assertions only
     - the row on ``gz_icache_tags`` read valid bits and a row on
       ``gz_ras`` are caught by design assertions, not by a functional check
   * - Timing margins
     - synthesis results move by 100 to 170 ps between runs on small
       changes, through unbuffered high-fanout selects before repair, so the
       unit margins of gz_nextpc (+8.6 ps), gz_dec and gz_align are within
       the noise; some register copies written for fanout are merged by
       synthesis
   * - Deferred fill
     - a window that joins a miss entry in the cycle it moves to the fill
       buffer is not added as a user, and a prefetch may be sent for a line
       already in the fill buffer
   * - Taint checkpoint proof
     - the full-size bounded proof reaches depth 8; the unbounded proof runs
       at 2 registers and 2 offsets
   * - Next-line prefetch
     - never crosses a 4 KiB page, because the physical next line is unknown
       there
   * - Coverage and simulator random streams
     - Verilator draws other random values than the simulator from the same
       seed, so a coverage run can fail a test that passes in
       ``make test`` and miss a cover point that the simulator reaches
