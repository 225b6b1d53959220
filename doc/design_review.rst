==========================
Gazipur-IFU Design Review
==========================

1 Method
========

Each review works concrete cases through the plan or the RTL against the
requirements and recomputes the budgets, and reports only faults that a
failing case shows. Every fault is listed below with its fix and the test
that covers it. A test named here is in the ``make test`` list unless the
row says otherwise.

2 First Review
==============

The findings of the first review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-1
     - A taken 32-bit call at byte 62 of a line: nothing fetches or translates
       its second half, so the aligner joins the wrong halfword or waits for
       ever
     - high
     - The FTQ entry is flagged and fetch reads and translates the following
       window before the target
     - ``top_pred_dr1_line_end``
   * - DR-2
     - A mispredict in the youngest entry of a full FTQ takes the index of the
       uncommitted head
     - high
     - The redirect waits at P0 and F0 until commit frees an entry
     - ``nextpc_dr2_full_ftq_redirect``, ``top_dr2_full_ftq``
   * - DR-3
     - Two address spaces at one VA in one domain, switched without
       ``sfence.vma``, share micro-op cache lines
     - high
     - A micro-op cache hit also needs an ITLB hit with execute permission and
       an I-cache tag hit in the recorded way
     - ``uopc_dr3_remap``, ``top_uopc_dr3_two_spaces``
   * - DR-4
     - Wrong-path lines stay in the deferred fill buffer after the squash, and
       cold code loses lines before commit
     - high
     - 16-line buffer, entries freed when all their blocks are squashed,
       emptied on a domain switch, written on commit
     - ``ifetch_deferred_fill``, ``ifetch_soak_deferred_*``,
       ``top_fill_wrong_path``, ``top_fill_cold_stall``
   * - DR-5
     - An errored prefetch or wrong-path line is installed and later decoded
       without a fault
     - high
     - An errored line is never installed or buffered, and only a waiting
       demand fetch faults
     - ``ifetch_dr5_error_line_not_installed``, ``top_dr5_l2_error``
   * - DR-6
     - A P2 override of a block already in fetch duplicates or loses
       micro-ops, and the micro-BTB never learns blocks without a taken branch
     - high
     - The override kills the block and everything younger and refetches it,
       and the micro-BTB describes blocks of any kind
     - ``nextpc_override``, ``nextpc_p2_rules``,
       ``top_pred_dr6_second_not_taken`` (the block runs past its second
       conditional, see the known-issues list)
   * - DR-7
     - A stale BTB entry predicts taken at a non-branch, and a micro-op cache
       hit follows it unchecked
     - high
     - The micro-op cache path checks the predicted-taken offset like the
       aligner does
     - ``uopc_dr7_stale_slot``, ``top_uopc_dr7_btb_alias``,
       ``top_uopc_dr7_fold_alias``
   * - DR-8
     - Loops with an instruction crossing a 64-byte line always fall back to
       legacy decode
     - high
     - A micro-op cache line may hold an instruction that crosses into the
       next line of the same page and records that line's way
     - ``top_uopc_dr8_cross_loop``, ``top_uopc_dr8_evict_second``
   * - DR-9
     - One 32-byte block a cycle delivers 6.0 to 6.4 micro-ops a cycle, below
       7.2
     - high
     - Blocks run to the end of the 64-byte line, and the BTB and micro-op
       cache read both regions in one cycle
     - ``top_uopc_ipc_hot_1``, ``top_uopc_ipc_hot_3``, ``top_uopc_ipc_small``
       (target missed, see the known-issues list)
   * - DR-10
     - The FTQ lifetime is 8 + D + 1 cycles, not 7 + D
     - medium
     - The throughput runs use a back end that commits within 15 cycles
     - ``top_uopc_ftq_full_stall`` (a figure)
   * - DR-11
     - Fill writes that win the SRAM port after a mispredict push the decode
       path to 13 cycles
     - high
     - The first read after a redirect wins the port
     - ``ifetch_dr11_redirect_wins_port``, ``top_dr11_fills_at_redirect``

3 Second Review
===============

The cases of the second review are listed in the following table. Each held
for the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R2-1
     - A micro-op cache line of a region entered at its base can start with
       the second instruction of a pair fused across the region boundary, so
       a jump to the base skips the first instruction
     - high
     - The tag holds the address of the line's first instruction, and a hit
       needs it to equal the block start or the end of the preceding
       instruction
     - ``top_uopc_r2_1_fused_boundary``
   * - R2-2
     - After a snoop and ``fence.i``, fetch joins a miss that was pending
       before them and executes stale code; a walk pending at
       ``sfence.vma`` refills the flushed ITLB
     - high
     - Snoops, ``fence.i``, ``sfence.vma`` and domain switches close pending
       misses to joins and installation, and ``sfence.vma`` drops a pending
       walk's result
     - ``ifetch_snoop_pending_miss``, ``ifetch_fencei_pending_miss``,
       ``ifetch_sfence_pending_walk``
   * - R2-3
     - A landing-pad hold waits for a resolution that arrived before the
       block reached the guard, and the core hangs
     - high
     - The jump's resolved state is kept with the target block; jumps through
       x1, x5 and x7 need no landing pad, as Zicfilp defines
     - ``guard_lpad``, ``top_lpad_m``
   * - R2-4
     - Return stacks keep one tenant's return addresses for the next tenant
       in the same privilege
     - high
     - A domain switch makes every return stack empty before the first
       prediction in the new domain
     - ``nextpc_domain_switch``, ``top_pred_r2_4_domain_ras``
   * - R2-5
     - A block cut by a surviving mispredict commits micro-op cache lines
       built from its squashed tail
     - high
     - A cut discards the block's build-buffer lines that hold a squashed
       micro-op and its claim on a line used only by a squashed crossing
       instruction
     - ``uopc_truncate``, ``top_uopc_r2_5_cut_block``
   * - R2-6
     - A wrong-path override allocates a micro-BTB entry that survives the
       squash and changes later timing
     - high
     - Overrides are recorded in the FTQ entry, and the micro-BTB is written
       by the training sequencer after commit
     - ``nextpc_ubtb_wrong_path``, ``top_pred_r2_6_squashed_override``

