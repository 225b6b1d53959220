==========================================
gz_nextpc: Next PC, Prediction and FTQ
==========================================

1 Design
========

gz_nextpc selects one fetch block a cycle at P0, writes it into the fetch
target queue (FTQ) and hands the oldest unfetched block to gz_ifetch. The
block comes from the micro-BTB at P0. Two cycles later (P2) the block is
rebuilt from the main BTB, TAGE and the return stack, and when the two differ
the P2 block replaces the P0 block in the next cycle (P3). The unit also takes
every redirect, repairs the histories and the return stack on each restart,
and trains the predictors from the FTQ head once a block commits.

The unit is made of the modules listed in the following table. gz_btb,
gz_tage and gz_ras are separate units that gz_ifu connects to the ports of
section 2.

.. list-table:: Modules of gz_nextpc.
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``gz_nextpc``
     - stack repair, the held kill, global outputs and the wiring of the
       modules below
   * - ``gz_nextpc_p0``
     - P0 PC select, micro-BTB instance, block end and stack action of the
       P0 block, the pending restart flags and the allocation hold
   * - ``gz_nextpc_restart``
     - redirect arbiter instance, correction and rewind registers, the
       restart select and its copies registered a cycle ahead
   * - ``gz_nextpc_stage``
     - prediction stage registers from P1 to P3, the override decision and
       the history update
   * - ``gz_nextpc_ftq``
     - FTQ instance, commit register, outcome records, fetch request and
       training sequencer instance
   * - ``gz_ubtb``
     - 32-entry fully associative micro-BTB in flops
   * - ``gz_nextpc_p2``
     - P2 block from the BTB hits, TAGE directions and stack checkpoint, and
       its compare with the P0 block
   * - ``gz_nextpc_train``
     - training sequencer at the FTQ head
   * - ``gz_redirect_arb``
     - age compare of the back-end sources and the register that holds the
       winner and the resolution outcomes for one cycle
   * - ``gz_ftq``
     - 24 entries in flops, head, fetch and tail pointers, truncation,
       refetch, rewind, outcome records and the training read
   * - ``gz_nextpc_pkg``
     - FTQ entry fields, micro-BTB entry data and small address helpers

2 Ports
=======

The ports are listed in the following table. All types are those of
``gz_pkg`` and are also module type parameters.

.. list-table:: Ports of gz_nextpc.
   :header-rows: 1
   :widths: 24 8 20 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``trap_i``
     - in
     - ``gz_trap_t``
     - trap redirect, accepted in every cycle out of reset and registered
       where it enters (section 5.1)
   * - ``resolve_i[1:0]``
     - in
     - ``gz_resolve_t``
     - resolution lanes, a lane redirects only with ``mispredict`` set
   * - ``mistaint_i``
     - in
     - ``gz_mistaint_t``
     - position of an untrusted load reported as mistaint
   * - ``commit_i``
     - in
     - ``gz_commit_t``
     - FTQ index of the commit block
   * - ``dec_corr_i``
     - in
     - ``gz_dec_corr_t``
     - decode correction from gz_align, valid for one cycle
   * - ``uopc_corr_i``
     - in
     - ``gz_dec_corr_t``
     - decode correction from the micro-op cache, valid for one cycle
   * - ``rewind_i``
     - in
     - ``gz_rewind_t``
     - return fetch to a block, with the micro-op cache mode to fetch it in
   * - ``lpad_stall_i``
     - in
     - logic
     - landing-pad hold, P0 allocates nothing while it is high
   * - ``policy_i``
     - in
     - ``gz_policy_t``
     - current domain and ``flush_pred_on_switch``
   * - ``flush_req_i``
     - in
     - ``gz_flush_req_t``
     - domain switch and predictor flush pulses
   * - ``fetch_req_o``
     - out
     - ``gz_fetch_req_t``
     - next block for gz_ifetch
   * - ``fetch_req_ready_i``
     - in
     - logic
     - gz_ifetch takes the block
   * - ``copy_valid_i``, ``copy_idx_i``, ``copy_lap_i``
     - in
     - logic, ``gz_ftq_idx_t``, logic
     - oldest window that gz_ifetch holds, which holds the FTQ head when it
       lags by 16 entries or more
   * - ``pred_req_o``
     - out
     - ``gz_pred_req_t``
     - P0 lookup of gz_btb and gz_tage, valid for every allocated block
   * - ``pred_flush_o``
     - out
     - logic
     - flush of the BTB and indirect predictor (the micro-BTB is flushed
       inside)
   * - ``btb_rsp_i``, ``tage_rsp_i``
     - in
     - ``gz_btb_rsp_t``, ``gz_tage_rsp_t``
     - P2 answers to the lookup of two cycles before
   * - ``tage_ready_i``
     - in
     - logic
     - low during the TAGE sweep, when every block is predicted sequential
   * - ``hist_update_o``
     - out
     - ``gz_hist_update_t``
     - history update of a block leaving P2, or a repair on a restart
   * - ``btb_train_o``, ``btb_train_ready_i``
     - out, in
     - ``gz_btb_train_t``
     - one BTB write a committed block at most
   * - ``ind_train_o``, ``ind_train_ready_i``
     - out, in
     - ``gz_ind_train_t``
     - indirect predictor training of a committed block
   * - ``tage_train_o``, ``tage_train_ready_i``
     - out, in
     - ``gz_tage_train_t``
     - TAGE training of a committed block
   * - ``ras_*_o``, ``ras_*_i``
     - out, in
     - see section 6
     - repair and P0 action of gz_ras, and its top, count and top entry
   * - ``flush_o``
     - out
     - logic
     - a back-end redirect is acted on in this cycle
   * - ``kill_o``
     - out
     - ``gz_kill_t``
     - ``all`` set for a decode correction, clear for an override, cut or
       rewind
   * - ``cut_o``
     - out
     - ``gz_cut_t``
     - block cut at a return on an empty stack (section 3.4)
   * - ``trap_hold_o``
     - out
     - logic
     - a registered trap waits, so gz_uq presents no micro-op
   * - ``ftq_head_o``
     - out
     - ``gz_ftq_idx_t``
     - oldest allocated entry
   * - ``ftq_head_lap_o``
     - out
     - logic
     - lap of the oldest allocated entry
   * - ``inval_o``
     - out
     - ``gz_inval_t``
     - fence.i or sfence.vma, asserted in the flush cycle only
   * - ``restart_o``
     - out
     - ``gz_restart_t``
     - every back-end redirect, in its flush cycle

