=========================
Gazipur-IFU Known Issues
=========================

1 List
======

Failing tests, missed targets, features not built and weaknesses shown by
review, probes or reasoning are listed in the following tables, a line and a
reason each. A test listed here runs in ``make test`` and is reported as a
known issue (``dv/known_failing.list``).

1.1 Failing tests
-----------------

The tests below fail and stay in the suite.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_uopc_ipc_hot_1``, ``top_uopc_ipc_hot_3``,
       ``top_uopc_ipc_fused_1``,
       ``top_uopc_ipc_fused_2``
     - the micro-op cache throughput target is missed on some kernels whose
       bound allows it, a kernel with a lower bound misses 95 per cent of
       it, or a kernel reaches the cache path after pass ceil(24 / L) + 4
       (section 1.3)
   * - ``top_uopc_slow_hotloop_1``, ``top_uopc_slow_hotloop_3``
     - with commits 40 cycles late, s170_a44 and s220_a08 of
       ``top_uopc_slow_hotloop_3`` never run a whole pass from the micro-op
       cache, for the cause of section 1.3, and s127_a16 runs it in pass 10
       against 7. In ``top_uopc_slow_hotloop_1``, s176_a52 runs it in pass 8
       against 6, and s256_a20 leaves the cache path in 17 later passes.
       The cause of the late passes and of the departures is not known
   * - ``top_uopc_r3_4_inner_flip``
     - after its inner branch turns, the kernel leaves the micro-op cache
       path for 11 passes against 8. Its first block's line is rebuilt and
       waits for the commit of its block, which the full FTQ of three-block
       passes keeps about eight passes behind the lookups, and the two
       blocks after it start at a line base, so they miss by the sequence
       rule while the first one misses
   * - ``top_pred_r3_5_empty_switch``
     - the program switches the domain on every pass, so no block is served
       from the micro-op cache and the test measures no restart from it
       (section 1.4, one BTB owner for each branch). Its decode-path
       restarts all meet 12 cycles. ``top_pred_r3_5_empty_switch_8``, which
       switches on every eighth pass, measures the restarts from the cache
       and passes
   * - ``top_weak_ras_repair``
     - a limit of the top-of-stack checkpoint and overwrite repair that the
       requirements name: a wrong path that pops twice and pushes once leaves
       its link in the entry below the restored top
   * - ``top_lap_passed_correction``
     - the case is not reached. No aligner correction names a block that
       the FTQ head has passed, and gz_align drops such a correction
       before the port that the cover point reads (section 1.4, correction
       from a passed copy)
   * - ``top_weak_corr_pair_2``
     - the program does not produce an aligner correction one cycle after a
       younger micro-op cache correction, because the micro-op cache corrects
       only blocks it delivers; the case is reached and checked by the unit
       test ``nextpc_corr_pair`` and at the top level by
       ``top_weak_corr_pair_1``

1.2 Features not built
----------------------

The features below are specified but not built.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Effect
   * - Equivalence of the whole design
     - ``make equiv-gz_ifu`` is not run on the final RTL. On a build before
       it the check gave no answer within 1,800 s, because the synthesis
       stages do not declare the macros and guide no proof. The whole design
       is laid out by its units, so there is no routed netlist of gz_ifu,
       and the units are proved one by one at their layout sizes
       (Implementation, section 7)
   * - Next-line prefetch across a page
     - next-line prefetch never crosses a 4 KiB page, although F0
       translates the next page for the micro-op cache's hit check

1.3 Targets and checks
----------------------