4 Review of the First Build
===========================

The first build of the RTL was reviewed against the specification.
The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - RB-1
     - Two ITLB entries match one address (a superpage installed over a
       4 KiB entry after a page-table change, or a global and a non-global
       mapping), and the OR of both gives a physical page that neither maps
     - high
     - A fill removes every entry that overlaps the new one for a matching
       ASID or the global bit, so a lookup never merges entries
     - ``ifetch_itlb_overlap``, ``ifetch_itlb_overlap_sv48``,
       ``top_itlb_superpage_over_4k``, ``top_itlb_global_asid``
   * - RB-2
     - The whole design misses 400 MHz by 68.5 ps from the miss-entry
       install to the probe-hit register
     - medium
     - The install pick is registered one cycle ahead of the tag probe
     - ``make synth-gz_ifetch``; the whole design is listed in the
       known-issues list
   * - RB-3
     - ``gz_dec_lane.sv`` holds about 640 lines of logic, past the house
       limit of about 600
     - low
     - The types, encodings and floating-point groups are in
       ``gz_dec_pkg``, so the file stays below the limit
     - ``dec_rvc_sweep``, ``dec_random``, ``dec_random_stall``,
       ``dec_fusion``
   * - RB-4
     - A decode correction at the first instruction of a fusible pair splits
       it, and the reference model fused every pair in a line
     - medium
     - The specification states that the block boundaries come from the
       delivered positions (interface section 4.5), and the model follows it
     - ``top_pair_split_stale``
   * - RB-5
     - ``gz_ifu`` had no assertions, and its internal wires used package types
       where type parameters are declared
     - low
     - Port assertions (reset quiet, lanes from 0, held requests, L2 IDs,
       one walk, known outputs) and the parameters used throughout
     - every top-level test runs them
   * - RB-6
     - A partial kill of a reused FTQ index takes a stale carry in the aligner
       and skips an instruction
     - high
     - The aligner drops a block's carry record when the FTQ head passes it
     - ``top_legacy_ipc``, ``top_rand_branch_1``
   * - RB-7
     - An exception micro-op of a block killed by the front end halts decode
       until the next back-end redirect, which never comes
     - high
     - A kill of the halting block ends the halt
     - ``top_pred_rand_1``, ``top_uopc_rand_1``
   * - RB-8
     - With the predictors, the micro-op cache, the taint map and the guard
       integrated, the whole design misses 400 MHz by 248.7 ps over 1,720
       endpoints, from the redirect register into the fetch unit's F0
       registers and from the taint record into its checkpoints
     - medium
     - The next restart is worked out a cycle ahead and registered, fetch
       takes its set index, tag address and ITLB key from the request with
       one select, the merge bundle comes from registers, and the micro-op
       cache's pick and hit check are split over F1 and F2. The remaining
       miss is listed in the known-issues list
     - ``make synth-gz_ifu``
   * - RB-9
     - The return stack pushes ``pc`` plus 4 for every call, which is wrong
       for ``c.jalr`` and for a fused ``auipc``/``jalr``, and its repair
       restores the top entry only
     - medium
     - Every record carries the branch length, so a call pushes the address
       after itself (CR-6). The repair stays the top-of-stack checkpoint and
       overwrite that the requirements name, and its limit is listed in the
       known-issues list
     - ``top_weak_rvc_return``, ``top_weak_fused_link``,
       ``top_weak_ras_repair`` (failing, the limit of the repair)
   * - RB-10
     - The TAGE reset sweep paused in every training cycle, so steady
       training held it off for good, and a free indirect-predictor entry
       answered an unknown confidence in its training record
     - medium
     - The sweep holds for a transfer with an index below its row, at most
       two cycles in a row, training waits on ``train_ready_o``, and a free
       entry answers confidence 0
     - ``tage_sweep_busy_9``, ``btb_ind_4``, ``btb_ind_reset_5``
   * - RB-11
     - A block that the micro-op cache delivered commits while its decoded
       copy is still in the fetch queue or the aligner. Every kill measures
       age from the FTQ head, so the passed index counts as the youngest
       block, and the aligner cut the windows behind it and lost a micro-op
     - high
     - A kill drops every covered window in place, and the aligner holds a
       group that mixes passed and younger lanes. The micro-op cache holds
       the last micro-op of such a block until its decoded copy is
       dropped
     - ``align_passed_blocks``, ``align_passed_blocks_stall``,
       ``uopc_dual_commit``, ``top_uopc_ipc_fused_1``,
       ``top_uopc_ipc_fused_2``
   * - RB-12
     - A fused ``auipc`` and ``c.jalr`` pair is 6 bytes long, and without a
       length code for it on the resolution port its call pushes ``pc``
       plus 8
     - medium
     - The length code ``CfiLen6`` in the resolution port, the records and
       the models (Interface Specification, section 5.1)
     - ``top_len_fused6_call``
   * - RB-13
     - A lookup in the cycle of a BTB training write answers no hit for
       the whole bank
     - medium
     - The write takes only its own way, and a lookup of the written set
       takes the new entry from the write register
     - ``btb_random_1``, ``btb_overflow_flush_2``, ``btb_overflow_reset_3``
   * - RB-14
     - Up to one TAGE training transfer in three is dropped during the
       reset sweep
     - medium
     - The sweep holds for a transfer below its row, and training waits on
       ``train_ready_o`` for one cycle after the sweep pauses, so nothing is
       dropped
     - ``tage_sweep_busy_9``, ``tage_loop_3``
   * - RB-15
     - Indirect training after a flushed lookup hashes the P2 history, so
       its allocation goes where no lookup looks
     - medium
     - The lookup's index is kept in the meta of every indirect jump and
       training always writes there
     - ``btb_ind_4``, ``btb_ind_reset_5``
   * - RB-16
     - A window that joins a miss entry in the cycle the entry moves to the
       fill buffer, or is dropped, loses its user, and a prefetch can be
       sent for a line already in the fill buffer
     - medium
     - The entry is kept and moves again with the user, and the fill buffer
       is probed for the prefetch line
     - ``ifetch_join_at_move``, ``ifetch_join_at_drop``,
       ``ifetch_prefetch_buffered``, ``top_fill_compare``
   * - RB-17
     - The FTQ property bench drove the restart in the cycle of the
       redirect, while the FTQ takes the restart index a cycle ahead
     - low
     - The bench draws the next restart a cycle ahead, as gz_nextpc does
     - ``formal_sim_ftq_seed1``, ``formal_sim_ftq_reset``
   * - RB-18
     - A block delivered from the micro-op cache and cut at a direct jump it
       did not predict keeps the prediction flags of the lanes behind the
       cut, and the packet queue, which keeps one target a packet, ORs their
       targets into the jump's predicted target
     - high
     - The join marks only delivered lanes as predicted, and the packet queue
       asserts at most one predicted lane a packet
     - ``top_pred_domain_switch``, ``top_len_corr_calls``
   * - RB-19
     - A micro-op cache correction of a block that an older correction killed
       between F2 and the correction output redirects fetch to an entry
       outside the fetched range
     - high
     - The correction stage drops a correction whose block the kill of that
       cycle covers
     - ``top_weak_corr_pair_1`` (no assertion; fails on its cover point)