3 Normal Operation
==================

3.1 P0 and the micro-BTB
------------------------

Each cycle in which the FTQ is not full and P0 is not held, P0 builds one
block from its PC and writes it at the tail. The micro-BTB is looked up with
the PC, the privilege and the domain, and a hit gives the block's end offset,
taken flag, kind, length, crossing flag and next PC. For a taken return the next PC is
the top entry of the return stack of the current privilege. A miss gives the
sequential block, which ends at offset 31 with ``next_pc`` at the next line.
The select behind the entry compare chooses among the entry's next PC, the
stack top, the return's own PC (for an empty stack, section 5.4) and the line
end, which keeps the P0 loop to one compare and one select.

A taken call in the P0 block pushes its link, and a taken return pops. The
link is the address after the call, formed from its length: ``pc`` plus 2 for
``c.jalr``, plus 4 for a 32-bit call and plus 8 for a fused ``auipc`` and
``jalr`` pair, whose position is that of the ``auipc``.

The block is also sent to gz_btb and gz_tage (``pred_req_o``), and the
return stack checkpoint (privilege, top pointer, count and top entry) before
the block is written into the FTQ entry.

Fetch reads the oldest unfetched entry. When no entry is unfetched, the block
of P0 is presented on ``fetch_req_o`` in the same cycle. A presented block
stays unchanged until it is taken, unless a restart, override or rewind acts.
``fetch_req_o.uopc_mode`` is the mode of the latest rewind, and is 0 after
reset and after every back-end redirect and decode correction.
``fetch_req_o.ras_empty`` is set when the block's checkpoint count is zero.
It travels with the block's windows to the aligner (section 3.5). A block that
ends at a taken return in its last halfword is always presented with
``uopc_mode`` clear. The micro-op cache holds a block whose last instruction
crosses the line until a block after it hits, and P0 allocates nothing
behind a return on an empty stack, so such a block would wait for ever.

3.2 P2 block
------------

At P2 the BTB hits at or after the block's start offset are ordered by
offset. The first conditional hit takes the TAGE direction of slot 0, the
second that of slot 1, and every other kind is taken. The block ends at the
first taken hit, or right after its second conditional when both are not
taken, or at the line end. The end at a not-taken second conditional is
marked with ``taken`` clear, kind ``CfiCond`` and the conditional's own
offset and length, and its next PC is the fall-through address, ``pc`` plus
the length. A third conditional in a line is therefore predicted by the
slots of the next block. A second conditional in the last halfword of the
line does not end the block, which runs to the line end, because a
32-bit instruction there takes its second half from the next block. The next
PC of a taken end is the BTB target, the indirect predictor's target for an
indirect jump when it hits, or the checkpoint's top entry for a return.

The P2 block differs from the P0 block when the end offset, taken flag, kind
or next PC differ, or when a call's length differs, because the length set
the link that P0 pushed. The result is registered, and the difference is
acted on in the following cycle (P3).

3.3 Override
------------

An override acts in P3 as a restart at the block's own entry. The entry is
rewritten with the P2 block, every younger entry is freed, ``kill_o`` is
asserted with ``all`` clear and the block's index, and P0 restarts at the P2
next PC in the same cycle. When fetch has already taken the block, the fetch
pointer returns to it and the rewritten block is presented from the stage
register in that cycle. When fetch has not taken it yet, the pointer stays.
The next block after an overridden one is allocated two cycles later than
the micro-BTB would have allocated it.

The P0 prediction stands, and the P2 difference is recorded as kept, in
three cases:

- the first block after a back-end redirect, when the micro-BTB predicted it
  and fetch has taken it, and after a mispredicted resolution also when the
  micro-BTB missed. The refetch would add three cycles to the mispredict
  latency that the Gazipur-IFU Interface Specification limits in section 11.
  The first block after a trap, an ``xret`` or a mistaint is still
  overridden, because no latency limit applies to it;
- a BTB answer in which a way was lost to a training access, when the lost
  way's bank reaches the block's start offset. Such an answer says nothing
  about the block. The lost ways are bits 15:8 of the BTB metadata;
- a P0 block that ends at a return on an empty stack, which must stop fetch
  whatever P2 predicts.

The history is then updated with the P0 block, and training writes its
micro-BTB entry if the block is corrected. After a micro-BTB miss the kept
block is sequential, so a taken branch in it is resolved as a mispredict
until training has written the entry.

3.4 Cut at a return on an empty stack
-------------------------------------

P2 finds the first return of the block, up to the end of the block as P0
sent it, whose checkpoint shows an empty stack. When P0 did not already end
the block there, the block is cut after the return in P3, whether or not P2
replaces the P0 block, unless P2 replaces it with a block that ends earlier.
The cut block is the P0 block ending at the return, taken, with the return's
own address as its next PC. The cut acts as a restart at the block's entry
without a refetch:

- the entry is truncated and marked as the override marks it, and its P2
  record is written with the return as a BTB end;
- ``kill_o`` names the next entry with ``all`` clear;
- P0 holds from the cut cycle until a restart, and the stack is repaired as
  for an override;
- ``cut_o`` is valid for the cut cycle only, with ``last`` the position of
  the return.