The items below are measured or run, and miss or are only partly done.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status
   * - Micro-op cache throughput, 7.2 micro-ops a cycle
     - missed. Measured from pass ceil(24 / L) + 4 over
       at least 32 passes, 7 of the 125 kernels of the eight throughput
       tests whose bound reaches 7.2 miss it, the worst s170_a44 of ``top_uopc_ipc_hot_3`` at 2.73.
       ``top_uopc_ipc_wide_1``, ``_wide_2``, ``_rvc_1`` and ``_rvc_2``
       reach it on every kernel and pass, and ``top_xpage_hot_loop`` gives
       7.40. Two of the six kernels with a lower bound miss 95 per cent of
       it. The kernels that miss are listed with their causes in the
       table after this one
   * - Hot loop no slower than on the legacy path alone
     - missed by a loop with a run of blocks that each fall through from an
       instruction crossing into the next line. Such a loop returns to the
       decode path in every pass (section 1.4, runs of crossing blocks) and
       takes up to four cycles a pass more than on the legacy path alone (29
       against 27 cycles for five lines, 23 against 19 for four). The
       figures come from runs of such loops outside the test list, and no
       test measures them
   * - 400 MHz at the slow corner, whole design, synthesis
     - missed. ``make synth-gz_ifu`` on commit 388fb9f gives -194.5 ps
       (1,335,547 cells, layout estimate -45 ps) on the tag check of the
       build buffer, from ``u_uopc.u_build.stage_slot_q[2]`` through
       gz_ifetch into ``u_uopc.u_build.check_hit_q`` (45 cells)
   * - Paths between units, before layout
     - missed. ``make timing-gz_ifu`` on the same netlist misses hold at BC
       by 0.8 ps from ``u_uopc.u_queue.write_q[13]`` into a register-file
       macro of the packet queue, whose Liberty model holds one corner. The
       layout of gz_uopc meets hold at BC. Every path that does not start at
       ``rst_ni`` meets setup (+277.6 ps at WC on the tag check of the build
       buffer, +928.9 ps at BC) and hold at WC (+52.3 ps)
   * - Reset paths in the timing of the whole netlist
     - no check of the reset. ``make timing-gz_ifu`` times the reset net as
       synthesis leaves it, and the constraints give ``rst_ni`` no driving
       cell. On commit 388fb9f one buffer of size 2 drives the 18,196 reset
       pins, and the paths from ``rst_ni`` miss by up to 53.7 ns
       (recovery at WC, into ``u_btb``). A netlist in which ``rst_ni``
       drives those pins with no buffer passes every reset check of the
       same target, because the net then has no delay. The unit layouts
       buffer the reset net and meet recovery and removal
   * - 400 MHz at the slow corner, units alone
     - missed by four units at the product size on commit 388fb9f
       (Implementation, section 5.7). gz_ifetch misses by 437.1 ps
       (``uopc_next_line_i[2]`` to ``uopc_next_hit_o``, 22 cells, an
       input-to-output path), gz_uopc by 184.0 ps
       (``u_store.look_set_q[5]`` to ``f2_q[3930]``, 37 cells), gz_merge by
       35.7 ps (``dec_bundle_i[343]`` to ``build_o[1416]``, 12 cells) and
       gz_align by 21.7 ps (``window_i[147]`` to ``slot_q[3][204]``, 19
       cells). gz_nextpc meets at the product size and misses by 71.3 ps at
       the reduced size (``btb_rsp_i[243]`` to ``u_restart.rewind_kept_q``,
       30 cells), and its layout meets
   * - Layout of the units
     - every unit routes with no router violation at its layout size
       (Implementation, section 6.4). Three miss. gz_ifetch, laid out on
       commit 388fb9f, misses setup by 590.3 ps at WC
       (``uopc_next_line_i[0]`` to ``uopc_next_hit_o``, 29 cells) and by 84.8
       ps at BC (``uopc_next_line_i[2]`` to ``uopc_next_way_o[1]``, 26
       cells). gz_uopc, laid out on commit 5c860dc with the same netlist as
       on commit 388fb9f, misses setup by 485.7 ps at WC and 21.7 ps at BC
       (``fetch_info_i[94]`` to ``ready_o``, 33 cells) and by 428.3 ps at WC
       on the data path from ``rst_ni`` to ``ready_o``. gz_merge, laid out on
       commit 90e1d2c with the same netlist, misses hold by 23.9 ps at WC
       from the input ``pkt_i[305]`` into ``out_uop_q[305]``. Its best figure
       on that path is -17.9 ps, from a second layout of the same netlist
       with a hold margin of 30 ps (``PNR_FLOW_ARGS=HOLD_SLACK_MARGIN=30``),
       which is not the setting of ``make pnr-gz_merge``
   * - Layout of the whole design
     - the whole design is laid out by its units at their layout sizes,
       because ``make pnr-gz_ifu`` at the product size was stopped twice by
       the machine's memory in placement on an earlier build (-1,171.0 ps
       setup at WC there, after placement with ideal clocks)
   * - Cover points of the prediction probe bench
     - ``block_end_checked`` is reached by ``make test`` on the bench of
       ``dv/top/tb_gz_ifu_pred.f``, which ``make coverage`` does not build,
       so it is waived in ``dv/coverage/cover_waivers.txt`` (Top-Level
       Verification, section 12.1)