5 Review of the Integrated Build
================================

The integrated build was reviewed against the specification. The findings
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - CR-5
     - Hot loops run slower from the micro-op cache than from decode (2.6
       micro-ops a cycle) when committed lines wait for an empty F1, a full
       build buffer drops its oldest line, long blocks and short lines go to
       decode, and a fused call stops its block from being built
     - high
     - Writes beside the lookup, a buffer of 16 lines that refuses new lines
       when full and takes two a cycle, one lookup for up to four lines and
       32 micro-ops, fused pairs and kill-cycle lanes built. The target is
       missed (Known Issues, section 1.3)
     - ``uopc_write_rate``, ``uopc_dual_commit``,
       ``top_uopc_ipc_hot_1`` and the kernel tests (failing)
   * - CR-6
     - Without an instruction length in the records, calls push ``pc`` plus
       4, blocks run past their second not-taken conditional, and the first
       block after a restart fetches past a return on an empty stack
     - high
     - Length in BTB and micro-BTB entries, FTQ records, corrections and
       resolutions, links of ``pc`` plus 2, 4, 6 or 8, a block end after the
       second conditional, and an override of a kept block at a return on
       an empty stack
     - ``top_weak_rvc_return``, ``top_weak_fused_link``,
       ``nextpc_ras_overflow_trap``, ``top_len_*``,
       ``top_pred_ras_empty_restart``, ``top_pred_dr6_second_not_taken``,
       ``top_pred_cond_dense``
   * - CR-7
     - A replayed load loses its forced taint when a second redirect comes
       before it reaches T
     - high
     - Stage T keeps the address of each mistainted load until its replay
       commits, and a redirect that removes the replay arms it again
     - ``taint_replay``, ``taint_replay_kill``, ``top_replay_*``
   * - CR-8
     - No check that a kill never covers a micro-op past T, and an aligner
       correction one cycle after a younger micro-op cache correction is
       dropped
     - medium
     - Assertion ``a_no_kill_past_taint`` at the top level, a check of the
       same rule in the taint bench, and the correction register of gz_nextpc takes an older
       correction while a younger one is acted on
     - ``top_kill_past_taint_*``, ``top_kill_stress_*``,
       ``nextpc_corr_pair``
   * - CR-9
     - The whole design misses 400 MHz, and synthesis figures move between
       runs
     - medium
     - The restart index, full test, refetch test and restart read are
       registered a cycle ahead, and the held block's ITLB page match is kept
       in registers. Synthesis repeats exactly on the same text, and the seed
       spread is measured. The clock is missed (Known Issues, section 1.3)
     - ``make synth-gz_ifu``, ``make synth-spread-gz_ifu``,
       ``make pnr-gz_ifu``
   * - CR-10
     - Coverage excludes every line that holds ``return``
     - low
     - Named exclusions of the points that no coverage model counts, and an
       excluded point that is hit fails the run
     - ``make coverage``

6 Review of the Revised Micro-op Cache and Prediction Plan
==========================================================

The revised plan for the micro-op cache and the prediction records was
checked against the throughput target. The findings are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R3-1
     - A write that takes a lookup's column turns a hit into a miss, and
       every rebuild causes another
     - high
     - A lookup that misses while a write held one of its columns is read
       again and never built, and a line whose tag is valid is not written
     - ``uopc_write_rate``, ``top_uopc_r3_1_second_build``
   * - R3-2
     - A write beats the first lookup after a redirect and sends the restart
       block to decode
     - high
     - The first lookup after a redirect keeps every column, and the write
       waits that cycle
     - ``top_uopc_r3_2_pending_writes``, ``top_uopc_mispredict_latency``
   * - R3-3
     - Fusion-dense loops at late alignments cannot reach 7.2
     - medium
     - The bound counts bytes, and kernels below 7.2 are printed with their
       bound
     - ``top_uopc_ipc_fused_1``, ``top_uopc_ipc_fused_2``
   * - R3-4
     - A line built while its inner branch was taken ends early, and a
       continuation lookup refetches younger blocks
     - high
     - One lookup serves the whole block, and a line that ends before the
       predicted end is a miss once and is rebuilt
     - ``top_uopc_r3_4_inner_flip`` (failing)
   * - R3-5
     - Cutting a restart block at a return on an empty stack costs a
       refetch
     - medium
     - P2 cuts the block at the return without a refetch (CR-17)
     - ``align_cut``, ``uopc_merge_cut``, ``top_empty_ret_cross``,
       ``top_pred_r3_5_empty_switch`` (failing, as its returns are never
       predicted across the domain switch)