``cut_o`` is formed from P3 registers and is valid for one cycle, the P3
cycle of the block, with the kill. That is three cycles after the block was
allocated at P0, which is the earliest cycle in which fetch can have taken
it, so the block's first window and its first packet have at least the
three fetch stages F0 to F2 to pass before they reach the aligner's A0 or the
merge stage. The receivers, the aligner and the merge stage, keep the cut
from that cycle until the next kill or flush, a kill in the same cycle
leaving it in place, drop every micro-op after ``cut_o.last``, and deliver
the micro-op at ``cut_o.last`` with
``pred_taken`` set and ``pred_target`` equal to its own PC, as the Interface
Specification requires of a return on an empty stack (section 4.7).

When a 4-byte return is in the last halfword and the P0 block did not fetch
its crossing window, the second half of the return is in the next entry.
The cut then keeps that entry, truncated after halfword 0, with fetch going
on to its first window, and ``kill_o`` names the entry after it. The cut
block is presented to fetch without its crossing window, as its entry is
written. When that entry was not allocated by the end of the P2 cycle, or
does not follow the block in sequence, the block is overridden and refetched
instead, with its crossing window. A held rewind of a kept entry acts one
cycle after the cut, so that it reads the truncated entry. A new rewind that
arrives in the cut cycle replaces it only when it names an older block,
because the older rewind refetches both blocks. The kill is left
out when no entry is allocated behind those the cut keeps. Until the next
restart, a decode correction at a position behind the return is ignored,
because it comes from an instruction that the cut drops, such as a jump in
the kept next entry.

When a stale BTB slot gives a compressed return in the last halfword a
length of 4, the cut keeps the next entry all the same. The aligner and the
micro-op cache then correct the block at the return, because its length
differs from the slot's, and that correction kills the kept entry.

A return in the last halfword that the BTB gives a length of 2 is not cut
but overridden and refetched with its crossing window. A kept next entry
would start an instruction at its halfword 0, which a later kill that ends
the receivers' cut, such as a rewind of an older block, would let through.
The crossing window starts no instruction before the block's end, and it
completes a return that a rewrite of the code has made 4 bytes long while
the BTB still gives it 2.

3.5 Return found by predecode on an empty stack
-----------------------------------------------

A return that no predictor holds ends no block, so neither P0 nor P2 finds
it. A block ends at its first predicted call or return, so a return before
the block's end meets the stack of the block's checkpoint, and it meets an
empty stack exactly when ``ras_empty`` is set. The aligner then corrects the
block at the return, with kind ``CfiRet``, no stack action (``ras_op`` is
``RasNone``) and the return's own PC as the next PC, and delivers the return
with ``pred_taken`` set and its own PC as ``pred_target``. The same holds for
a return at a BTB slot of another kind. Only such a correction names a
return without a pop, and gz_nextpc acts on it as on any correction, with
P0 held from that cycle until the next restart, as after a cut. The aligner
drops the rest of the block as after every correction, so nothing behind the
return is delivered. The correction writes the return into the FTQ entry as
a corrected end, so training gives it a BTB entry at commit.

A line of the micro-op cache that was built while the stack held links can
hold such a return before its end. The micro-op cache corrects a hit on that
line at the return in the same way, so the same correction reaches gz_nextpc
from either port.

3.6 Histories
-------------

A block that leaves P3 without being killed updates the TAGE histories with
``restore`` clear and the step of its final block (conditionals up to the
end, last direction, taken flag and target). The update is sent one cycle
after P2 because the P2 result is registered. Every restart other than a
rewind sends ``restore`` set with the histories that gz_tage returned for the
cut block, which the FTQ entry keeps, and the step up to the restart
position. For a resolution the step counts the conditional slots before the
position and the resolved branch when it is conditional. An override sends
its own block's step.

3.7 Commit and training
-----------------------

``commit_i`` is registered on every edge. When the head entry is strictly
older than the registered index, the training sequencer reads it, and the
entry is freed at the end of the cycle in which every write it needs is
accepted. One entry is freed a cycle at most.

The writes of a committed block are listed in the following table.

.. list-table:: Training writes.
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Written when
   * - BTB
     - the block was truncated by a decode correction (see the correction
       table below), or by a mispredicted resolution at its end of a taken
       conditional that no slot there predicted not taken, an indirect jump
       or call, or a return that the BTB did not give as the P2 end at that
       offset
   * - indirect predictor
     - the block holds a kept resolution record of an indirect jump or call
   * - TAGE
     - a kept conditional slot has a kept resolution record at its offset,
       which gives its direction and mispredict, or the BTB write allocates a
       taken conditional where no slot lies at the block end, which trains
       the slot it will take (the number of older conditional slots, if
       below two) as taken and mispredicted
   * - micro-BTB
     - P2 overrode the block, or kept a difference and the block was then
       corrected, the block is not cut, its end was not set by a trap, and it
       is taken, ends not taken at its second conditional slot, or runs to
       the line end

A resolution record or a conditional slot is kept when its offset lies
before the block's end offset, or at the end offset when no restart that
removed its instruction (``survive`` clear) cut the block there. A block cut
by such a restart can still hold records of wrong-path branches behind its
end and the removed instruction's own resolution, and these train nothing.
The resolution that sets a BTB write at the block end must be kept in the
same way.

Each resolution that is not behind an older redirect of its cycle takes the
first free record of its entry, and one that finds none is dropped. Branches
on the wrong path behind a mispredict can resolve before it and fill the
three records. A mispredicted resolution therefore first frees every record
of its entry at a higher offset, which can only belong to the wrong path,
so the resolution that ends the block is always recorded and its BTB write
is not lost (``top_probe_block_end_11``).

A correction ends the block at the instruction that covers the end its
prediction named. The end that the BTB named is the P2 end kept in the FTQ
entry, which is a taken hit or a stop at the second conditional slot. A
block that runs to its line end names none. The BTB write of a correction
is set by its kind, as listed in the following table.

