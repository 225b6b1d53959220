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
       ``top_uopc_ipc_wide_1``, ``top_uopc_ipc_wide_2``,
       ``top_uopc_ipc_rvc_1``, ``top_uopc_ipc_rvc_2``,
       ``top_uopc_ipc_fused_1``, ``top_uopc_ipc_fused_2``
     - the micro-op cache throughput target is missed on some kernels whose
       bound allows it, see section 1.3
   * - ``top_uopc_slow_*`` (eight tests), ``top_uopc_r3_4_inner_flip``
     - with commits 40 cycles late, most kernels do not run a whole pass from
       the micro-op cache within ceil(24 / L) + 4 passes, or leave that path
       again
   * - ``top_uopc_r3_2_pending_writes``
     - a block of one micro-op that hits on the decode path right after a
       redirect is delivered only after its decoded copy is dropped, so that
       restart takes 13 cycles instead of 8 (section 1.3)
   * - ``top_weak_fused_uopc``, ``top_weak_fused_uopc_rand``
     - the BTB trains a fused ``auipc``/``jalr`` call at the ``auipc``, so
       decode splits the pair at the block end, and the aligner's correction
       at the ``auipc`` removes the entry again
   * - ``top_weak_ras_repair``
     - a limit of the top-of-stack checkpoint and overwrite repair that the
       requirements name: a wrong path that pops twice and pushes once leaves
       its link in the entry below the restored top
   * - ``top_weak_corr_pair_1``, ``top_weak_corr_pair_2``
     - no program produces an aligner correction one cycle after a younger
       micro-op cache correction, because the micro-op cache corrects only
       blocks it delivers; the case is reached and checked by the unit test
       ``nextpc_corr_pair``
   * - ``top_empty_ret_restarts``, ``top_pred_r3_5_empty_switch``
     - the returns still delivered without ``pred_taken`` (41 of 909 and
       185 of 185) are, in every case printed, ones that no predictor holds:
       the BTB keeps one owner for each branch and replaces it on a write
       from the other domain, so a return run in both domains of a switch
       misses every time. ``top_pred_r3_5_empty_switch`` switches the domain
       on every pass and also measures no micro-op cache restart
   * - ``top_cond_dense``
     - constant conditionals after two patterned ones in a line are still
       mispredicted after eight runs
   * - ``top_replay_interrupt``, ``top_replay_retry``,
       ``top_replay_refetch``, ``top_replay_mistaint``,
       ``top_replay_mispredict``, ``top_gadget_serial``,
       ``top_gadget_off``, ``top_policy_rand_trap_1``
     - replay slots (section 1.4): a slot left by a mistaint on a wrong path
       taints a later load at its address, and a load on a wrong path can be
       reported again at the same position before a commit
   * - ``tage_corr_reset_5``
     - passes in the simulator, and fails in the Verilator build of
       ``make coverage``, whose random stream differs: its accuracy over the
       second half is 0.887 against 0.90, as the training hold lengthens the
       reset sweep after each reset
   * - ``top_kill_stress_4``
     - after a rewind to the decode path, a block starts at the line base
       behind a 32-bit instruction that crosses into that line, and its
       second half is decoded as an illegal instruction

1.2 Features not built
----------------------

The features below are specified but not built.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Effect
   * - Cut at a return on an empty stack without a refetch
     - gz_nextpc publishes the cut on ``cut_o``, but the aligner and the
       merge stage do not take it in this build, so gz_ifu sets ``CutTaken``
       to 0 and the block is overridden and refetched, three cycles over the
       restart limit. Each receiver must also deliver the micro-op at
       ``cut_o.last`` with ``pred_taken`` set and its own PC as
       ``pred_target``
   * - Equivalence of the whole design
     - ``make equiv-gz_ifu`` gives no answer within 1,800 s, because the
       synthesis stages do not declare the macros and guide no proof; there
       is no routed netlist of gz_ifu to compare
   * - Layout at reduced size
     - no configuration of gz_cfg_t smaller than the product's is laid out

1.3 Targets and checks
----------------------

