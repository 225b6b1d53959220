======================================
Gazipur-IFU Microarchitecture
======================================

1 Design
========

Prediction and fetch are decoupled by a 24-entry fetch target queue (FTQ).
gz_nextpc writes one fetch block a cycle into the FTQ, and the fetch pipeline
takes the oldest unfetched block, translates it, reads it from the I-cache,
splits it into instructions, decodes them and writes the micro-ops into a
48-entry queue that feeds the back end. The micro-op cache looks every block
up beside the I-cache, and the merge stage takes micro-ops from it or from
decode in block order. Taint tracking and the fence guard follow the merge.

The units are listed in the following table. gz_ifu is the top level and
holds only instances and wires. Shared types are in gz_pkg.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Contents
     - Storage
   * - gz_nextpc
     - next-PC select, 32-entry micro-BTB, FTQ, P2 block build and override,
       redirect arbiter, training sequencer
     - flops
   * - gz_btb
     - 4,096-entry 4-way BTB in two banks, 512-entry indirect predictor
     - SRAM macros, valid bits in flops
   * - gz_tage
     - bimodal base, four tagged tables, global, path and folded histories
     - 1R1W register-file macros
   * - gz_ras
     - one 32-entry return stack for each of U, S and M
     - flops
   * - gz_ifetch
     - ITLB, I-cache, miss entries, deferred fill buffer, L2 and walker ports
     - SRAM macros (data, fill buffer), flops (tags, valid bits, ITLB)
   * - gz_align
     - fetch buffer, instruction boundaries, predecode, decode corrections
     - flops
   * - gz_dec
     - four RV64GC decoders, RVC expansion, pair fusion, exception micro-ops
     - none
   * - gz_uopc
     - two-bank micro-op cache, whole-block lookup, 16-line build buffer,
       path steering
     - SRAM macros, tags, valid bits and inclusion data in flops
   * - gz_merge
     - merge of the two paths in block order, 8 micro-ops a cycle
     - flops
   * - gz_taint
     - register taint map, per-block checkpoints and log
     - flops
   * - gz_guard
     - fence injection and removal, landing-pad hold
     - flops
   * - gz_uq
     - 48-entry micro-op queue, back-end port, policy CSRs
     - flops

2 Pipeline
==========

The stages are listed in the following table. Every SRAM read has a stage of
its own, and every stage ends in a register of the unit that computes it.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Stage
     - Unit
     - Work
   * - P0
     - gz_nextpc
     - select the next PC, write the FTQ entry, present a redirected block to
       F0 in the same cycle
   * - P1, P2
     - gz_btb, gz_tage, gz_nextpc
     - read the predictor arrays, compare, build the block at P2 and override
       P0 one cycle later when they differ
   * - F0
     - gz_ifetch, gz_uopc
     - take a block, look up the ITLB, drive the data and micro-op cache SRAM
       addresses
   * - F1
     - gz_ifetch
     - read the data SRAMs of all ways and the tags
   * - F2
     - gz_ifetch
     - compare tags, select the way, allocate miss entries
   * - A0
     - gz_align
     - find instruction boundaries over 16 halfwords, predecode
   * - A1
     - gz_align
     - pick up to four instructions, check direct jumps, raise corrections
   * - D0
     - gz_dec
     - decode, expand compressed instructions, fuse pairs
   * - M
     - gz_merge
     - merge the two paths in block order, pack 8 micro-ops
   * - T
     - gz_taint
     - propagate taint over 8 micro-ops, log the block checkpoint, mark the
       replayed load
   * - G
     - gz_guard
     - inject fences, hold blocks at illegal landing targets
   * - Q
     - gz_uq
     - write the queue, drive the back-end port from the output register

A back-end redirect is registered on the edge that accepts it (c0). In c1
gz_nextpc asserts ``flush``, writes the new block into the FTQ and presents it
to F0. On an I-cache hit the first micro-op of the new path then takes F1 (c2),
F2 (c3), A0 (c4), A1 (c5), D0 (c6) and the queue's output register (c7), and
is accepted on the edge that ends c8. With M, T and G in place the decode-path
latency is 11 cycles against a limit of 12. The measured figures are given by
``make test`` (``top_mispredict_latency``, ``top_uopc_mispredict_latency``) and
in the known-issues list.

3 Unit Interfaces
=================

3.1 Global signals
------------------