.. list-table:: BTB write of a decode correction.
   :header-rows: 1
   :widths: 18 82

   * - Correction kind
     - Write
   * - ``CfiNone``
     - removal at the named end when it lies in a halfword of the corrected
       instruction, otherwise at the first halfword of the next line for a
       32-bit instruction in the last halfword, and at the instruction for
       any other
   * - ``CfiCond``
     - removal at the named end when it lies in a halfword of the corrected
       instruction, otherwise none
   * - any other kind
     - the branch at the instruction, with the correction's kind, length and
       next PC

The removal is sent to the named end because the BTB finds an entry by its
offset, and an entry in the second halfword of an instruction is not found
from the first. A correction carries the fall-through address of a
conditional and not its target, so the conditional gets its entry only
when it resolves taken. A 32-bit instruction in the last halfword is also
corrected to fall through when the next block ends at that block's first
halfword (gz_align, section 3.3). The correction removes the next block
before it trains, so the entry that named its end is removed with the
correction of this block.

A conditional resolved taken at the block end is written when no slot lies
there, or when the slot there predicted it taken. In the second case only
the target was wrong, and the write replaces it with the resolved target.
A conditional that its slot predicted not taken keeps its entry and trains
the slot's direction through TAGE.

A BTB write carries the branch's length, from the correction or the
resolution record that set the end. A write that is accepted while another
write of the block waits is not sent again. The entry also waits while
``tage_train_ready_i`` is low, which gz_tage does for one cycle at a time
during its sweep after reset, whether or not the block trains TAGE. The
micro-BTB is written only from this read, so a block on a path that is
squashed later leaves no entry. Its entry keeps the block's length.

3.8 Start after reset
---------------------

After reset nothing is fetched until the first trap-port transfer. Its block
is written into entry 0 and presented in the flush cycle with the trap's PC
and privilege. While ``tage_ready_i`` is low the micro-BTB is not used and
P2 gives the sequential block, so every block is sequential. P0 samples
``tage_ready_i`` one cycle late.

4 FTQ Entry
===========

An entry holds the fields listed in the following table. The block fields are
stored in the layout of ``gz_fetch_req_t``.

.. list-table:: FTQ entry fields.
   :header-rows: 1
   :widths: 24 16 60

   * - Field
     - Written
     - Meaning
   * - block
     - P0, restart, override
     - start PC, end offset, taken, kind, length of the end, crossing, next
       PC, privilege, lap, redirect, ``ras_empty``
   * - ``ras``
     - P0
     - stack checkpoint before the block: privilege, top (5), count (6), top
       entry (64), clear epoch (2)
   * - ``domain``, ``ubtb_hit``, ``ras_underflow``
     - P0
     - domain of the prediction, micro-BTB hit, return on an empty stack
   * - ``cond[1:0]``
     - P3
     - conditional slot: valid, offset, predicted direction
   * - ``tage``, ``btb``, ``ind``
     - P3
     - predictor metadata returned at training
   * - ``hist``
     - P3
     - global (128) and path (16) histories before the block
   * - ``end_hit``, ``end_kind``, ``end_offset``, ``ind_hit``
     - P3
     - the P2 end came from a BTB hit of that kind at that offset, indirect
       hit
   * - ``overridden``, ``kept``
     - P3
     - P2 overrode the block, or differed and was not acted on
   * - records
     - resolution
     - three outcomes (offset, kind, length, taken, mispredict, target) with
       a used bit each
   * - cut, end source
     - restart
     - the instruction at ``end_offset`` is not part of the block, and which
       restart last set the end (prediction, resolution, correction, trap)

5 Redirects
===========

5.1 Restart select
------------------

In one cycle the unit acts on one of a back-end redirect, a decode
correction and an override or cut, in that order of priority. A rewind may
act in the same cycle as an override. A cut beaten by a redirect or a
correction is dropped. A redirect empties every stage, and a correction of
an older block kills the cut block. No correction of the cut block itself
acts in the cut cycle: the aligner sees the block's first window in that
cycle at the earliest, and the micro-op cache raises its correction two
cycles after F2, which is no earlier than P2 of the block. A later
correction behind the return is ignored while the cut holds. Among the
back-end sources the oldest position wins, and at one position the trap
wins, then the mistaint, then resolution lane 0, then lane 1.

``trap_i`` is registered where it enters and competes in the next cycle, so
a trap is acted on two cycles after it is presented, one later than a
resolution or mistaint. A resolution or mistaint at an older position in the
cycle of the trap removes the trapping micro-op, and the trap is dropped.
While the registered trap is valid, ``trap_hold_o`` keeps gz_uq from
presenting micro-ops, because the back end flushed when it sent the trap.

A restart cuts the entry at its position, frees every younger entry and
writes the new block into the next entry, which is presented in the same
cycle with ``redirect`` set. When the FTQ is full and the position is in the
youngest entry, the new block waits at P0 until commit frees the head.

Every back-end redirect is broadcast on ``restart_o`` in its flush cycle.
``restart_o.prev_priv`` is the privilege of the FTQ entry at the redirect
position, read from the FTQ with the restart metadata one cycle ahead. This
differs from the fetch privilege when a trap at a younger position has
already moved fetch to another privilege. A surviving interrupt is taken
after its micro-op, at the privilege that a return at that micro-op or a
trap after it has set, so it reports the fetch privilege instead, as does
the first trap after reset, whose entry holds nothing.

5.2 Decode corrections
----------------------

Corrections from gz_align and from the micro-op cache are registered, and the
older of the two positions is taken when both arrive together. A registered
correction is acted on in the next cycle with ``kill_o.all`` set. It is
dropped when a back-end redirect is acted on in its arrival cycle or the
next, or when an earlier correction at an older or the same position is acted
on in its arrival cycle. An older one is taken and acted on in the next
cycle, because the micro-op cache corrects its blocks ahead of decode and the
aligner can correct an older block one cycle after the cache corrected a
younger one, whose kill spares the older block.

