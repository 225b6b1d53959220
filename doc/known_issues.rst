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
     - with commits 40 cycles late, 40 kernels of the eight programs run their
       first whole pass from the micro-op cache one to nine passes after
       ceil(24 / L) + 4 (s170_a44 of ``top_uopc_slow_hotloop_3`` never),
       because the first passes of a kernel miss in the
       I-cache or come from the fill buffer and are not built, and the lines
       then wait for a commit that the full FTQ keeps far behind the
       lookups; one kernel leaves that path in three later passes, and the
       kernel of ``top_uopc_r3_4_inner_flip`` in 11 against 8 (section 1.3)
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
     - a constant conditional met in a block context not seen before is
       mispredicted on its first use there, four times up to its fourteenth
       run (section 1.4, TAGE directions by block)
   * - ``top_replay_interrupt``, ``top_replay_retry``,
       ``top_replay_refetch``, ``top_replay_mistaint``,
       ``top_replay_mispredict``, ``top_gadget_serial``,
       ``top_gadget_off``, ``top_policy_rand_trap_1``
     - the back-end model of the top-level testbench still follows the
       replay by address. It expects a replayed load's taint to hold until
       the load commits, and it fails a load reported twice at one position
       without its commit, which the rule of the load classification port
       allows after a redirect older than the load
       ``top_gadget_off``, ``top_gadget_mixed``, ``top_gadget_noalloc``,
       ``top_policy_rand_trap_1``, ``top_policy_rand_trap_3``,
       ``top_policy_rand_mixed_2``, ``top_policy_rand_policy_1``,
       ``top_policy_rand_policy_2``, ``top_mistaint_mispredict``,
       ``top_mistaint_interrupt``, ``top_kill_stress_1`` to ``_3``
     - replay slots (section 1.4): the testbench expects the replay only as
       the first micro-op of the entry that its mistaint opens, and gz_taint
       still taints a later load at the address of a mistaint, also of one
       reported on a wrong path
   * - ``top_mistaint_x0``, ``top_mistaint_x0_interrupt``
     - as the replay-slot tests; the replay of a load into x0 must also be
       marked, which the force-taint flag of the position rule gives
   * - ``top_uopc_ipc_small``
     - kernel s012_a36 gives 0.69 micro-ops a cycle from the micro-op cache
       against 2.40 in the build that flushes the cache every pass
   * - ``top_xpage_hot_loop``, ``top_xpage_restart_latency``
     - a block whose last instruction crosses a page always misses in the
       micro-op cache (section 1.3): the kernel gives 3.08 against 7.2, and
       no restart into such a block is served from the cache
   * - ``top_empty_ret_cross_restart``, ``top_empty_ret_cross_restart_fast``
     - fetch hangs when P0 predicts a 4-byte return on an empty stack that
       crosses the line end, because no entry fetches its tail
       ``top_gadget_off``, ``top_policy_rand_trap_1``,
       ``top_kill_stress_3``
     - replay slots (section 1.4): a slot left by a mistaint on a wrong path
       taints a later load at its address, and a load on a wrong path can be
       reported again at the same position before a commit
   * - ``tage_corr_reset_5``
     - passes in the simulator, and fails in the Verilator build of
       ``make coverage``, whose random stream differs: its accuracy over the
       second half is 0.887 against 0.90, as the training hold lengthens the
       reset sweep after each reset
     - replay slots (section 1.4): a slot left by a mistaint on a wrong path
       taints a later load at its address, and a load on a wrong path can be
       reported again at the same position before a commit
   * - ``top_kill_stress_4``
     - replay slots (section 1.4): the load at ``gz_kill_pass`` + 12, reported
       untrusted on a wrong path, is delivered tainted after a later load at
       that address has committed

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
     - ``make equiv-gz_ifu`` gave no answer within 1,800 s, because the
       synthesis stages do not declare the macros and guide no proof, and was
       not run again. The whole design is laid out by its units, so there is
       no routed netlist of gz_ifu, and the units are proved one by one at
       their layout sizes (Implementation, section 7)

1.3 Targets and checks
----------------------