The items below are measured or run, and miss or are only partly done.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status
   * - Micro-op cache throughput, 7.2 micro-ops a cycle
     - missed after two attempts: the worst kernel whose bound reaches 7.2
       gives 1.90 (``make test``, ``top_uopc_ipc_fused_2``), and the worst
       mixed kernel 2.98 (``top_uopc_ipc_hot_1``, s256_a20, 2.6 before this
       work). The worst kernels of the other sets are 2.73 (``_hot_3``), 4.58
       (``_wide_2``), 3.65 (``_rvc_1``) and 2.16 (``_fused_1``), and most
       kernels of each set reach 7.2. The loop bodies of 8 to 23 micro-ops of
       ``top_uopc_ipc_small``, which sets no target, go as low as 0.69, below
       the legacy path. A block
       whose last instruction crosses a 4 KiB page always misses, because the
       fetch unit reports no way for the next line across a page; the merge
       stage takes one packet a cycle, so short packets leave lanes empty;
       and the loop branch of the smallest kernels is still mispredicted in
       the first measured passes
   * - Mispredict latency
     - met by ``top_mispredict_latency`` (decode path) and
       ``top_uopc_mispredict_latency`` (8 on a micro-op cache hit). Missed in
       two cases: a one-micro-op block that hits on the decode path right
       after a redirect takes 13 (``top_uopc_r3_2_pending_writes``), and a
       restart into a block holding a return on an empty stack is refetched,
       three cycles over (R3-5). A restart after an L1 miss is counted apart
       with no limit (Interface Specification, section 11)
   * - 400 MHz at the slow corner, whole design, synthesis
     - missed after two attempts: ``make synth-gz_ifu`` with the trap port
       registered gives -865.3 ps (1,252,320 cells, total -5,640.9 ps), from
       the redirect register of gz_nextpc through the history restore into
       the indirect predictor's occupancy register, 25 cells deep; its
       layout estimate is met by 8 ps. ``trap_i`` and ``mistaint_i`` are no
       longer among the ten worst paths, and ``resolve_i`` into the restart
       read of the FTQ is at -47.5 ps. Before the trap register the merged
       design gave -297.1 ps (1,254,923 cells, total -36,606 ps), from
       ``trap_i`` through the redirect choice into the restart line and
       metadata registers of the FTQ, 24 cells deep. At the start of this work it gave -165.6 ps (1,074,273
       cells), and ``make synth-spread-gz_ifu`` gave -165.6, -1,052.7 and
       -133.7 ps over seeds 0 to 2 on that text. On the restart change alone,
       five runs gave -1,238.7 to -956.3 ps, set by one unbuffered full-adder
       cell in the indirect predictor's index hash that drives 47 fF before
       repair. The restart paths through the FTQ full test and the held
       block's loop through the ITLB are no longer among the worst
   * - 400 MHz at the slow corner, whole design, layout
     - missed after two attempts: ``make pnr-gz_ifu`` was stopped by the
       machine's memory limit in global placement (7.6 GB), then, resumed,
       at the end of detailed placement. The best figure, after placement and
       resizing with ideal clocks and no timing repair, is -1,171.0 ps setup
       at WC on the path from ``mistaint_i`` to the back-end PC register of
       gz_nextpc, with hold met at WC (+63.2 ps) and BC (+25.2 ps)
   * - 400 MHz, units alone
     - ``make synth-gz_uopc`` misses by 261.8 ps, from the F1 set and tag
       registers through the four-line column checks to the F2 registers.
       gz_nextpc gives +20.9 ps (``make synth-gz_nextpc``), and its four
       runs during this work gave -44.8 to +47.1 ps, as the draw of the
       gates moves with each edit. gz_align gave +61.1 ps with the
       handling of passed blocks and -2.8 ps with the correction length, each
       measured without the other. gz_taint gave +11.9 ps, gz_btb +214.3 ps,
       gz_tage +93.0 ps, gz_ifetch +219.4 ps, gz_merge +79.5 ps, gz_dec
       +62.3 ps and gz_guard +372.1 ps. The layout estimates of gz_ifetch
       and gz_merge miss by 15 to 17 ps on port-to-port paths
   * - Layout of gz_btb
     - ``make pnr-gz_btb`` ends with 1,146 router DRC violations, and the
       final extraction refused 104 shorts, so its timing is a placement
       estimate
   * - Cover points of the prediction probe bench
     - ``block_end_checked``, ``ret_empty_first_block`` and
       ``ret_empty_queued`` are reached by ``make test`` on the bench of
       ``dv/top/tb_gz_ifu_pred.f``, which ``make coverage`` does not build,
       so they are waived in ``dv/coverage/cover_waivers.txt``