A correction from the micro-op cache sends ``kill_o`` with ``all`` clear,
naming the entry after the corrected one. When the corrected entry is the
youngest of a full FTQ, that entry is the head, and the kill would cover
every entry, blocks past stage T included. The kill is then held and sent in
the first cycle after commit has freed the head, and a restart or rewind
acting before then drops it. No entry is allocated while it is held, because
the new block waits at P0 for a free entry. Only the micro-op cache, which
drops its blocks until the kill arrives, waits on it.

5.3 Rewind
----------

A rewind is registered and acted on in the next cycle. ``kill_o`` names the
rewound block with ``all`` clear, the fetch pointer returns to that block,
and it is presented from the FTQ in the same cycle. No prediction changes, so
the histories and the return stack are not repaired. A rewind is dropped
when a back-end redirect or correction acts in its arrival cycle or the next,
and when an override, cut or rewind acting in its arrival cycle kills its
block. When an override acts with a rewind, the kill and the fetch pointer
take the older of the two blocks.

5.4 Return stack repair
-----------------------

Every restart other than a rewind repairs the stack of the cut entry's
privilege from the entry's checkpoint and then applies the action at the
restart position. The actions are listed in the following table.

.. list-table:: Stack action at a restart position.
   :header-rows: 1
   :widths: 30 70

   * - Restart
     - Action
   * - resolution of a return
     - pop
   * - resolution of an indirect call
     - push the position's PC plus the length that the resolution reports
   * - decode correction
     - its ``ras_op`` with its ``link``
   * - override
     - the action of the P2 block's end, a call pushing its PC plus its BTB
       length
   * - cut
     - none, a pop of the empty stack
   * - trap, mistaint, other resolutions
     - none

A trap repairs the stack of the old privilege, and P0 continues with the
stack of the new one. A domain switch sets every count to zero at once and
again in the cycle of the next back-end redirect, which is the switch's
refetch. Every checkpoint carries the clear epoch of gz_ras, and a repair
from a checkpoint of an older epoch restores an empty stack, so no repair
after the clear, in its cycle or later, brings back a count from before the
switch. A return predicted on an empty stack, or corrected on one by the
aligner, gets its own PC as the next PC and holds P0 until a restart.

6 Return Stack Port
===================

gz_nextpc drives the repair and the P0 action of gz_ras and reads the state
of the P0 privilege's stack in the same cycle, as listed in the following
table.

.. list-table:: gz_ras connection.
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - ``ras_clear_o``
     - every count to zero
   * - ``ras_repair_o`` and ``ras_repair_{priv,top,count,value,epoch,op,link}_o``
     - checkpoint and action of a restart
   * - ``ras_priv_o``, ``ras_op_valid_o``, ``ras_op_o``, ``ras_link_o``
     - P0 privilege and the action of the allocated block
   * - ``ras_top_i``, ``ras_count_i``, ``ras_value_i``, ``ras_epoch_i``
     - state of the P0 stack after this cycle's repair and the current clear
       epoch, which are also the checkpoint of the P0 block

7 Domains and Flushes
=====================

Every micro-BTB hit needs the entry's privilege and domain to equal those of
the lookup, and the same fields go to gz_btb. The domain is registered from
``policy_i`` before use. The first prediction in a new domain comes from the
refetch after the ``gzdomain`` write, which is at least one cycle later, so
it already sees the new domain. ``pred_flush_o`` pulses with
``flush_req_i.pred``, and with ``flush_req_i.domain_switch`` when
``flush_pred_on_switch`` is set. The micro-BTB is emptied on the same edge, so
the first prediction in the new domain sees no entry.

Blocks older than a switch can reach the FTQ head after its flush. A block
whose ``domain`` differs from the current domain writes no BTB, indirect or
micro-BTB entry, so no entry of the old domain is left behind the flush.
TAGE is not tagged by domain, and the slots with resolution records still
train it. A BTB or indirect write that already waits for its port when the
domain changes is kept, as the handshake requires, and is withdrawn only in
a predictor flush cycle, where the flush stands for it.

8 Timing
========

The P0 loop runs from the PC register through the micro-BTB compare and the
three-input select back to the PC register. A back-end redirect still drives
P0 and ``fetch_req_o`` in the cycle after it is accepted, so the decode-path
mispredict latency keeps its stage count.

The restart that acts in a cycle is known one cycle earlier, from the
arbiter's winner ahead of its register, the correction being accepted and the
P2 difference. The select of the restart, its FTQ entry, the back-end or
correction target and the privilege of the new block are registered then, so
a restart cycle starts from these flops and not from the redirect register.
The privilege of each source's entry is read from the FTQ beside the
arbitration, and the winner picks one. The trap port is registered before the
arbitration, which takes it off the path into the restart read. The mistaint
target, whose line comes from an FTQ read, is selected after the other
targets have been ORed. The override target is not registered
again, because the P2 select ends too late for another select, and P0 takes
it from the P3 register. The select is kept in the copies listed in the
following table, so that no copy drives every reader.

.. list-table:: Copies of the restart select.
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Readers
   * - ``restart_q``
     - control of the restart cycle (FTQ, stages, stack repair, holds)
   * - ``restart_lookup_q``
     - micro-BTB match select and P0 privilege
   * - ``back_q``
     - back-end redirect or correction acts (control)
   * - ``back_pc_sel_q``, ``back_lookup_q``
     - back-end or correction target into the P0 PC, and the micro-BTB match
       of that target against the match of the override target
   * - ``override_pc_sel_q``
     - override target into the P0 PC
   * - ``hist_back_q``, ``hist_override_q``
     - valid and restore flags of the history update
   * - ``hist_back_sel_q``, ``hist_override_sel_q``
     - history and step selects of the history update