gz_nextpc drives four signals that every unit on the fetch path sees. They
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Signal
     - Type
     - Meaning
   * - ``flush``
     - logic
     - a back-end redirect was accepted on the previous edge; every unit drops
       all work in flight at the next edge, including a transfer between
       units in this cycle, except the new fetch request of this cycle
   * - ``kill``
     - ``gz_kill_t``
     - a front-end kill; with ``all`` set the fetch unit drops everything
       (decode correction), otherwise fetch and align drop the block
       ``ftq_idx`` and every younger block (predictor override)
   * - ``ftq_head``
     - ``gz_ftq_idx_t``
     - oldest allocated FTQ entry, the base of every age compare
   * - ``ftq_head_lap``
     - logic
     - lap of the head, which flips each time the head wraps to entry 0

3.2 Unit to unit
----------------

The transfers between units are listed in the following table. Each has a
valid bit inside its struct and a ready signal back.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Transfer
     - Type
     - Contents
   * - nextpc to ifetch
     - ``gz_fetch_req_t``
     - one fetch block: start PC, the offset at which its last instruction
       starts (31 when it runs to the line end), predicted-taken flag, kind
       and length of the branch that ends it, crossing flag, predicted next
       PC, privilege, FTQ index and lap, redirect flag
   * - ifetch to align
     - ``gz_window_t``
     - one aligned 32-byte window with its halfword range, fault, first,
       last and crossing-window flags and the block's prediction
   * - align to dec
     - ``gz_dec_group_t``
     - up to four instructions in program order with position, PC, encoding,
       fault and prediction
   * - align to nextpc
     - ``gz_dec_corr_t``
     - a decode correction with position, next PC, kind, length and
       return-stack action
   * - nextpc to btb, tage
     - ``gz_pred_req_t``
     - P0 lookup of the block's line, answered at P2 by ``gz_btb_rsp_t`` and
       ``gz_tage_rsp_t``
   * - nextpc to btb, tage
     - ``gz_btb_train_t``, ``gz_ind_train_t``, ``gz_tage_train_t``
     - commit-time training, one block a cycle from the FTQ head
   * - nextpc to tage
     - ``gz_hist_update_t``
     - history update of a block, or repair from an FTQ checkpoint
   * - ifetch to uopc
     - ``gz_fetch_info_t``
     - translation and tag result of each block, for the physical hit check
   * - uopc to nextpc
     - ``gz_rewind_t``, ``gz_dec_corr_t``
     - return fetch to a block on the other path, and micro-op cache
       decode corrections
   * - dec to merge
     - ``gz_dec_out_t``
     - up to four micro-ops with the end of each fetch block marked
   * - merge to taint to guard to uq
     - ``gz_bundle_t``
     - up to eight micro-ops in program order
   * - guard to nextpc
     - logic
     - landing-pad hold, which stops P0
   * - nextpc to every stage
     - ``gz_inval_t``, ``gz_restart_t``
     - ``fence.i`` and ``sfence.vma`` from the trap port, and the position,
       kind and privileges of every back-end redirect, in the flush cycle

A fetch block covers the instructions that start between its start PC and its
end offset. It is fetched as one or two 32-byte windows of its line, followed
by the first window of the next line when its predicted-taken instruction may
cross the line end. A 32-bit instruction that starts in the last halfword of a
block that runs to its line end takes its second half from the first window of
the next block, which is then sequential.

4 FTQ Life Cycle
================

An FTQ entry is written at P0, read by fetch when it becomes the oldest
unfetched entry, and freed when the commit pointer has passed it and the
training sequencer has read it. Prediction stalls when the FTQ is full, and
fetch never waits for the FTQ. A redirect cuts the entry at its position,
frees every younger entry and writes the new path into the next entry. When
the FTQ is full and the position is in the youngest entry, the redirect waits
until commit frees an entry.

4.1 Index laps
--------------

Each entry has a lap bit, which flips each time allocation wraps to entry 0.
gz_ftq gives the lap with the entry at P0 (``tail_lap_o``), and the block
carries it in the fetch request, in every window, instruction and decoded
micro-op, and in the block order of the merge stage. No stage derives a lap
from the head. A copy with index ``i`` and lap ``l`` has been passed by the
head when ``l`` equals ``ftq_head_lap`` and ``i`` is below ``ftq_head``, or
when ``l`` differs and ``i`` is at or above it (``gz_ftq_passed``). A passed
copy is never covered by a kill and is dropped where it stands: the aligner
writes its windows without instruction starts, and the merge stage drops its
micro-ops. The lap of the head is kept once, in gz_ftq, and reaches the other
units as ``ftq_head_lap``.

The test is exact only while a copy lags the head by less than one lap (24
entries). The lag is bounded by design as follows:

- The head moves by at most one entry a cycle.
- gz_ifetch reports the oldest window it holds, which is the head of its
  window queue, else the window in F2, else the window at the select. Windows
  are held in FTQ order, so no copy at the fetch unit is older.