1.4 Weaknesses
--------------

The weaknesses below were found by probes or by reasoning and are not
mended.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Replay slots
     - gz_taint keeps four replay slots. A mistaint reported on a wrong path
       keeps its slot waiting, so the next load fetched at that address is
       tainted once. A redirect cannot be told apart as a mispredict, so a
       slot passed by an older mispredict is not released. A fifth
       outstanding mistaint replaces a slot, and that load may come back
       with its taint clear
   * - Kill after taint
     - gz_taint cannot recall micro-ops it has taken; ``a_no_kill_past_taint``
       in gz_ifu and the taint bench check that no kill covers them. The
       taint proofs hold ``kill_i`` low, so the lane drop is checked by
       simulation only
   * - Passed blocks in the legacy path
     - the legacy path cannot tell a passed decoded copy from a new block
       that reuses its FTQ index while the copy is in flight; the testbench
       avoids the case. A passed block's window still in F2 at a kill would
       lose its carry, which is judged unreachable and is not tested
   * - Aligner carry after a fetch-fault stop
     - the aligner loses the carry into a refetched block when a partial
       kill names the faulting block after a fetch-fault stop; a unit-bench
       run with one more random draw a cycle shows it, and no registered test
       reaches it
   * - Merge-stage hold of a dual block
     - gz_align's ``a_group_order`` and the block order at the merge assume
       that the lanes of a group are uncommitted, which only the merge
       stage's hold of the last micro-op of a block delivered from the cache
       keeps; blocks of more than one packet that hit on the decode path are
       decoded
   * - Micro-op cache line identity
     - a line counts as already valid on an 8-bit fold of its upper address
       bits, so an aliasing line may be skipped instead of written
   * - Fused call in the BTB
     - a fused call is trained at its ``auipc``, and the aligner corrects
       that slot because ``auipc`` is not a branch, which removes the entry
   * - BTB lookup beside a write
     - a lookup of another set in the cycle of a BTB training read loses its
       whole bank, and one that loses a way to a write misses the branch in
       that way
   * - TAGE sweep under training
     - the sweep hold lengthens the sweep under steady training from about
       4,900 to 6,100 cycles, within its bound of 6,144, and holds commits one
       cycle in three during it
   * - Corrections from both sources in one cycle
     - no unit bench drives the micro-op cache and aligner correction ports
       in one cycle with the micro-op cache one older, and no program reaches
       it, so the mutant on that choice survives and is waived
       (``dv/mutants/waived.tsv``)
   * - Restart read pass-on
     - no test allocates the entry that a restart names in the next cycle,
       so the pass-on of that allocation into the registered restart read is
       not exercised
   * - Dead fetch-queue windows
     - a window that a kill covers ahead of a kept one waits for its miss
       data, because its carry needs it
   * - Mutants caught by assertions only
     - the row on ``gz_icache_tags`` read valid bits, a row on ``gz_ras`` and
       the F1 re-read row of ``gz_uopc_store`` are caught by design
       assertions, not by a functional check
   * - Timing margins
     - synthesis repeats exactly on the same text, but any edit reshuffles
       the gates as another seed does, and the worst slack is timed before
       repair, on high-fanout nets left unbuffered for the layout. The seed
       moves the worst slack by 24 to 58 ps on gz_align, gz_dec and gz_nextpc,
       and by 919 ps on gz_ifu
   * - Taint checkpoint proof
     - the full-size bounded proof reaches depth 8; the unbounded proof runs
       at 2 registers, 2 offsets and 2 replay slots
   * - Next-line prefetch
     - never crosses a 4 KiB page, because the physical next line is unknown
       there
   * - Coverage points never counted
     - a ``case`` arm of gz_dec_pkg and a ``default`` of gz_fill_buffer are
       counted by no Verilator coverage model and stay as missed points
   * - Coverage and simulator random streams
     - Verilator draws other random values than the simulator from the same
       seed, so a coverage run can fail a test that passes in
       ``make test`` and miss a cover point that the simulator reaches
