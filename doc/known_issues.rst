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
     - a return on an empty stack in the kept first block after a restart is
       not cut without a refetch (section 1.2)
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
     - when P2 finds a return on an empty stack in the kept first block
       after a restart, the block is overridden and refetched, three cycles
       over the restart limit. A cut that keeps the block needs a kill by
       position in fetch, the aligner, the micro-op cache, the merge stage
       and taint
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
       that way; a P2 block from a lost bank can override a P0 return on an
       empty stack to a sequential block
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
   * - File size of gz_nextpc
     - ``gz_nextpc.sv`` holds 938 lines that are neither blank nor comments,
       much of it the wiring of its submodules, past the house limit of about
       600 lines of logic, and is not split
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
