==========================
Gazipur-IFU Design Review
==========================

1 Method
========

The plan was reviewed against the requirements by reviewers who had no part
in it. They worked concrete cases through it, recomputed its budgets, and
reported only faults that they could show with a failing case. A second review
of the plan added six cases. Every fault is listed below with the change it
caused and the test that covers it. A test named here is in the ``make test``
list unless the row says otherwise.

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

The built RTL was reviewed against the specification after the first landing.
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
     - The types, encodings and floating-point groups moved to
       ``gz_dec_pkg``, leaving 456 lines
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
     - A partial kill of a reused FTQ index took a stale carry in the aligner
       and skipped an instruction
     - high
     - The aligner drops a block's carry record when the FTQ head passes it
     - ``top_legacy_ipc``, ``top_rand_branch_1``
   * - RB-7
     - An exception micro-op of a block killed by the front end halted decode
       until the next back-end redirect, which never came
     - high
     - A kill of the halting block ends the halt
     - ``top_pred_rand_1``, ``top_uopc_rand_1``
   * - RB-8
     - After the predictors, the micro-op cache, the taint map and the guard
       were integrated, the whole design missed 400 MHz by 248.7 ps over
       1,720 endpoints, from the redirect register into the fetch unit's F0
       registers and from the taint record into its checkpoints
     - medium
     - The next restart is worked out a cycle ahead and registered, fetch
       takes its set index, tag address and ITLB key from the request with
       one select, the merge bundle comes from registers, and the micro-op
       cache's pick and hit check were split over F1 and F2; the remaining
       miss is listed in the known-issues list
     - ``make synth-gz_ifu`` (-156.9 ps, 121 endpoints)
   * - RB-9
     - The return stack pushes ``pc`` plus 4 for every call, which is wrong
       for ``c.jalr`` and for a fused ``auipc``/``jalr``, and its repair
       restores the top entry only
     - medium
     - Not mended; listed in the known-issues list
     - ``top_weak_rvc_return``, ``top_weak_fused_link``,
       ``top_weak_ras_repair`` (failing)
   * - RB-10
     - The TAGE reset sweep paused in every training cycle, so steady
       training held it off for good, and a free indirect-predictor entry
       answered an unknown confidence in its training record
     - medium
     - The sweep pauses only for writes to rows it has cleared, at most two
       cycles, and a free entry answers confidence 0
     - ``tage_sweep_busy_9``, ``btb_ind_4``, ``btb_ind_reset_5``