- gz_ftq registers that window and does not free the head while the window is
  passed and lags by 16 entries or more (``LapMargin`` of 8).
- Below the fetch unit a passed copy is never held behind a live one, since
  every older copy has been passed as well. The aligner drops its starts on the
  next edge, and the merge stage drops passed and discarded lanes whatever its
  intake, so such a copy leaves within a few cycles, well inside the margin.

A copy at the fetch unit therefore lags the head by at most 16 entries, and
the margin covers the cycles that a passed copy then needs to leave the
aligner, so no copy lags by a whole lap. ``a_copy_within_lap`` in
gz_ftq checks the reported window, and the testbench binds
``tb_gz_lap_probe`` into gz_ifu in every top-level test, which checks every
window of the fetch queue and the aligner, every instruction handed to decode
and every decoded micro-op: each reads as passed with an index other than the
head's, or as in flight with its entry allocated at the same lap.

5 Redirects
===========

Redirect sources are the trap port, the two resolution lanes, the load
classification port, decode corrections from gz_align and gz_uopc, the P2
override and the micro-op cache rewind. Back-end sources
are compared by age, the oldest wins, and they beat decode corrections. A
back-end redirect empties every stage and the queue. A decode correction
empties the fetch unit and the younger part of the aligner and keeps the older
work below it.

6 RAMs
======

The single-port SRAM macros of the platform have no write mask, and its
register files have one read and one write port and a write mask for each
bit. They are reached only through gz_ram_sp and gz_ram_1r1w, whose mask
input (``wmask_i``) limits a write to the bits it sets. Arrays of 4,096 bits
or fewer are built from flops inside the wrappers. gz_ram_1r1w builds deeper
tables from 64-deep register files, because the router cannot reach the
pins of the 128-deep one (Implementation, section 6.3). The arrays of this build are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Array
     - Organization
     - Implementation
   * - I-cache data
     - 8 ways x 64 sets x 512 bits
     - two 64x256 macros a way
   * - I-cache tags
     - 8 ways x 64 sets x 44 bits
     - flops (2,816 bits a way)
   * - ITLB
     - 48 entries
     - flops
   * - Deferred fill buffer
     - 16 lines x 512 bits
     - one 64x256 macro through gz_ram_sp
   * - BTB
     - 2 banks x 4 ways x 512 sets x 96 bits
     - six 256x32 macros a way and bank
   * - Indirect predictor
     - 512 entries
     - see the gz_btb section
   * - TAGE
     - base of 256 lines x 32 counters, four 1,024-entry tagged tables
     - 20 64x64 register files
   * - Micro-op cache data
     - 2 banks x 8 ways x 32 sets x 8 micro-ops
     - 96-bit compact micro-ops in 48 64x256 macros
   * - Micro-op cache tags
     - 2 banks x 8 ways x 32 sets x 82 bits
     - flops

7 Rules Closed by Review
========================

The rules below close faults found in review. Each unit section says how it
keeps them.

- A micro-op cache line's tag holds the address of its first instruction. A
  hit needs that address to equal the block start, or for a region entered
  sequentially, the end address of the preceding instruction. A pair fused
  across a region boundary therefore never lets a jump to the region base skip
  an instruction.
- When a redirect cuts a block, the build-buffer lines of that block are cut
  at the restart position, a line with no micro-op before it is discarded,
  and the block's claim on a following line that only a squashed crossing
  instruction used is removed, both in the build buffer and in the deferred
  fill buffer. No line keeps a squashed micro-op.
- A build-buffer line whose I-cache line, or next line for a crossing
  instruction, was not in the I-cache when fetch read it takes its ways from
  a check of the I-cache tags at its write, and is discarded when the tags do
  not hold those lines within a bounded time after its commit.
- The micro-BTB is written only by the training sequencer after the block
  commits. A P2 override is recorded in the FTQ entry, so a squashed path
  leaves no micro-BTB entry.
- A domain switch makes the return stacks of every privilege empty before the
  first prediction in the new domain, so a return in the new domain stalls
  until it resolves. Each stack checkpoint carries a clear epoch, and a
  repair from a checkpoint taken before the last clear restores an empty
  stack, so no repair after the switch undoes the clear.
- The landing-pad hold keeps the resolved state of the jump with its target
  block, so a resolution that arrives first releases the block when it reaches
  the guard.
- gz_tage clears its tables by a sweep after reset, and answers a row the
  sweep has not reached as a cleared row, so every predictor works from the
  first cycle after reset. The architecture predicts every block sequential
  during the sweep, which left the first 2,048 cycles unpredicted. A sweep
  steps in every cycle without a training write to its table, and training
  waits for one cycle only after a sweep has paused for 32 cycles in a row,
  so training keeps the one transfer a cycle of the FTQ budget in a steady
  loop (gz_tage, section 6). Only gz_tage has arrays without valid bits in
  flops.