The items below are measured or run, and miss or are only partly done.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status
   * - Micro-op cache throughput, 7.2 micro-ops a cycle
     - missed after three attempts: 34 kernels of the eight throughput tests
       whose bound reaches 7.2 miss it, against 45 before the third. The
       worst are 4.70 (``make test``, ``top_uopc_ipc_hot_1``, s024_a24), 2.65
       (``_hot_3``, s170_a44), 4.72 (``_wide_1``), 4.58 (``_wide_2``), 4.83
       (``_rvc_1``), 5.95 (``_rvc_2``), 5.88 (``_fused_1``) and 6.24
       (``_fused_2``). The cycle account of these tests gives the causes: the
       passes before the lines are written (lines not built, short lines built
       while the loop branch was still mispredicted), the merge-stage hold of
       blocks that hit on the decode path, and cycles without a block from the
       next-PC unit after a taken branch. The loop bodies of
       ``top_uopc_ipc_small`` give 2.41 and more (s008_a52, 2.47 with the cache
       unused in a scratch run)
   * - Mispredict latency
     - met by ``top_mispredict_latency`` (decode path) and
       ``top_uopc_mispredict_latency`` and ``top_uopc_r3_2_pending_writes``
       (8 on a micro-op cache hit). Missed in one case: a restart into a
       block holding a return on an empty stack is refetched, three cycles
       over. A restart after an L1 miss is counted apart with no limit
       (Interface Specification, section 11)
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
     - missed: ``make synth-gz_ifu`` on commit 14a6840 gives -236.8 ps
       (1,253,111 cells, total -4,482 ps), from the tag read register
       ``u_uopc.u_store.g_bank[0].g_way[5].u_tag.g_flops.rdata_q[8]``
       through the micro-op cache's F1 hit check into ``u_uopc.f2_q[3976]``,
       43 cells deep, and its layout estimate is met by 1 ps. The merged
       design of the round before gave -297.1 ps (1,254,923 cells), from
       ``trap_i`` into the FTQ restart registers, and
       ``make synth-spread-gz_ifu`` gave -165.6, -1,052.7 and -133.7 ps over
       seeds 0 to 2 on an earlier text
   * - 400 MHz at the slow corner, whole design, layout
     - the whole design is laid out by its units at their layout sizes
       (Implementation, section 6), because ``make pnr-gz_ifu`` at the product
       size was stopped twice by the machine's memory in placement. The best
       figure of that attempt, after placement with ideal clocks and no timing
       repair, is -1,171.0 ps setup at WC from ``mistaint_i`` to the back-end
       PC register of gz_nextpc. Every unit is laid out (Implementation,
       section 6.4). gz_uopc has 470,335 cells at both sizes, as the reduced
       configuration changes none of its fields, and ``make pnr-gz_uopc``
       routes it with one router violation (a short on M4 between two signal
       nets) in one attempt. With placement parasitics its setup slack is
       -525.3 ps at WC from ``f2_q[4148]`` to ``ready_o`` (38
       cells), and hold +28.2 ps (WC) and +30.7 ps (BC). ``make equiv-gz_uopc``
       gave no answer within 480 s (exit 2), which is a failure
   * - 400 MHz, units alone
     - ``make synth-gz_uopc`` misses by 261.8 ps, from the F1 set and tag
       registers through the four-line column checks to the F2 registers.
       gz_nextpc gave +10.4 ps and +33.8 ps on two parts of its change, and
       misses in two of three seeds (``make synth-spread-gz_nextpc``, -35.0
       to +23.3 ps before this work). gz_align gave +37.1 ps in one run
       with the carry records, the cut and the lap. gz_merge misses by
       10.9 ps (49 ps in its layout estimate) in one run with the lap
       compare of decoded lanes on its path from ``dec_bundle_i`` to
       ``dec_bundle_ready_o``, against +79.5 ps before it. gz_taint gave
       +11.9 ps, gz_btb +214.3 ps, gz_tage +93.0 ps, gz_ifetch +219.4 ps,
       gz_dec +62.3 ps before the lap and -9.4 ps in one run after it (its
       layout estimate met by 35 ps), and gz_guard +372.1 ps. The layout
       estimate of gz_ifetch misses by 15 ps on a port-to-port path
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
     - ``make synth-NAME`` on commit 73935e8 misses on gz_uopc by 290.3 ps
       (470,335 cells, from the tag read register of way 4 of bank 1 through
       the F1 hit check into ``f2_q[3977]``, 36 cells), on gz_nextpc by
       128.2 ps (from ``uopc_corr_i[140]`` into
       ``u_ftq.restart_meta_q[71]``, 23 cells, and by 29.4 ps at the reduced
       size) and on gz_ifetch by 3.8 ps (from ``u_select.block_q[0]`` into
       ``u_itlb.block_match_q[33]``, 28 cells). ``make synth-gz_align`` on
       commit 634bcf5 misses by 60.2 ps (from ``window_i[146]`` into
       ``slot_q[2][165]``, 21 cells), and its layout meets the clock by
       58.3 ps. The layout estimates of gz_uopc, gz_align, gz_merge, gz_ras
       and gz_ifetch miss by 65, 25, 17, 16 and 5 ps
   * - Register file macros in layout
     - the fakeregfile_128x64 macro has its M4 pins 0.024 um from its own M4
       power rails, so a layout that holds it ends with router violations on M4
       against VDD and VSS. gz_btb at the product size (eight of them) gave
       1,146 violations in the round before, gz_btb with 128 indirect entries
       (two) gave 602, and gz_tage (ten) gave 712, of which the final
       extraction refused 58 touching nets, so its timing is a placement
       estimate (+67.4 ps setup at WC from ``hist_update_i[93]`` to
       ``rsp_o[27]``). gz_btb is laid out at the reduced size, whose 64
       indirect entries need no such macro, and routes with no violation.
       Mapping 128 x 64 register files to flops or to another macro in the RAM
       wrapper would clear gz_tage and the product-size gz_btb
   * - Reduced FTQ in the fetch bench
     - with 16 FTQ entries, ``ifetch_deferred_fill`` reports a line installed
       with no user committed since its request (cycle 1,717) and
       ``ifetch_soak_deferred_6`` a line written into the fill buffer with no
       live or committed user (seed 6, cycle 2,014), so the reduced
       configuration keeps 24 entries. The bench keeps up to 16 blocks in
       flight, as many as such an FTQ holds, and whether the bench or the
       fill buffer is at fault was not found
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
   * - Replay mark dropped by a redirect
     - gz_taint marks a replayed load by its FTQ entry only, so any back-end
       redirect before the load is delivered drops the mark. A load under a
       branch that is mispredicted in every pass is reported and replayed
       once a pass, at the cost of a refetch each time
   * - Kill after taint
     - gz_taint cannot recall micro-ops it has taken; ``a_no_kill_past_taint``
       in gz_ifu and the taint bench check that no kill covers them. The
       taint proofs hold ``kill_i`` low, so the lane drop is checked by
       simulation only
   * - Passed blocks in the legacy path
     - the legacy path cannot tell a passed decoded copy from a new block
       that reuses its FTQ index while the copy is in flight. The aligner
       unit bench keeps passed blocks counted against the FTQ, so no index
       is used twice there. ``top_reuse_passed_copy`` drives the case at the
       top level and passes, but its count of the case is an estimate from
       the fetch handshake. A passed block's window still in F2 at a kill
       would lose its carry, which is judged unreachable and is not tested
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
   * - Lap of a passed decoded copy
     - the lap bit tells a decoded copy whose block has committed apart from
       a new block at its FTQ index only while the copy is less than one lap
       (24 entries) behind the FTQ head; nothing bounds that lag, and a
       window of the copy still in F2 when the head passes its block takes
       its lap from the head and reads as in flight. The lap of the head is
       kept in each of gz_ifetch_queue, gz_align, gz_dec and gz_merge from
       the head's wraps
   * - Correction from a passed copy
     - a decoded copy picked by the aligner in the cycle the FTQ head passes
       its block can still raise a correction of that block; no bench
       passes a block that needs a correction
   * - Blocks of two packets on the decode path
     - a block of more than one packet that hits on the decode path is
       decoded, not delivered from the cache
   * - Micro-op cache line identity
     - a line counts as already valid on an 8-bit fold of its upper address
       bits, so an aliasing line may be skipped instead of written
   * - Fused call in the BTB
     - a fused call is trained at its ``auipc``, and the aligner corrects
       that slot because ``auipc`` is not a branch, which removes the entry
   * - BTB lookup beside a write
     - a lookup of another set in the cycle of a BTB training read loses its
       whole bank, and one that loses a way to a write misses the branch in
       that way; a P2 block from a lost bank can override a P0 return on an
       empty stack to a sequential block
   * - Return stack clear after a domain switch
     - the clear of every stack is applied in the cycle of the first
       redirect after the switch, but that redirect repairs the stack one
       cycle later from a checkpoint taken before the switch, which restores
       the old count. With fused calls predicted, ``top_pred_r2_4_domain_ras``
       meets this and predicts returns on a stack that must be empty
   * - TAGE directions by block
     - TAGE keeps two directions for each block start and history, not one
       for each branch. A block that starts only after a mispredict (in
       ``cond_dense``, the block behind a mispredicted first branch of a
       line) or that meets a new history starts from the bimodal counters of
       1 or from the provider's direction, so a conditional that always goes
       one way can be mispredicted on its first use in that block after many
       runs elsewhere
       that way
   * - TAGE sweep under training
     - the sweep holds lengthen the bimodal sweep under training in every
       cycle to 3,799 cycles (``tage_sweep_busy_9``), within its bound of
       6,144, and hold commits in one cycle of three during it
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
       at 2 registers and 2 offsets. The proof's FTQ holds at most 3 of its
       4 entries, so the replay into the oldest entry of a full FTQ is
       checked by simulation only
   * - Next-line prefetch
     - never crosses a 4 KiB page, although F0 now translates the next page
       for the micro-op cache report
   * - Runs of crossing blocks
     - a block that falls through from a crossing instruction is held until a
       block behind it hits without crossing; when a run of such blocks fills
       the packet queue first, fetch returns to the decode path, which cannot
       switch back before the run ends, because the aligner is sent no
       crossing half of a block the cache delivered
   * - Lines of a cut block
     - a closed line of the block cut by a flush that holds a micro-op after
       the restart position is dropped rather than shortened, so a loop whose
       branch is mispredicted in its first passes builds that line only once
       the branch is predicted
   * - Hot-loop taint ratio
     - ``top_taint_ratio_hotloop_1`` compares the worst kernel figure of two
       runs, which the timing of each run moves by several per cent (4.70
       without the policy and 5.16 with it); the test checks only that the
       run with the policy is not slower
   * - Coverage points never counted
     - a ``case`` arm of gz_dec_pkg and a ``default`` of gz_fill_buffer are
       counted by no Verilator coverage model and stay as missed points
   * - Coverage and simulator random streams
     - Verilator draws other random values than the simulator from the same
       seed, so a coverage run can fail a test that passes in
       ``make test`` and miss a cover point that the simulator reaches
