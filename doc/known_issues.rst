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
   * - ``top_mispredict_latency``, ``top_uopc_mispredict_latency``
     - missed targets, see section 1.3
   * - ``top_uopc_ipc_hot_1``, ``top_uopc_ipc_hot_3``,
       ``top_uopc_ipc_small``,
       ``top_taint_ratio_hotloop_1``
     - the micro-op cache throughput target is missed, see section 1.3
   * - ``top_uopc_dr8_evict_second``
     - its cover points are not reached, because the loop does not run from
       the micro-op cache under the periodic snoops
   * - ``nextpc_ras_overflow_trap``
     - the first block after a mispredict is kept even when the micro-BTB
       missed, which the mispredict latency needs, so a return in it is not
       held on an empty stack; the test needs eight such holds and sees one
   * - ``top_dr2_full_ftq``, ``top_dr11_fills_at_redirect``, ``top_lpad_m``,
       ``top_policy_rand_trap_3``
     - a cover point of the test is no longer reached with the timing of the
       integrated design (full FTQ at the mispredict, fills at a redirect, a
       landing-pad release after the block arrives, a trap from U into M with
       argument taint on); the stimulus must be retuned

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
   * - Line and branch coverage and formal proofs in CI
     - ``make coverage`` (96.5% of line points and 94.9% of branch arms on
       the design before the last fixes) and ``make formal`` exist but are not
       in ``make ci``. The coverage run fails while listed tests fail, and the
       taint proofs alone take about 20 minutes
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
     - missed: ``make test`` (``top_uopc_ipc_hot_1``) gives 2.8 on the worst
       kernel and 3.3 to 3.9 on the others. Blocks miss in the micro-op cache
       on loop entry and after every return to decode, a switch between the
       paths costs a rewind, and a line that ends its block early sends the
       block to decode
   * - Mispredict latency, 12 on the decode path and 8 on a micro-op cache
       hit
     - missed as measured: ``top_mispredict_latency`` gives 31 and
       ``top_uopc_mispredict_latency`` 28. Every restart inside the loops
       takes 8 cycles. The largest values come from the exit path, whose line
       was requested only by a wrong path and misses in the I-cache, and a
       restart served from the deferred fill buffer takes 13
   * - 400 MHz at the slow corner, whole design
     - missed: ``make synth-gz_ifu`` gives -104.5 ps (1,065,938 cells), worst
       path from the redirect register of gz_nextpc into the return stacks;
       one attempt on the integrated design
   * - 400 MHz, gz_uopc and gz_merge alone
     - missed: ``make synth-gz_uopc`` gives -189 ps (F2 hit check into the
       steering registers) and ``make synth-gz_merge`` -328 ps (kill input to
       the bundle output); gz_nextpc alone gave -39 ps after the last change.
       Two attempts each were made on gz_uopc
   * - 400 MHz, other units alone
     - met: gz_btb, gz_tage (1 ps margin in the layout estimate), gz_ras,
       gz_taint (+15.5 ps), gz_guard, gz_ifetch (+12.8 ps)
   * - Layout of the integrated RTL
     - not run
   * - Mutant survivors
     - two rows are waived in ``dv/mutants/waived.tsv`` (the second-line
       select of gz_uopc and the exception position of gz_merge), because
       the unit bench does not reach them and top-level tests cannot run on
       a mutant copy
   * - Sv48 and walker access faults at the top level
     - covered by the fetch unit bench only; no test program reaches them

1.4 Weaknesses
--------------

The weaknesses below were found by probes or by reasoning and are not
mended.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Return stack repair
     - the FTQ checkpoint restores the top entry only, so a wrong path that
       pops and then pushes corrupts entries below the top; call links are
       formed as ``pc + 4``, so a ``c.jalr`` call pushes a wrong link
   * - Fused call in the micro-op cache
     - a fused ``auipc`` and ``jalr`` at the end of a cached line is not
       taken as a branch of the predicted kind, so it is corrected each time
       it is predicted
   * - Replay flag across a second redirect
     - an earlier run of ``top_policy_rand_policy_1`` showed a replayed load
       delivered with ``taint`` clear after a mistaint and an interrupt taken
       before the replay; the test passes with the present timing, and the
       case stays open
   * - Two corrections in consecutive cycles
     - a correction of an older block from the aligner that follows one of a
       younger block from the micro-op cache by one cycle is dropped
   * - Kill after taint
     - a front-end kill cannot recall micro-ops that gz_taint has taken; the
       steering rules keep such micro-ops from being sent, but no assertion
       checks it
   * - Mutants caught by assertions only
     - the row on ``gz_icache_tags`` read valid bits and a row on
       ``gz_ras`` are caught by design assertions, not by a functional check
   * - Thin timing margins
     - gz_tage, gz_taint and gz_ifetch meet the clock by 1 to 16 ps, and
       results move by tens of ps between runs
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