- The TAGE base is indexed by the line and holds a 2-bit counter for each
  halfword, so a branch has one base counter whatever block it is met in.
  Both regions of the line are read at P1, and at P2 each slot takes the
  counter at the offset of its conditional in the BTB answer. A training
  writes only the counters it moves, through the bit mask of the register
  file, so the other counters of the row keep their latest values and blocks
  that share a line do not undo each other's training. The mask was chosen
  over a merge buffer, which would have to cover the rows trained while an
  FTQ of blocks waits, and over a read at training, which needs a second
  read port or a second copy of the base.
- A fetch block ends at its first predicted-taken branch, right after the
  second conditional branch that the BTB holds, or at the end of its line.
  Only the first two conditional branches that the BTB holds get a TAGE
  direction, so a third conditional in a line is predicted by the slots of
  the next block. BTB and micro-BTB entries, FTQ records, decode corrections
  and resolutions carry the length of the branch (``gz_cfi_len_e``), from
  which the fall-through address is formed.
- Decode checks every block end that a prediction names, on the decode path
  in the aligner and on the micro-op cache path in its lookup. A block that
  stops at a branch predicted not taken must have an instruction of the
  predicted kind and length starting at its end offset. A block whose end
  lies in the second half of an instruction begun in the block before holds
  no start of its own, and that instruction is corrected, which removes the
  block. Both corrections fall through with ``CfiNone`` and ``RasNone``, so
  the entry is recorded as not taken, unless the corrected instruction is a
  direct jump or a return on an empty stack, which are corrected as usual. A
  block without a predicted branch runs to its line end and needs no check.
- A call pushes the address after it, ``pc`` plus 2, 4, 6 or 8 for a
  compressed call, a 32-bit call, a fused ``auipc`` and ``c.jalr`` pair and a
  fused ``auipc`` and ``jalr`` pair, whether it was
  predicted, found by a decode correction or resolved by the back end. The
  return stack keeps its top-of-stack checkpoint and overwrite repair for
  each fetch block, so a wrong path that pops twice and pushes once leaves
  its link in the entry below the restored top (known-issues list).
- A return on an empty stack ends its block and holds P0 until a redirect,
  also in the first block after a redirect. When a predictor holds the
  return, P2 cuts the block at it. When only predecode finds it, the aligner
  corrects the block at it, because every fetch block carries whether the
  stack was empty at its start. The micro-op cache lookup applies the same
  rule to a cached line that holds such a return, and both treat a return
  slot whose predicted length differs from the return as no slot.

8 Throughput Budget
===================

A fetch block ends at the end of its 64-byte line at the latest (section 7),
and fetch takes one block a cycle. A hot loop of N micro-ops that takes one
block for each of the L lines it touches can therefore deliver min(8, N/L)
micro-ops a cycle from the micro-op cache, which must reach 7.2 wherever that
bound is 7.2 or more. The micro-op cache is built for it with the following
rules, which the gz_uopc section details:

- One lookup serves a whole block, up to four lines and 32 micro-ops, and M
  drains it eight a cycle while F2 holds it for its second packet.
- A committed line reaches the array within four cycles that carry no
  redirect, whatever the lookup traffic, because its write takes one column
  ahead of the lookup read.
- A full build buffer refuses new lines and keeps the older ones. The buffer
  takes two lines a cycle and holds the lines of one commit delay at the
  legacy rate.
- A hot loop whose lines are all written runs from the cache from its next
  pass, and must never run slower than on the legacy path alone. A loop with
  a run of blocks that each fall through from an instruction crossing into
  the next line does neither. It returns to the decode path in every pass and
  takes more cycles a pass than on the legacy path alone, a miss that the
  known-issues list gives in section 1.3.

The FTQ holds a block from prediction to commit plus one training cycle, so
one block a cycle is sustained while 9 + D + 1 <= 24, where 9 is the number
of cycles from P0 to acceptance from the queue's output register on a cache
hit and D is the back end's commit delay after acceptance, at most 14 cycles.

9 Unit Sections
===============

The units are described in the following sections.

.. include:: units/gz_nextpc.rst
.. include:: units/gz_ras.rst
.. include:: units/gz_btb.rst
.. include:: units/gz_tage.rst
.. include:: units/gz_ifetch.rst
.. include:: units/gz_align.rst
.. include:: units/gz_dec.rst
.. include:: units/gz_uopc.rst
.. include:: units/gz_taint.rst
.. include:: units/gz_guard.rst
.. include:: units/gz_uq.rst