The micro-BTB compares the sequential PC, the back-end or correction target
and the override target with three sets of comparators, and the restart
selects act on the match bits, so each target register drives its compares
directly. The stack count arrives late from gz_ras, so the empty-stack test is
the last select of the P0 next PC.

The FTQ forms the full and bypass flags of a restart from flops. The entry
after the next cycle's restart position and its compare with the head of the
next cycle are registered beside the restart entry, so the full test, the
allocation and the fetch request of a restart cycle start from registers. The
start line and the metadata of that entry, from which the return stack repair
and the call link of a restart start, are read in the same cycle and
registered, and an allocation of the entry in that cycle is passed on. The
read is selected one-hot, because each source's index is decoded beside the
arbitration and the winner picks one decode. Whether fetch has taken the entry
of the next cycle's restart, and whether that entry is the one fetch takes
next, are registered a cycle ahead from the fetch pointer and idle flag of the
next cycle, so an override selects its refetched block from flops. Whether a
held rewind names an older block than the one entering P3 is registered a
cycle ahead as well, because both select the fetch read. The arbiter orders
FTQ entries by their wrap against the head and a plain index compare, without
a subtract, and selects the winner's position and target by AND-OR on the
one-hot winner.

The P2 compare starts from the BTB and TAGE answers, which arrive late in
their cycle, so its result is registered before it drives the restart select.
Each hit's next PC and its compare with the P0 block are formed beside the
ranks, and the first end only selects among them. Each candidate target (the
hit's target, the indirect target, the stack top and the return's own
address) is compared with the P0 next PC on its own, and the hit's kind picks
a result. The fall-through address of each hit is formed beside the ranks as
well. A taken end and a stop at a second conditional never occur in one
block, so each is selected by its own AND-OR over the hits and the two
results are ORed. The start of the next line is formed at P0 and carried in
the stage registers, so P2 has no incrementer. The override decision is a single
register, and the call link of an overridden block is formed in P3. The
history update of a restart is selected by a register set a cycle ahead,
because the indirect predictor hashes it in the same cycle.

A micro-BTB write keeps its entry choice one-hot from the key compare to the
row enables. The first free entry and the round-robin victim, which is a
one-hot ring, come from flops alone. The training read of the FTQ head
selects with one-hot copies of the head pointer, one each for the block
fields, the P3 record and the outcome records, so no decode lies ahead of
the read.

The synthesis figures of the unit at the ASAP7 slow corner and 400 MHz are
given in the Gazipur-IFU Implementation, section 5.7. The draw moves the
worst slack by several tens of picoseconds. ``make synth-gz_nextpc`` (draw
0) misses by 8.1 ps from ``mistaint_i`` through the restart position into
``restart_after_full_q`` of the FTQ, and draws 1 and 2 of ``make
synth-spread-gz_nextpc`` give +65.5 and +38.8 ps on the same RTL.

9 Assertions
============

The concurrent assertions of the unit are listed in the following table. They
are left out of synthesis.

.. list-table:: Assertions of gz_nextpc.
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``a_pointer_order``, ``a_count_in_range``
     - FTQ pointers agree with the allocated and unfetched counts
   * - ``a_no_alloc_when_full``, ``a_take_needs_entry``
     - no allocation into a full FTQ, fetch takes only an existing block
   * - ``a_restart_in_range``, ``a_override_in_range``
     - a redirect names a fetched entry and an override an allocated one
   * - ``a_rewind_in_range``, ``a_pred_in_range``
     - a rewind names a fetched entry, a P3 record an allocated one
   * - ``a_commit_in_range``
     - the commit index names an allocated entry
   * - ``a_one_winner``, ``a_one_restart_source``
     - one back-end source and one restart source act per cycle
   * - ``a_correction_next_cycle``
     - a registered correction is acted on in the next cycle unless a
       redirect is acted on
   * - ``a_fetch_held``
     - a fetch request is held until taken unless a restart, override or
       rewind acts
   * - ``a_override_after_p2``, ``a_override_names_tail``
     - an override or cut follows a block in P2, and two stages never hold
       one entry
   * - ``a_stack_hold_until_restart``, ``a_lpad_hold``
     - nothing is allocated during a stack or landing-pad hold
   * - ``a_btb_held``, ``a_ind_held``
     - a training write is held until it is taken, or withdrawn in a
       predictor flush cycle when its block's domain is no longer current
   * - ``a_one_match``
     - one micro-BTB entry matches a lookup at most
   * - ``a_one_row``, ``a_victim_one_hot``
     - a micro-BTB write names exactly one entry, and the victim is one-hot
   * - ``a_restart_registers``, ``a_restart_entry``
     - the restart select copies, entry and target registered a cycle ahead
       equal the registered sources
   * - ``a_full_flag``, ``a_bypass_flag``
     - the FTQ full and bypass flags equal those formed from the counts
   * - ``a_restart_hot``
     - the entry after the restart position and its full test, registered a
       cycle ahead, equal those of the restart that acts
   * - ``a_head_one_hot``
     - the one-hot head copies equal the decoded head pointer
   * - ``a_rewind_order``
     - the registered order of a held rewind and the P3 block agrees with the
       entries
   * - ``a_hist_select``
     - the registered history select equals the restart that acts
   * - ``a_restart_fetched``
     - the fetched test of an overridden entry agrees with the ages
   * - ``a_ahead_select``
     - the one-hot entry of the next restart equals its decoded index
   * - ``a_restart_read``
     - the start line and metadata of the restart entry, read a cycle ahead,
       equal those of the entry when the restart acts
   * - ``a_refetch_own``
     - the registered test that fetch takes the overridden entry next
       agrees with the fetch index
   * - ``a_cut_fetched``
     - a cut that keeps the next entry is a cut, and its registered fetched
       test of that entry agrees with the ages
   * - ``a_trap_alone_first``
     - before the first trap only the trap port wins