The kernels of the throughput tests that miss their target are listed in
the following table. Every figure was measured by ``make
test-NAME`` on the named test, with the pass of the first whole pass from the
micro-op cache and the cause that the cycle account and the traces give. No
kernel but s170_a44 and s220_a08 misses in the cache in its window.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 8 52

   * - Test
     - Kernel
     - Figure
     - Pass
     - Cause
   * - ``top_uopc_ipc_hot_1``
     - s040_a44
     - 6.67
     - 3
     - 68 of 204 cycles are short packets at block ends, half after the
       loop's taken branch and half at a line end
   * - ``top_uopc_ipc_hot_1``
     - s256_a20
     - 7.19
     - 4
     - 165 of 1,188 cycles are short packets at block ends, and F0 waits
       for the lookup in 33
   * - ``top_uopc_ipc_hot_3``
     - s033_a32
     - 6.80
     - 3
     - 78 of 195 cycles are short packets at block ends
   * - ``top_uopc_ipc_hot_3``
     - s114_a12
     - 7.11
     - 3
     - 99 of 529 cycles are short packets at line ends
   * - ``top_uopc_ipc_hot_3``
     - s170_a44
     - 2.73
     - never
     - every line of the loop is built and its lookups hit. A run of blocks
       each falls through from an instruction that crosses into the next
       line, so the first of them is held with the rest behind it, their
       packets (two a block) fill the 8-entry packet queue before a block
       that does not cross hits, and fetch returns to the held block on the
       decode path in every pass. The aligner cannot start a block at the
       second half of an instruction it never saw, so the hold cannot pass
       from one crossing block to the next. The account's "not built" for
       these cycles is the stale reason of an earlier miss
   * - ``top_uopc_ipc_hot_3``
     - s220_a08
     - 4.82
     - never
     - as s170_a44, with the run of crossing blocks across a page
   * - ``top_uopc_ipc_fused_2``
     - s048_a48
     - 6.88
     - 3
     - 47 of 252 cycles are short packets at block ends, 14 wait for a
       packet still in the lookup

The kernels with a bound below 7.2 that miss 95 per cent of it do so by
short packets at line ends and packets still in the lookup: s024_a56 of
``top_uopc_ipc_fused_1`` gives 5.44 against 6.17 (bound 6.50, 59 and 44 of
277 cycles), and s032_a56 of ``top_uopc_ipc_fused_2`` gives 5.62 against
6.08 (bound 6.40, 86 and 29 of 245 cycles), both measured by ``make
test-NAME`` on the named test.

1.4 Weaknesses
--------------