7 Code Review after the Micro-op Cache Rework
=============================================

The merge stage, the micro-op cache's F2 and packet queue, the replay unit,
the load classification rule, the known-issues list and the test lists were
read with the ``make ci`` run of that build. The findings are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - CR-11
     - A one-micro-op block that hits on the decode path right after a
       redirect waits in the merge stage for its decoded copy (13 cycles),
       because a committed block's FTQ index reads as the youngest once the
       head has passed it
     - high
     - A lap bit travels beside the FTQ index of windows, instructions and
       micro-ops. A copy whose block has been freed reads as older than the
       head, no kill covers it, and the merge stage drops it by its lap.
       The merge hold is removed
     - ``top_uopc_r3_2_pending_writes``, ``top_uopc_mispredict_latency``,
       ``align_passed_index_reuse``, ``top_reuse_passed_copy``
   * - CR-12
     - A fused ``auipc``/``jalr`` call trained at its ``auipc`` is corrected
       away by the aligner and the micro-op cache on every pass
     - high
     - The pair is trained at its ``jalr`` with the length of the ``jalr``,
       so the block ends on the ``jalr`` and keeps the whole pair, which both
       checks accept. The link is the address after the pair
     - ``top_weak_fused_uopc``, ``top_weak_fused_uopc_rand``
   * - CR-13
     - A block ending in a page-crossing instruction always misses in the
       micro-op cache
     - medium
     - The ITLB has a second match port for the next page, the fetch unit
       reports the way of the next page's first line, and the line records
       it (see R4-3)
     - ``uopc_page_cross``, ``ifetch_uopc_page_cross``,
       ``ifetch_uopc_page_cross_sv48``, ``top_xpage_hot_loop``,
       ``top_xpage_remap``, ``top_xpage_remap_fast``
   * - CR-14
     - Replay taint kept by address leaks to later loads and can be lost
     - high
     - The mistaint redirect flags the FTQ entry it opens, and gz_taint sets
       the taint mark of that entry's first micro-op. Every back-end
       redirect drops the flag, and nothing is kept by address
     - ``taint_replay``, ``taint_replay_kill``, ``taint_mistaint_full``,
       ``top_replay_*``, ``top_gadget_*``, ``top_policy_rand_*``,
       ``top_mistaint_*``
   * - CR-15
     - Instruction bytes lost after kills: a crossing second half decoded as
       illegal after a rewind, and the carry lost after a fetch-fault stop
     - high
     - A crossing block is held for the rewind, and the aligner's carry
       records survive kills that do not remove their block, corrections
       and fault stops
     - ``top_kill_stress_4``, ``align_fault_stop_kill``
   * - CR-16
     - Fetch runs past a return on an empty stack: some such returns are
       delivered without ``pred_taken``, and a BTB answer from a lost bank
       overrides a P0 stop
     - high
     - An answer that lost a way reaching the block never overrides, a P0
       block that ends at an empty-stack return is never overridden, and P2
       stops at the first such return on the P0 path
     - ``nextpc_lost_bank_seed1``, ``nextpc_lost_bank_seed2``, the
       past-return probe in every top-level test,
       ``top_empty_ret_btb_train``, ``top_empty_ret_btb_train_2``
   * - CR-17
     - The empty-stack cut of R3-5, built as an override and refetch, costs
       the refetch
     - medium
     - gz_nextpc publishes the cut (``cut_o``) with the kill of the younger
       blocks, and the aligner and the merge stage drop every micro-op after
       its position until the next kill or flush
     - ``align_cut``, ``align_cut_stall``, ``uopc_merge_cut``,
       ``top_empty_ret_restarts``, ``top_pred_r3_5_empty_switch``
   * - CR-18
     - The micro-op cache path is too large to lay out and misses the clock
     - medium
     - The stored form is kept through the join and the packet queue, whose
       body is in register-file macros, and expanded at the queue output.
       Units are laid out one by one, those past 40,000 cells at the reduced
       configuration. The clock is missed (Known Issues, section 1.3)
     - ``make synth-gz_uopc``, ``make pnr-NAME``, ``make equiv-NAME``

8 Review of the Revised Plan after the Micro-op Cache Rework
============================================================

The changes above were checked against the requirements. The findings are
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R4-1
     - A cut at a return that crosses the line end kills the only entry that
       fetches its tail, and fetch hangs
     - high
     - The cut keeps the next entry, truncated after the tail, with its first
       window fetched; where that entry cannot be kept, the block is
       overridden and refetched with its crossing window
     - ``top_empty_ret_cross``, ``top_empty_ret_cross_restart``,
       ``top_empty_ret_cross_restart_fast``, ``align_cut``
   * - R4-2
     - An override refetch of the first block after a restart costs 10
       cycles
     - none
     - No change: the first block's P0 prediction stands, and the
       empty-stack cut is the one exception
     - ``top_uopc_mispredict_latency``
   * - R4-3
     - A hit held for the next block's translation check misses the limit
       of 8
     - medium
     - The block's own lookup translates the next page through the second
       ITLB match port and checks the next set's tag, so no hold waits
     - ``top_xpage_restart_latency``, ``uopc_page_cross``
   * - R4-4
     - A registered trap lets one squashed bundle through
     - high
     - The trap is registered where it enters gz_nextpc, and the micro-op
       port presents nothing while it waits
     - ``uq_trap_hold``, ``top_trap_full_bundle``
   * - R4-5
     - A mistaint of a load into x0 replays without end
     - medium
     - The replay flag sets the micro-op's mark whatever its destination,
       and the map keeps x0 clean
     - ``taint_mistaint_x0``, ``top_mistaint_x0``,
       ``top_mistaint_x0_interrupt``