10 Verification
===============

10.1 FTQ and redirect bench
---------------------------

``dv/nextpc/tb_gz_nextpc.sv`` drives gz_nextpc with predictors that hold no
branch, so every block is sequential. Its FTQ model picks the expected
redirect winner, frees entries on the commit timing of section 3.7 and checks
every fetch request, ``flush_o``, ``kill_o``, ``inval_o``, ``ftq_head_o`` and
every training read, and in every flush cycle ``restart_o`` against the
redirect that the model picked, with the previous privilege of section 5.1. The back-end model reports only on blocks fetched at
least 6 cycles earlier, raises corrections on blocks fetched 2 to 4 cycles
earlier, and presents stale corrections in flush cycles.

10.2 Prediction bench
---------------------

``dv/nextpc/tb_gz_nextpc_pred.sv`` runs small programs. A behavioural BTB and
TAGE (``tb_gz_pred_stub.sv``) answer from the program's branch list and fixed
directions, and gz_ras is the real unit. The bench executes every fetched
block against the program and answers as the back end or the aligner would:
a mispredicted conditional, return or indirect jump is resolved, a direct
jump that the block does not predict is corrected on either correction port
at random, and ecall, sret and ``gzdomain`` writes are traps. Its checks are the following:

- each fetched block follows the youngest held block or the expected
  redirect target, and carries the expected ``uopc_mode``;
- nothing is allocated during a landing-pad hold, and every block allocated
  during a TAGE sweep is sequential;
- a stack model written from section 5.4 follows every P0 allocation and
  override and checks each predicted return target, the empty-stack rule and
  the P0 hold;
- each executed block equals the P2 block that the bench computes from the
  program with the rules of section 3.2, unless P2 kept its difference, and
  no difference is kept on a block that holds a return on an empty stack;
- every micro-BTB write comes with the training read of a block that P2
  overrode or kept, and each such block is written when the rules of section
  3.7 say so;
- every history repair carries histories that the stand-in TAGE returned;
- every BTB write names a program branch with its kind and, for a direct
  branch, its target, and every removal names an address without a branch;
- every cut ends its block at a return of the program on an empty stack of
  the model, no later than the block fetch took, and kills from the next
  entry when it kills;
- no block is overridden from a BTB answer that lost a bank reaching it, or
  when P0 ended it at a return on an empty stack. The stand-in BTB loses a
  bank at random with ``+lost``, hiding its branches and setting its lost
  bits, and the bench finds those answers from the lookups it saw;
- a BTB write of a conditional names one that the program takes;
- every indirect write carries the target of an indirect jump or call of the
  program at or after the block start in the block's line, and every trained
  TAGE slot names a conditional of the program with its fixed direction, so
  an outcome reported for a branch that a trap then removed trains nothing;
- no micro-BTB write is made for a block of another domain than the current
  one, and no BTB or indirect write of another domain is taken after a
  flushing switch. After a switch that does not flush, such a write is
  allowed, as it can only be one that waited for its port across the
  switch, and ``nextpc_switch_train_keep`` requires at least one.

The FTQ and redirect bench takes each trap from the cycle after it is
presented, drops it when an older resolution or mistaint came with it, and
checks ``trap_hold_o`` in every cycle. While a trap waits, its back end
reports nothing younger and does not move the commit pointer past it.

The ``train`` tests of the prediction bench drive the ports without the
program model. The bench stands in for the aligner and the back end of a
block, commits that block alone and compares its BTB writes, and after a
resolution its TAGE training, with the rules of section 3.7, which the bench
holds in functions of its own. A block that P2 keeps is reached by teaching
the micro-BTB the old block, clearing the stand-in BTB and returning to the
line through a mispredict.

The tests of both benches are listed in the following table and run with
``make test``.