The weaknesses below are open. Each is shown by a probe or by
reasoning.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Tag check of the build-buffer head
     - the check reads the head entry's physical lines from the buffer,
       selects their sets among the 64 of the I-cache tag flops and compares
       eight tags for each in one cycle into flops of gz_uopc_build. The
       path has not been synthesized. A snoop discards every
       buffer line that waits for the check, whatever line it names, and
       keeps blocks read from outside the I-cache from being built until
       they are taken again
   * - Waiting head of the build buffer
     - a committed head that waits for its I-cache lines holds every line
       behind it for up to 16 cycles, so a loop whose lines arrive late
       through the fill buffer can fill the buffer and have lines refused
   * - Replay mark dropped by a redirect
     - gz_taint marks a replayed load by its FTQ entry only, so any back-end
       redirect before the load is delivered drops the mark. A load under a
       branch that is mispredicted in every pass is reported and replayed
       once a pass, at the cost of a refetch each time. Progress of a replay
       therefore relies on the back end: an unbounded run of older redirects
       could keep a load from committing, and the back-end model sends at
       most one such redirect a load until it commits
   * - Kill after taint
     - gz_taint cannot recall micro-ops it has taken; ``a_no_kill_past_taint``
       in gz_ifu and the taint bench check that no kill covers them. The
       taint proofs hold ``kill_i`` low, so the lane drop is checked by
       simulation only
   * - Rewind held back by a cut, then a new rewind
     - a rewind that a cut holds back is replaced by a new rewind of the
       same cycle only when the new one names an older block (Design Review,
       CR-26), but no top-level program sends the second rewind in the cycle
       after the held one (cover point ``cut_rewind_then_rewind``), so the
       rule is not exercised at the top level
   * - Correction from a passed copy
     - gz_align drops at ``dec_corr_o`` a correction whose block the FTQ
       head has passed, read from the lap of its window, and ends its stop
       (``align_passed_correction``, ``align_passed_correction_stale``). No
       top-level program reaches the case, and by the rules of the micro-op
       cache, section 8, none is expected to: the commit pointer stays on
       the youngest committed micro-op until the back end receives a younger
       one (Gazipur-IFU Interface Specification, section 5.4), and the
       micro-ops behind a corrected instruction come only after the
       correction. ``top_lap_passed_correction`` requires the case and fails.
       The late correction of a refetched block end relies on the same rule:
       if the block of the crossing instruction were passed before the
       refetched block arrived, the correction would be dropped and the
       stale end kept
   * - Lap bound below the fetch unit
     - gz_ftq bounds the lag of the oldest window at the fetch unit to 16
       entries, and relies on a passed copy leaving the aligner, the decoder
       and the merge intake within the 8 remaining head moves. That follows
       from their order and their drop rules and is checked by
       ``tb_gz_lap_probe`` in every top-level test, not proved. The hold of
       the FTQ head is reached at the top level by ``top_lap_extra_window``
       and ``top_lap_extra_window_2``, where a stale 4-byte slot over a
       ``c.j`` in the last halfword makes fetch read a window of the next
       line that the micro-op cache hit does not check
   * - Extra window of a stale crossing slot
     - a BTB slot that still gives a 4-byte jump in the last halfword of a
       line over a taken ``c.j`` is neither corrected nor mispredicted, so
       it is never retrained. Each decode-path fetch of its block reads the
       first window of the next line, requests that line from the L2 when
       it misses, and installs it in the I-cache although no instruction of
       it is used. Once that window lags the head by 16 entries, commit
       waits for the rest of the L2 latency (3,863 of 17,276 cycles in
       ``top_lap_extra_window``)
   * - Stale end inside an instruction of a delivered block
     - the correction of a block end that lies inside the instruction begun
       in the block before is raised by the aligner at that instruction. If
       the block before were delivered from the micro-op cache and committed
       before the aligner picked that instruction, no correction would
       follow and the merge stage would wait. The cache's steering holds a
       block that falls through from a crossing instruction until the block
       behind it hits, and that block misses, so fetch returns to the held
       block on the decode path. No bench or program has reached the case,
       and the micro-op cache bench fails on it. In ``top_stale_end_hit``
       the block before is delivered from the cache in every pass, also
       after the rewind to the held block, and its decoded copy is
       corrected before its commit, which needs a micro-op of a younger
       block at the back end
   * - Unit benches at other seeds
     - the random tests of every unit bench were run at seeds other than
       their registered ones: gz_align, gz_uopc, gz_nextpc, gz_btb and
       gz_guard on seeds 2 to 20, gz_ifetch and gz_tage on 2 to 12, gz_taint,
       gz_dec, gz_uq and gz_guard on 2 to 60 with 26 knob mixes, and gz_btb,
       gz_nextpc and the RAM wrappers on 21 to 50. Every check that failed
       there has its cause fixed, in the design (Design Review, section 12)
       or in the bench, and the failing seed is registered where the design
       was at fault. Many runs
       miss only the minimum event counts of their test: ``nextpc_cut_collide``
       meets them at 5 of 30 seeds, ``nextpc_rewind`` at 17, the nextpc soak
       tests at 19, ``uopc_page_cross`` fails them at 17 of 24 seeds, and
       ``taint_mistaint_full`` once in 59. ``taint_reset`` and
       ``taint_wide_regs`` do not catch a dropped rs3 writer in the taint
       closure, which the other taint tests catch
   * - Commit pointer of the micro-op cache bench
     - the bench keeps its FTQ head on a block that ends with a crossing
       instruction until the next block delivers a micro-op, as the
       Interface Specification, section 5.4, requires of every block, but
       lets other blocks retire as soon as their micro-ops are delivered,
       because holding all of them leaves two tests short of their minimum
       counts. Its decode model can also hand out a crossing instruction
       before the next block's window exists, which the aligner cannot
   * - Top-level tests at other seeds
     - 1,708 top-level runs at seeds 21 to 40 (seed 21 of 91 tests, seeds 22
       to 40 of 45 random-program and random-timing tests, and 722 runs of
       the kill, replay, policy, lap, micro-op cache and prediction tests on
       the final RTL) found no failed check of the design. One failed check
       was a fault of the L2 model, which drew the beats of its failing line
       anew for each response, and the model keeps them (row on L2 error
       beats below). The runs that fail miss only the cover points named in
       the rows below
   * - L2 error beats in the back-end model
     - the model keeps every beat of a line that ever came back with an
       error and accepts an access fault on any of them, so a fault on a
       window whose latest response was good would pass its check. The
       line that fails every response until its retry keeps its failing
       beats from response to response, so its check is exact
   * - Training after a switch without a flush
     - blocks of the old domain that commit after a domain switch write no
       BTB, indirect or micro-BTB entry, also when ``FLUSH_PRED_ON_SWITCH``
       is clear, so their training is lost. A surviving trap at a branch
       after its mispredicted resolution sets the block's end source to
       the trap, so that branch trains neither the BTB nor the micro-BTB
   * - Aligner carry at the top level
     - the kill of a block that the micro-op cache delivered while a
       younger decode-path block leaves a carry at the aligner (Design
       Review, CR-33) is reached by the aligner bench only. 47 top-level
       runs of random and directed programs with snoops and evictions did
       not reach it, and neither do ``top_weak_align_carry_1`` and ``_2``
       (program ``carry_mix``), whose carry probe counts 1,308 to 1,585
       partial kills of blocks with no window at the aligner and none that
       removes a younger block with windows there
   * - Blocks of two packets on the decode path
     - a block of more than one packet that hits on the decode path is
       decoded, not delivered from the cache
   * - Cut at a return on an empty stack
     - any kill after a cut ends the receivers' cut. With a 4-byte return
       the kept next entry holds no instruction start before the tail, so
       nothing passes
   * - Stale length of a taken call slot
     - the aligner checks the length of a predicted-taken slot only for a
       return on an empty stack. An indirect call whose code changed between
       ``c.jalr`` and a 32-bit ``jalr`` at one address keeps the old BTB
       length while its kind and target still match, so it is neither
       corrected nor mispredicted and is never written again. Its link is
       then 2 bytes off, and every return through it mispredicts until the
       entry is replaced. This was found by reading the training rules, and
       no test reaches it
   * - Micro-BTB entry of a block corrected at a conditional
     - a correction at a conditional records its block as taken with the
       fall-through as next PC, and the micro-BTB entry written for it when
       P2 overrode or kept the block has that shape, which P2 never
       predicts. The entry is overridden on its next use. When P2 keeps it,
       the conditional is delivered with ``pred_taken`` set and its own
       fall-through as ``pred_target`` until it resolves taken, which writes
       the entry again
   * - BTB entry removed after a kept block
     - when P2 keeps its difference, the correction of the micro-BTB's end
       removes the BTB entry that P2 named inside the corrected instruction,
       also when that entry holds the right branch at the instruction's
       start. The branch is learned again at its next taken resolution
   * - One BTB owner for each branch
     - a BTB entry carries one privilege and domain, and a write from
       another domain replaces it, so a return run in both domains of a
       switch is never predicted. On an empty stack the aligner still stops
       fetch at such a return (``top_empty_ret_restarts``), but its block
       is never served from the micro-op cache, because its line ends before
       the block that P0 predicts
   * - BTB lookup beside a write
     - a lookup of another set in the cycle of a BTB training read loses its
       whole bank, and one that loses a way to a write misses the branch in
       that way. A lost answer never overrides P0
   * - TAGE tagged directions by block
     - the tagged tables keep two directions for each block start and
       history, and only the base keeps one counter for each branch, so a
       conditional that depends on the history is learned anew in every
       block that it is met in. Lines whose hashes agree share a base row
   * - TAGE base pick after the BTB
     - the base counters of a block are picked by the conditional hits of
       the BTB answer in the same P2 cycle, a path through gz_tage without a
       register that has only been timed with the unit's port budgets. There
       it meets in synthesis and after layout (``make synth-gz_tage``,
       ``make pnr-gz_tage``, Implementation, sections 5.7 and 6.4), while the
       layout estimate of synthesis misses by 25 ps on the path to a
       direction of ``rsp_o``. In ``make synth-gz_nextpc`` the paths from
       ``tage_rsp_i`` meet by 518.9 ps and those from ``btb_rsp_i`` by
       17.1 ps, both into the P3 register. Added unit by unit, the delays
       from a hit register of gz_btb through the base ranks into that
       register come to about 1,670 ps of the 2,470 ps available, without
       the wires between the units
   * - Outcome records of an FTQ entry
     - each entry keeps three outcome records. A mispredicted resolution
       frees the records of its entry at higher offsets, which can only be
       wrong-path, before it takes one, but correct-path records beyond three
       are dropped, so a block can train a second conditional without
       the outcome of the first. The formal FTQ proofs run with that trim
       off, so the trim is checked by simulation only
   * - Weak second-slot placeholder of a tagged entry
     - a new tagged entry whose second conditional has no outcome takes the
       direction of that branch's base counter unless the provider is
       strong, and an entry written later turns a weak second-slot counter
       to a saturated base counter. An entry that is never written again
       can still mispredict a constant branch once (``tage_rank_14``: 59 of
       2,599 mispredictions of the constant conditional in its second half,
       mostly relearning after its direction is flipped)
   * - TAGE sweep under training
     - each table has its own reset sweep, paused only by a training write
       to a row that it has cleared. A steady loop with saturated counters
       never holds a commit, and the tagged tables clear in about 1,050 to
       1,250 cycles after a reset in the unit tests. A stream that moves a
       counter of one table in nearly every transfer holds a commit for one
       cycle in 35 and stretches that sweep up to 35,840 cycles (gz_tage,
       section 6)
   * - Micro-op cache line identity cost
     - the already-valid check compares the whole tag, which keeps about
       21,500 more flip-flops in gz_uopc_store than an 8-bit fold would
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
   * - Corrections from both sources in one cycle
     - no unit bench drives the micro-op cache and aligner correction ports
       in one cycle with the micro-op cache one older, so the mutant on that
       choice survives and is waived (``dv/mutants/waived.tsv``)
   * - Restart read pass-on
     - no test allocates the entry that a restart names in the next cycle,
       so the pass-on of that allocation into the registered restart read is
       not exercised
   * - Mutants caught by assertions only
     - the row on ``gz_icache_tags`` read valid bits, a row on ``gz_ras`` and
       the F1 re-read row of ``gz_uopc_store`` are caught by design
       assertions, not by a functional check
   * - Register file macros
     - the fakeregfile_128x64 macro has its M4 pins 0.024 um from its own M4
       power rails, so a layout that holds it ends with router violations on
       M4 against VDD and VSS. The RAM wrapper never uses it and builds deep
       tables from fakeregfile_64x64 macros, whose pins route clean in
       gz_tage and in gz_btb at the product size. Each holds half the words
       of the 128-deep macro in 83 % of its area
   * - Timing margins
     - synthesis repeats exactly on the same text, but any edit reshuffles
       the gates as another seed does, and the worst slack is timed before
       repair, on high-fanout nets left unbuffered for the layout. The seed
       moves the worst slack by 24 to 58 ps on gz_align, gz_dec and gz_nextpc,
       and by 919 ps on gz_ifu. ``make synth-spread-gz_merge`` on the merged
       design gives -12.1, -160.9 and -8.1 ps over seeds 0 to 2, so gz_merge
       misses by more than its seed-0 figure. An edit elsewhere moves the
       worst slack as much as a seed: an edit of the history update alone
       moved the restart read ahead of gz_nextpc by 45.1 ps
   * - Taint checkpoint proof
     - the full-size bounded proof reaches depth 8; the unbounded proof runs
       at 2 registers and 2 offsets. The proof's FTQ holds at most 3 of its
       4 entries, so the replay into the oldest entry of a full FTQ is
       checked by simulation only
   * - Coverage points never counted
     - a ``case`` arm of gz_dec_pkg and a ``default`` of gz_fill_buffer are
       counted by no Verilator coverage model and stay as missed points
   * - Coverage and simulator random streams
     - Verilator draws other random values than the simulator from the same
       seed, so a coverage run can fail a test that passes in
       ``make test`` and miss a cover point that the simulator reaches
   * - Cover points reached at few seeds
     - runs at seeds 2 to 7 of the listed top-level tests missed the cover
       points that the stimulus reaches only by timing, with no check
       failing: ``decode_idle_over_lap`` in ``top_lap_held_copy`` (seeds 2
       and 6, one hit at seed 1) and ``top_lap_cross_hold`` (seed 5),
       ``cut_with_redirect`` in ``top_cut_redirect`` (seed 3, two hits at
       seeds 2 and 4) and ``fill_lines_over_buffer`` in
       ``top_uopcb_fill_strand`` (seeds 3 to 7, one hit at seed 2), and
       ``deferred_install_checked`` in ``top_fill_random`` (seed 31). At
       seeds 22 to 40, ``decode_idle_over_lap`` was also missed by
       ``top_lap_held_copy`` at seeds 22 and 35 and by
       ``top_lap_cross_hold`` at seeds 23, 25, 28, 29, 30 and 38, and
       ``cut_with_redirect`` by ``top_cut_redirect`` at seed 29. At seeds
       41 to 60, ``decode_idle_over_lap`` was missed by
       ``top_lap_held_copy`` at seeds 42, 46 to 49 and 57 and by
       ``top_lap_cross_hold`` at seeds 41, 44, 46, 47, 50, 52, 54, 55 and
       59, ``fill_lines_over_buffer`` by ``top_uopcb_fill_strand`` at every
       seed but 41, 43, 44, 46, 51 and 53, and ``deferred_install_checked``
       by ``top_fill_random`` at seed 56. The registered tests require them
       at their own seeds
   * - Probe of a staged line after a duplicate
     - when the install probe finds the ready line of the fill buffer already
       in the I-cache, the entry is freed and the next staged line can take
       the ready register in that cycle. The probe of that cycle still reads
       the freed line, so while that line is present the new ready line is
       freed as a duplicate as well, without a probe of its own, and is not
       installed. Only time is lost, because the line is requested again at
       its next miss. The review found one way for a buffered line to be in
       the cache, an install by a miss entry allocated without deferred fill
       after a policy write, and the case has not been reproduced
   * - Snoop spacing in the fetch bench
     - the L2 model of dv/ifetch leaves a cycle without a snoop after each
       one, although the unit takes a snoop in every cycle. Only
       ``ifetch_snoop_install_start`` and its ``_ftq16`` copy time a snoop
       to a chosen cycle, and no registered fetch test sends snoops in
       consecutive cycles
   * - Users of a line first joined as a prefetch
     - the fetch bench takes a line as requested at its first demand
       allocation since its last install, and a demand join to a prefetch
       entry does not count. A line first used through such a join, buffered
       and committed, and then allocated again before its buffered copy is
       installed, is reported as installed with no committed user. The probe
       with eight hot lines met this at one seed, and no registered test does
   * - Reach of the correction pair
     - ``top_weak_corr_pair_1`` reaches ``correction_pair_older_second``
       only at some seeds of the back-end timing. At seeds 10 and 23 the
       pair is not reached and the run fails on the cover point, with no
       check failed, so the case rests on the registered seed