9 Code Review after the Replay, Cut and Page-Crossing Changes
==============================================================

The ``make ci`` run of that build was read, with every throughput log and
cycle account, the known-issues list, the taint ratio script, the fill
buffer's user tracking, the return stack's repair and clear, the merge
stage's intake and cut and the micro-op cache column checks. The findings
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - CR-19
     - A throughput window that opens after pass four measures a two-block
       kernel over its warm-up, because the blocks of a full FTQ, about
       ceil(24 / L) passes, are served by decode
     - medium
     - The figure is taken from pass ceil(24 / L) + 4 over at least 32
       passes, and the program generator runs each kernel long enough. Every
       kernel of a ``+figure=uopc_ipc`` run must also run a whole pass from
       the micro-op cache by that pass and stay on the cache path
     - every ``top_uopc_ipc_*`` test
   * - CR-20
     - Some kernels never run a whole pass from the micro-op cache and write
       no line in their steady passes (s170_a44, s114_a12, s220_a08,
       s096_a16, s128_a56)
     - high
     - The kill of the open build line ignores an empty open line, whose
       stale index could count as young and drop the line that the lanes
       of a kill cycle open. A restart inside a pushed line trims it to the
       micro-ops it keeps. Blocks read from the fill buffer or a refill are
       built (CR-22). A lookup that misses does not clear the end of its
       block for the sequence check. s170_a44 and s220_a08 leave the cache
       path at a run of blocks that each fall through from a crossing
       instruction (Known Issues, section 1.3)
     - ``top_uopc_ipc_hot_1``, ``top_uopc_ipc_hot_3``,
       ``top_uopc_ipc_rvc_1``, every ``top_uopc_ipc_*`` test
   * - CR-21
     - The cycle account files cycles with nothing to deliver under one
       cause, and the kernel miss count underflows at the window edges
     - medium
     - The account splits the cause into an empty FTQ (with the P0 event
       behind it), a stalled F0 (with what stalled it), a packet still in the
       queue and a short packet at a block end. A miss is counted when a
       block leaves F2 without a cache packet, so no count can underflow.
       The sources are open in the design (Known Issues, section 1.3)
     - ``top_uopc_ipc_fused_1``, ``top_uopc_ipc_fused_2`` and the other
       throughput tests
   * - CR-22
     - Blocks from the deferred fill buffer are never built, so a kernel
       with late commits reaches the cache after about twice ceil(24/L)
       passes
     - medium
     - Such blocks are built, and their lines take their ways from a check
       of the I-cache tags at the write (R5-1)
     - ``top_uopcb_fill_strand``, ``top_uopcb_fill_cross``,
       ``top_uopc_slow_*``, ``uopc_inclusion``, ``uopc_random_s1``,
       ``uopc_random_s2``, ``uopc_dr3_remap``, the inclusion probe in every
       top-level test
   * - CR-23
     - The clear of a domain switch acts in the cycle of the first redirect
       after it, and a repair from a checkpoint taken before the switch
       brings back the old count, so a tenant can return to an address
       pushed by another
     - high
     - Every checkpoint carries the clear epoch of gz_ras, and a repair from
       an older epoch restores an empty stack before it applies its action
     - ``ras_clear_repair_seed1``, ``ras_clear_repair_seed2`` (clear and
       repair in adjacent cycles in both orders and in one cycle, against
       the bench's stack model), ``nextpc_domain_switch``,
       ``top_pred_r2_4_domain_ras``, ``top_ras_clear_repair`` and
       ``top_ras_clear_repair_2`` (a mispredict in the cycle after the
       ``gzdomain`` write, the refetch one cycle later)
   * - CR-24
     - With 16 FTQ entries the fetch testbench reports a line installed with
       no user committed since its request and a line written into the fill
       buffer with no live or committed user
     - high
     - A fault of the testbench, which counted its blocks in flight as the
       distance from the head to the next index. That distance reads as zero
       when 16 blocks fill a 16-entry FTQ, so a new block took the index of
       the live head block, and the full-buffer step of
       ``ifetch_deferred_fill`` kept 20 blocks behind a held head. The
       testbench allocates only entries that the head has passed and fails
       when a block arrives for any other, and the full-buffer step uses 10
       blocks of two lines each where the FTQ cannot hold 20. The failures
       need two live blocks on one index, which the FTQ never presents at any
       size, so the fill buffer needs no change
     - every ``ifetch_*_ftq16`` test, with the unchanged ``ifetch_*`` tests
       at 24 entries
   * - CR-25
     - A window still in F2 when the head passes its block takes its lap
       from the head and reads as in flight, and nothing bounds how far a
       copy lags the head, so a passed copy can be taken as a new block at
       its index
     - high
     - gz_ftq gives the lap at allocation, and the fetch request, window,
       instruction, micro-op and block order carry it. gz_ftq holds its head
       while the oldest window at the fetch unit lags by 16 entries or more,
       so no copy lags by a whole lap (Gazipur-IFU Microarchitecture,
       section 4.1)
     - ``top_lap_held_copy``, ``top_lap_cross_hold``,
       ``top_lap_extra_window``, ``top_lap_extra_window_2`` (the FTQ head
       held for a passed window at the fetch unit),
       ``top_lap_fused_corrections``, ``top_lap_passed_correction``,
       ``top_reuse_passed_copy``, ``align_passed_index_reuse``,
       ``nextpc_lap_hold``, the FTQ lap checks of the nextpc bench, and
       ``a_copy_within_lap`` and ``tb_gz_lap_probe`` in every top-level
       test. The lap bound leaves only a correction picked in the cycle the
       head passes its block, which gz_align drops at its port by the lap of
       the corrected window (``align_passed_correction``,
       ``align_passed_correction_stale``). ``top_lap_passed_correction``
       requires that case at the top level and does not reach it (Known
       Issues, section 1.4)
   * - CR-26
     - Open corners of the empty-stack cut: a stale 4-byte slot over a
       2-byte return, a rewind held by a cut and a new rewind, a cut in the
       cycle of a correction or redirect, decoded lanes past a cut at the
       build port, and the held kill of a full FTQ's youngest entry. Returns
       that no predictor holds, such as a return run in both domains of a
       switch, are delivered on an empty stack without ``pred_taken``
     - medium
     - Every fetch block carries whether the stack was empty at its start.
       The aligner and the micro-op cache lookup correct the first return in
       such a block that is not its matching slot to its own address with no
       stack action, which holds P0 as a cut does. A return slot whose BTB
       length differs from the return is not the matching slot, so the
       correction kills the entry that a cut kept behind a stale 4-byte
       slot. A return in the last halfword that the BTB gives a length of 2
       is overridden with its crossing window instead of cut. A redirect or
       correction in the cycle of a cut drops it, and such a correction
       names an older block. The merge stage takes and drops the decoded
       lanes past a cut without passing them to the build. A rewind held
       back by a cut is replaced by a new rewind of the same cycle only
       when the new one names an older block
     - ``top_empty_ret_restarts``, ``top_empty_ret_uopc_line``,
       ``top_cut_stale_ret_len``, ``top_cut_stale_ret_short``,
       ``nextpc_cut_collide``, ``top_cut_rewind`` and ``top_cut_redirect``
       (program ``cut_lines``, whose return blocks P2 cuts in every pass),
       ``top_cut_correction``, ``top_cut_build_port``,
       ``top_kill_held_10``, ``top_kill_held_12``, ``a_build_before_cut``,
       ``uopc_merge_cut``
   * - CR-27
     - The bimodal base is kept per block start, so a constant conditional
       in a block entered elsewhere after a mispredict has no counter
     - medium
     - The TAGE base is indexed by the line with a counter for each
       halfword of its two regions, read at P1 and picked at P2 by the
       offset of each slot's conditional in the BTB answer. The tagged
       tables stay by block start and history
     - ``top_cond_dense``, ``top_tage_region_pair``,
       ``top_tage_region_pair_fast``, ``tage_region_10``,
       ``tage_region_reset_11``
   * - CR-28
     - The hot-loop taint ratio compared the worst kernels of two runs whose
       back-end timing differed
     - medium
     - With ``+keyed_draws`` the back-end model draws every delay of a
       micro-op from a hash of the seed and its commit-order index, so the
       fences of the policy shift no later delay. Every kernel of every
       throughput program is compared on its own, within 3%.
     - ``top_taint_ratio_hotloop_1``, ``_hotloop_3``, ``_hotwide_1``,
       ``_hotwide_2``, ``_hotrvc_1``, ``_hotrvc_2``, ``_hotfused_1``,
       ``_hotfused_2``
   * - CR-29
     - The force-taint flag runs through fetch, align, decode and the join
       though nothing reads it. The fetch queue's dead-window and
       ``carry_only`` logic and the aligner's stale-slot handling are never
       reached. The head lap is tracked in four units and the cut compare
       written twice
     - low
     - The flag and the unreached logic are removed. The lap of the head is
       kept in gz_ftq and sent to the other units as ``ftq_head_lap``, and
       ``gz_past_cut`` in gz_pkg serves the aligner and the merge stage.
       Assertions check that killed windows are the younger end of the fetch
       queue and of the aligner buffer
     - the align, dec, ifetch, nextpc and uopc unit tests, the top-level
       kill, replay, length and review tests and ``top_rand_*``
   * - CR-30
     - ``make synth-gz_ifu`` misses by 1,219.8 ps from the history restore
       into the indirect predictor's counters and valid bits, and gz_uopc
       (F1 column checks), gz_nextpc, gz_merge and gz_dec miss on their own
     - high
     - The indirect counters and valid bits are read at P1 with their writes
       a cycle late, and the entry address is gated by the lookup. Line D of
       the micro-op cache is two steps from line B, and the packet count and
       last micro-op are found in F2. Each correction source has its own
       take term and one-hot restart entry, and the FTQ read ahead passes
       the allocation on entry by entry. The merge stage picks its head
       source by a one-hot order head and its lane flags by drop pattern, the
       packet queue lets its pop select last, and the steering unit writes
       the held block's end a cycle late. The history flag copies are joined
       by synthesis. The units and paths that miss are listed in Known
       Issues, section 1.3
     - ``make synth-gz_ifu``, ``make synth-gz_btb``,
       ``make synth-gz_uopc``, ``make synth-spread-gz_nextpc``,
       ``make synth-spread-gz_merge``, ``btb_ind_4``, ``uopc_random_s1``,
       ``uopc_merge_cut``, ``top_uopc_mispredict_latency``,
       ``top_mispredict_latency``

10 Review of the Revised Plan after the Replay and Cut Changes
==============================================================

The changes above were checked against the requirements. The findings are
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R5-1
     - Build entries from the fill buffer can be stranded by a younger copy
       of their block, built after the line was installed, or by a drop or
       snoop between read and build
     - high
     - The head entry checks the I-cache tags for its line, and the next
       line when it crosses, and takes the ways from that check. A committed
       head that does not find them within 16 cycles is discarded, and an
       assertion bounds its wait at 22 cycles that carry no redirect. A
       snoop discards every entry that waits for the check
     - ``uopc_inclusion``, ``uopc_random_s1``, ``uopc_random_s2``,
       ``uopc_dr3_remap``, ``top_fill_*``, ``top_uopc_slow_*``,
       ``top_uopcb_fill_strand``
   * - R5-2
     - A crossing line from the fill buffer records no way for its next
       line, and its rebuild is never written because its tag is valid
     - high
     - A crossing line checks and takes both ways. A line whose lookup
       failed its way check is rebuilt whole, and the rebuild differs from
       it in the ways, so it is written over it
     - ``top_uopcb_fill_cross``, ``top_uopc_ipc_rvc_1``, the inclusion
       probe in every top-level test
   * - R5-3
     - A block is accepted from the queue's output register in its ninth
       cycle, so with a commit delay of 15 and one training cycle an entry
       lives 25 cycles and 24 entries carry 0.96 block a cycle
     - high
     - The budget is 9 + D + 1 <= 24, and the fast throughput runs commit
       each block within 14 cycles of receiving it
     - ``top_uopc_ipc_wide_*``, ``_rvc_*``, ``_fused_*``
   * - R5-4
     - Training one halfword counter of a region row overwrites the others
       with the values saved at prediction
     - medium
     - A training writes only the counters it moves, through the bit mask of
       the register file, so the other counters keep their latest values
       (Microarchitecture, gz_tage, section 5.1)
     - ``top_tage_region_pair``, ``top_tage_region_pair_fast``,
       ``tage_region_10``, ``tage_region_reset_11``
   * - R5-5
     - A kernel with a bound below 7.2 is held to nothing
     - medium
     - Every such kernel of a ``+figure=uopc_ipc`` run must reach 95 per
       cent of its bound, and the cycle account names the cause of every
       cycle below 8 on every kernel
     - every ``top_uopc_ipc_*`` test with a target

11 Code Review after the Lap and Cut Changes
============================================

The interface was read against the RTL with legal input sequences of the
back end, the code and the address spaces, and the sign-off runs were read
against the requirements. The findings are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - CR-31
     - A trap at a younger micro-op, then an interrupt at an older one, from
       U into M with ``TAINT_TRAP_ARGS`` set. A restart that reports the
       fetch privilege, which the first trap has already raised, as the old
       privilege leaves the handler's argument registers untainted, and a
       load through them gets no fence
     - high
     - The old privilege of a restart is that of the FTQ entry at its
       position. A surviving interrupt, which is taken after its micro-op,
       and the first trap after reset keep the fetch privilege. The unused
       fetch privilege port of gz_nextpc and the lint waivers that hid it
       are removed
     - ``nextpc_older_after_trap``, ``nextpc_interrupt_after_return``,
       ``top_trap_order_taint_1``, ``_2``, ``top_trap_order_fence_1``,
       ``_2``
   * - CR-32
     - An indirect jump resolved as a mispredict and then removed by an
       interrupt with ``survive`` 0 trains the indirect predictor, and a
       conditional in the same place trains TAGE, so a target that no
       committed jump reached is predicted
     - high
     - A record or conditional slot at the end offset of a block that a
       redirect without ``survive`` cut trains no predictor. Records before
       the end offset, and the end of a block whose redirect survived,
       train
     - ``nextpc_trap_flip``, ``top_removed_jump_1``, ``_2``, ``_3``
   * - CR-33
     - A rewind to a block that the micro-op cache delivered, while a
       younger decode-path block leaves the first half of a 32-bit
       instruction at the aligner, keeps that half as the carry, and the
       refetched block is decoded from it, so an instruction is lost and
       another made up on the correct path
     - high
     - At a partial kill that names a block the aligner has no record of,
       the carry is dropped when the kill removes any block whose window
       was taken, because windows arrive in FTQ order. An assertion checks
       that a carry joins only its own block or the next one
     - ``align_skip_kill_carry``, ``align_skip_kill_carry_mid``,
       ``align_skip_random``, ``align_skip_random_stall``,
       ``align_skip_fault_stop_kill``, ``align_skip_cut``. No top-level
       test reaches the sequence (Known Issues, section 1.4, aligner carry
       at the top level)
   * - CR-34
     - After ``fence.i`` or a ``satp`` change a BTB entry can name any
       offset. A taken end at the first halfword of a block that completes
       an instruction begun in the block before hangs the merge stage, and a
       not-taken end at a 2-byte branch that the BTB calls 4 bytes long loses
       the instruction after it
     - high
     - The aligner and the micro-op cache check every predicted block end
       against the code. A not-taken end must start an instruction of the
       predicted kind and length, and an end inside the instruction begun
       in the block before corrects that instruction. Such corrections fall
       through and record the block as not taken. A block refetched behind
       a crossing instruction that A1 has already picked, whose first window
       arrives with the carry and ends inside that instruction, raises the
       same correction when that window reaches the head of the buffer
     - ``align_stale_end``, ``align_stale_end_stall``,
       ``align_stale_end_refetch``, ``align_stale_end_rekill``,
       ``align_stale_end_rekill_passed``,
       ``uopc_stale_end_ghost``, ``uopc_stale_end_stop``,
       ``uopc_stale_end_random``, ``top_stale_end_smc_1``, ``_2``,
       ``top_stale_end_spaces_1``, ``_2``
   * - CR-35
     - A predicted jump to an ``lpad`` two bytes past a 4-byte boundary
       passes the landing-pad check, although Zicfilp requires the landing
       pad on a 4-byte boundary
     - high
     - The guard's check takes a landing pad only where bits 1:0 of its
       ``pc`` are clear
     - ``guard_lpad`` (and the random guard tests, which require a
       misaligned landing pad to be held), ``top_lpad_misaligned_1``,
       ``_2``
   * - CR-36
     - Blocks committed before a flushing domain switch reach the FTQ head
       after the flush and write BTB entries of the old domain, so the flush
       does not leave the BTB empty of them (``top_pred_domain_switch`` in
       the coverage build)
     - high
     - A block whose domain is no longer current writes no BTB, indirect or
       micro-BTB entry. A write that already waits for its port is kept
       across a switch and withdrawn only in a flush cycle
     - ``nextpc_switch_train``, ``nextpc_switch_train_keep``,
       ``top_pred_domain_switch`` (also in ``make coverage``)
   * - CR-37
     - Sign-off runs in which ``rst_ni`` is a false path, each unit port has
       40 % of the period outside, so that a path between two units can take
       120 % of it with both units meeting, setup fails only at WC, and the
       unit proofs are of older RTL, are weaker than required
     - high
     - ``rst_ni`` keeps the port delays of every input, so recovery,
       removal and the paths on which it is data are timed in every layout.
       ``make timing-gz_ifu`` times the whole netlist at WC and BC, setup
       and hold, which covers the paths between units before layout. A
       negative setup or hold slack at any corner fails a layout. Every unit
       is laid out and proved on the RTL that holds these changes
     - ``make pnr-NAME``, ``make timing-gz_ifu``, ``make equiv-NAME``
       (Implementation, sections 5 to 7)

12 Faults Found at Other Seeds
==============================

The random tests of the unit benches and the top level were run at seeds
other than their registered ones (Known Issues, section 1.4). The design
faults shown there are listed in the following table with their fixes.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - SW-1
     - Two flushes in consecutive cycles, the second for an older position
       (Interface Specification, section 5.5). A build stage that keeps its
       open line at the second flush but clears the line's pending cut
       writes a line of a squashed block when a new block takes the same FTQ
       index
     - high
     - Every flush marks the open line for a cut, so the line is cut at the
       second restart as at the first
     - ``uopc_truncate_4``, ``uopc_dr3_remap_4``, ``_12``, ``_18``
   * - SW-2
     - Wrong-path resolutions of a block that come before its mispredicted
       resolution take all three outcome records of its FTQ entry, so the
       record that ends the block and its BTB write are dropped, and the
       BTB never learns the block's first conditional
     - medium
     - A mispredicted resolution first frees the records of its entry at
       higher offsets, which can only be on the wrong path
     - ``top_probe_block_end_11``, ``nextpc_soak_seed1``
   * - SW-3
     - A tagged TAGE entry made while its block holds one conditional keeps
       a weak not-taken placeholder for its second slot. Once the BTB learns
       an earlier conditional, the constant branch moves to that slot and is
       predicted by the placeholder, and entries allocated from it copy
       it
     - medium
     - A new entry gives a second slot without an outcome the direction of
       that branch's base counter unless the provider's counter is strong,
       and an entry that is written turns a weak second-slot counter to the
       saturated base direction
     - ``top_probe_cond_const_12``, ``tage_rank_14``
   * - SW-4
     - With the FTQ head held on a block until the back end receives a
       younger micro-op (Interface Specification, section 5.4), a decoded
       copy of the lap before, still lagging at the same FTQ index, ends
       after the merge stage has marked the new block's copy for dropping
       and clears that mark, so the new block's micro-ops are delivered
       twice
     - high
     - The mark is cleared only by a dropped copy of the lap it was set for
     - ``uopc_page_cross_14`` (with the back-end rule of section 5.4 in the
       micro-op cache bench)

13 Faults of the Snoop Rule and of Correction Training
======================================================

The faults below break the snoop rule of the Interface Specification,
section 9.2, and the BTB training of a decode correction. They are listed in
the following table with their fixes and the rule each fix keeps.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - ST-1
     - A hot loop runs from the micro-op cache, a store changes one of its
       instructions, and the snoop of that line is accepted in the cycle in
       which fetch accepts the loop's block again. Fetch reads the old line,
       which section 9.2 allows, and its micro-ops go to the micro-op cache
       build. The block's stale mark, set by every snoop and every drop of
       the whole I-cache, is cleared by the fetch acceptance on the same
       edge, so the snoop is lost and the old micro-ops are built. Later
       passes deliver the new instruction from decode, and then the micro-op
       cache delivers the old one
     - high
     - The fetch acceptance of a block sets its stale mark when a snoop or a
       drop of the whole I-cache (``fence.i``, ``sfence.vma``) comes in the
       same cycle, so the block is not built. The fix keeps the rule of
       section 9.2 that old data of a snooped line is never installed and
       never delivered after the line's new data, and the program order of
       correct-path micro-ops (Interface Specification, section 4.1)
     - ``uopc_snoop_accept``, ``uopc_drop_accept``,
       ``top_snoop_accept_timed``, ``top_snoop_accept_sweep_1`` to ``_3``
   * - ST-2
     - A stale BTB entry names a taken end in the second half of a new
       32-bit ``bne``. The decode correction at the ``bne`` (kind
       ``CfiCond``, next PC the fall-through) trains the BTB with a
       conditional whose target is its own fall-through. A taken resolution
       of the ``bne`` writes no BTB entry, because a conditional slot of the
       prediction lies at the block end, so the branch is mispredicted on
       every taken pass
     - medium
     - A correction at a conditional writes no entry with the fall-through,
       and removes the BTB entry that named the stale end when that end lies
       in the corrected instruction. A correction that falls through with no
       branch removes the entry at the named end as well, or at its own
       position when the BTB named no end in it. A second conditional counts
       as a named end only when the block stops at it. A 32-bit instruction
       in the last halfword that is corrected to fall through, with no end
       named inside it in its own line, removes the entry at the start of
       the next line, whose block is removed and never trains. A taken resolution of a
       conditional that the BTB predicted taken at the block end, which is
       mispredicted only by its target, writes the entry again with the
       resolved target. The fix keeps the rule that the BTB entry of a
       conditional branch holds its taken target or is absent
       (Gazipur-IFU Microarchitecture, gz_nextpc, section 3.7)
     - ``nextpc_train_cond_tail``, ``_rvc_cond``, ``_none_tail``,
       ``_cond_unnamed``, ``_cond_last_slot``, ``_cross``, ``_res_target``,
       ``_res_not_taken``, ``top_btb_cond_target_remap_1``, ``_2``,
       ``top_btb_cond_target_smc_1``, ``_2``