.. list-table:: Tests of gz_nextpc.
   :header-rows: 1
   :widths: 36 64

   * - Test
     - Case
   * - ``nextpc_dr2_full_ftq_redirect``
     - mispredict in the youngest entry of a full FTQ
   * - ``nextpc_two_lane_mispredict``
     - both lanes mispredict in one cycle
   * - ``nextpc_mistaint_vs_mispredict``
     - mistaint with a mispredict at the same or a younger position
   * - ``nextpc_redirect_commit_same_cycle``
     - redirect and commit in one cycle, FTQ full and not full
   * - ``nextpc_trap_first_cycle``
     - first trap in the first cycle after reset
   * - ``nextpc_older_after_trap``
     - in U mode, a trap into M at a younger position and, 1 to 7 cycles
       later, an interrupt, exception, mistaint or mispredict at an older
       one, which reports the privilege of its own entry as the previous one
   * - ``nextpc_interrupt_after_return``
     - a surviving interrupt after a return or a younger trap, which reports
       the privilege of the path after its position
   * - ``nextpc_reset_mid_traffic``
     - reset under random traffic, then restart
   * - ``nextpc_lap_hold``
     - a copy of the head block is reported while commit runs ahead, and
       the head waits 16 entries past it until the copy goes; the bench
       checks the lap of every fetch request and training read
   * - ``nextpc_soak_seed1`` to ``seed3``, ``nextpc_soak_slow_commit``
     - random redirects, corrections, commits and backpressure
   * - ``nextpc_override``
     - two lines that jump to each other: overrides on the first pass only,
       then the micro-BTB predicts both
   * - ``nextpc_ras_overflow_trap``
     - 40 nested calls, a trap into an S handler that calls and returns,
       sret, then 40 returns, of which exactly 8 find the stack empty
   * - ``nextpc_underflow_stall``
     - a return right after reset holds P0 until its resolution
   * - ``nextpc_domain_switch``
     - three calls, a ``gzdomain`` write, then three returns that each find
       the stack empty, with one predictor flush
   * - ``nextpc_ubtb_wrong_path``
     - an override on a path that a mispredict squashes leaves no micro-BTB
       entry
   * - ``nextpc_rewind``
     - random rewinds in straight code, with slow BTB and indirect write
       readiness and random landing-pad holds
   * - ``nextpc_keep_first_block``
     - P2 differences on the first block after a mispredict are kept, later
       blocks are overridden
   * - ``nextpc_tage_sweep``
     - the two-line loop with TAGE not ready for 60 cycles, during which
       every allocated block must be sequential, with random landing-pad
       holds
   * - ``nextpc_pred_reset_mid_traffic``
     - a loop with a call and a return, reset three times in traffic with
       the first trap in the first cycle after reset, and rewinds
   * - ``nextpc_pred_soak_seed1``, ``seed2``
     - sixteen lines of random conditionals and jumps, a fifth of them not
       in the BTB, random TAGE directions, rewinds, landing-pad holds, slow
       commit or slow training writes, 6,000 cycles
   * - ``nextpc_p2_rules``
     - four lines: three conditionals not taken before a jump, where the
       block ends after the second and the next block predicts the third, a
       taken second conditional ahead of a jump, a taken first conditional,
       and a branch below the start offset, with no redirect once learned
   * - ``nextpc_lost_bank_seed1``, ``seed2``
     - the random soak with a lost BTB bank in 10% and 20% of lookups, the
       second with slow training writes
   * - ``nextpc_cut_collide``
     - a ring of 48 lines that nothing calls, with a return every sixth
       line, random conditionals and uncached jumps. Blocks run only in the
       cycle before a cut, so that their mispredicts and corrections act in
       the cut's cycle, and the run fails below 20 cuts dropped by each
   * - ``nextpc_trap_flip``
     - an M-mode loop with a never-taken conditional and an indirect jump.
       The back end resolves one of them to a wrong outcome at random and
       removes it with an interrupt (``survive`` 0) once its block is the
       oldest, and the handler returns to it through ``xret``. Other
       interrupts keep a correctly resolved branch (``survive`` 1), which
       must still train. The run fails below 20 of each, below 20 cut blocks
       trained or below 5 indirect writes of kept branches
   * - ``nextpc_switch_train``
     - a ring of eight lines, each left by a jump that the BTB does not
       hold, with a conditional, an indirect jump and a flushing
       ``gzdomain`` write once a pass. Commit lags, so blocks older than a
       switch train after its flush, and the run fails below 20 of them
   * - ``nextpc_switch_train_keep``
     - as ``nextpc_switch_train`` with switches that do not flush and slow
       training ports, and at least one write must wait for its port across
       a switch and then be taken
   * - ``nextpc_train_cond_tail``
     - a correction at a 32-bit conditional whose second halfword the BTB
       names as a taken end, which removes the entry at that halfword
   * - ``nextpc_train_rvc_cond``
     - a correction at a compressed conditional that the BTB names at its
       start as a jump, which removes that entry
   * - ``nextpc_train_none_tail``
     - a correction to fall through at a 32-bit instruction whose second
       halfword the BTB names, which removes the entry there
   * - ``nextpc_train_cond_unnamed``
     - a correction at a conditional in a block that P2 kept, whose end only
       the micro-BTB named, which writes nothing
   * - ``nextpc_train_cond_last_slot``
     - as ``nextpc_train_cond_unnamed``, with a BTB conditional at the
       corrected instruction and a second one in the last halfword, which
       writes nothing
   * - ``nextpc_train_cross``
     - a correction to fall through at a 32-bit instruction in the last
       halfword whose second half the BTB names as the end of the next
       block, which removes the entry at the first halfword of the next line
   * - ``nextpc_train_res_target``
     - a conditional predicted taken at the block end to an old target and
       resolved taken, which writes the resolved target and trains its
       slot taken
   * - ``nextpc_train_res_not_taken``
     - a second conditional predicted not taken at the block end and resolved
       taken, which writes nothing and trains its slot taken

10.3 Proofs
-----------

``make formal`` proves the FTQ pointer, count, fetch order and training
properties at four entries (``formal/gz_ftq_props.sv``) against a model that
keeps an allocated and a fetched bit per entry. The free environment includes
overrides that fetch their own entry again, overrides of unfetched entries,
and rewinds alone or with an override, and the cover task reaches each of
them. A fetch of the overridden entry in the override cycle is left out of
the fetch-order properties, because gz_nextpc presents that block from its
stage register. The harness gives the FTQ each restart position a cycle
ahead, as gz_nextpc does. Cuts of allocated entries, with and without the
kept next entry and with a rewind of a kept entry, are in the free
environment, and the cover task reaches a cut of an unfetched entry and a
fetch in the cycle of a cut that keeps the next entry. A second proof shows that gz_nextpc allocates only
while the FTQ is not full and takes only an existing block.

10.4 Coverage limits
--------------------

The prediction bench runs 4-byte instructions at even offsets only, so no
return sits in the last halfword and no cut keeps the next entry there. That
case is covered by the FTQ proofs alone, and the override of a 2-byte return
in the last halfword is met only at the top level (``top_uopc_rand_2``,
``top_cut_stale_ret_short``). Not covered by these benches: the
completeness of BTB writes outside the ``train`` tests, the completeness of
indirect and TAGE writes (only their contents are checked), the mispredict
bits of TAGE training outside the two resolutions of the ``train`` tests,
indirect predictor lookups, corrections on both ports in one cycle, the
history step values, and a rewind in the same cycle as an override. The
prediction bench's programs hold 32-bit instructions only, so every length
they drive is ``CfiLen4``, and only the ``train`` tests drive ``CfiLen2``. Compressed
and fused calls are checked at the top level (``top_weak_rvc_return``,
``top_weak_fused_link``). No test allocates the entry that a restart names in
the next cycle, so the pass-on of that allocation into the registered restart
read is not exercised.
