=======================
gz_align: Aligner
=======================

1 Design
========

gz_align turns the 32-byte windows of the fetch unit into groups of up to four
instructions for the decoders. It spans two stages. In A0 the window at the
input is split into instructions: every halfword that starts an instruction of
the fetch block is marked, the instruction at every halfword is predecoded and
checked against the block's prediction, and the window is written into a fetch
buffer of four windows together with the start mask and these checks. In A1
the two oldest windows of the buffer are read as one span of 32 halfwords, the
first four unpicked starts are taken, each instruction is extracted, and the
group is registered for the decoders. A1 raises a decode correction when the
check of a picked instruction calls for one.

The buffer shifts, so the two oldest windows are always held in slots 0 and 1
and A1 reads them straight from their registers. Only a 32-bit instruction in
the last halfword of the oldest window is checked in A1, because its second
halfword arrives with the next window.

Because A1 always sees the window after the oldest one, an instruction that
starts in the last halfword of a window is joined with the first halfword of
the next window without a wait. The next window can be the following window of
the block, the first window of the next sequential block (an instruction that
crosses a 64-byte line or a page), or the extra window that the fetch unit
reads for a predicted-taken instruction at the line end. A1 takes instructions
from both windows in one cycle, so window, line and block boundaries cost no
cycle on straight-line code.

The unit is made of four files, listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - File
     - Contents
   * - ``gz_align``
     - shifting fetch buffer, carry state, stop states, output registers,
       assertions
   * - ``gz_align_boundary``
     - A0 start mask of one window, the carry into the next window and the
       check of every halfword
   * - ``gz_align_pick``
     - A1 selection of four starts, extraction, check of the crossing
       instruction, fused-pair hold and correction
   * - ``gz_align_pkg``
     - buffer entry type, predecode, slot check, fused-pair and age functions

2 Ports
=======

The ports of ``gz_align`` are listed in the following table. The module takes
the configuration ``Cfg`` and its port structs as type parameters
(``window_t``, ``inst_t``, ``dec_group_t``, ``dec_corr_t``, ``kill_t``,
``cut_t``).

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, active-low asynchronous reset
   * - ``flush_i``
     - in
     - logic
     - back-end redirect, drops all state and the transfers of the cycle
   * - ``kill_i``
     - in
     - ``gz_kill_t``
     - front-end kill, all or a block and every younger one
   * - ``cut_i``
     - in
     - ``gz_cut_t``
     - cut of a block after a return on an empty stack (section 3.6)
   * - ``ftq_head_i``
     - in
     - ``gz_ftq_idx_t``
     - oldest FTQ entry, the base of age compares
   * - ``ftq_head_lap_i``
     - in
     - logic
     - lap of the FTQ head
   * - ``window_i``
     - in
     - ``gz_window_t``
     - one window from the fetch unit, valid inside
   * - ``window_ready_o``
     - out
     - logic
     - the window is taken on this edge, low during reset
   * - ``dec_group_o``
     - out
     - ``gz_dec_group_t``
     - up to four instructions in lanes 0 to 3 without gaps
   * - ``dec_group_ready_i``
     - in
     - logic
     - the decoders take the whole group
   * - ``dec_corr_o``
     - out
     - ``gz_dec_corr_t``
     - decode correction, valid for one cycle

3 Operation
===========

3.1 Instruction starts
----------------------

A0 walks the 16 halfwords of the window from the first halfword of the block
(``first_half``) to ``last_half``. A halfword is a start unless it is the
second halfword of a 32-bit instruction that starts one halfword earlier, and
the walk begins with the carry of the previous window. Starts at a line offset
beyond ``end_offset`` are dropped, because the block ends at the instruction
that covers ``end_offset``. A window flagged ``cross_extra`` has no starts.
Nor has a window of a block that the FTQ head has passed (section 3.5),
whose carry out is still found by the walk.
The carry out of a window is set when its last halfword starts a 32-bit
instruction of the block. The walk is computed as a parallel prefix over the
16 halfwords.

A0 also checks the instruction that would start at each halfword, whether or
not it is a start. The results kept in the buffer entry are listed in the
following table. They are zero for a window with ``fault`` set.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Result
     - Meaning
   * - ``correct``
     - the instruction raises a correction (section 3.3)
   * - ``empty_ret``
     - the instruction is a return on an empty stack that the block does not
       end at (section 3.3)
   * - ``slot_hit``
     - the instruction is the predicted-taken slot and matches the prediction
   * - ``covers_end``
     - the instruction covers ``end_offset``
   * - ``fuse_first``, ``fuse_second``
     - fused-pair class and register of the instruction as first and as
       second of a pair

A window is written into the buffer when it has a start or completes a carried
instruction. Any other window is dropped at A0, which includes the extra window
of a taken block whose last instruction does not cross the line. A window is
taken whenever the buffer has a free entry and no correction is being sent
(section 3.5), so ``window_ready_o`` depends only on registered state and the
reset.

3.2 Pick
--------

A1 takes the first four remaining starts of the two oldest windows in program
order and forms one instruction from each. The fields of an instruction are
given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``pos``
     - FTQ index of the window that holds the first halfword, and the line
       offset of that halfword
   * - ``lap``
     - lap of that FTQ index, from the window
   * - ``pc``
     - address of the first halfword
   * - ``instr``
     - the encoding, a compressed one in bits 15:0, zero for a faulting
       instruction
   * - ``rvc``
     - the encoding is 16 bits long, zero for a faulting instruction
   * - ``fault``, ``fault_addr``
     - see section 3.4, zero when there is no fault
   * - ``pred_taken``, ``pred_target``
     - see section 3.3, zero otherwise

A lane is taken only when the instruction is complete, so a 32-bit
instruction in the last halfword of the second window waits one cycle. The
group ends after a faulting instruction and after a corrected one.

Fused pairs are never split between groups. When the last lane of a group
would be a ``lui``, ``auipc`` or ``slli`` (also in compressed form) that does
not cover the block end, the next instruction of the block is looked at. When
the two form a pair as defined in the interface specification (section 4.5
of the Gazipur-IFU Interface Specification), or when the next instruction is
not in the buffer yet, the lane is left for the next group. A group of three
follows, or no group when the lane is the first.

The starts are selected by a parallel prefix count over each window, saturated
at five, and the count of the oldest window is added to the counts of the
next. The checks of the selected halfwords, together with completeness and
faults, decide which lanes are valid. The instruction fields are then taken
from the selected halfwords, and the target of a direct jump is added.

Windows leave the buffer when their last start is picked, up to two a cycle,
so an empty or used-up window at the head costs no cycle. The remaining
windows shift down by the number popped, and the incoming window is written
into the first free slot.

Because the valid lanes always take the oldest starts, a window is used up
when the number of starts from the head to its end is no more than the number
of valid lanes. The pops are found from the saturated window counts and the
lane valid mask in this way, without forming the used starts. The used starts
are still formed, but only to clear the start mask of the window that stays
at the head.

3.3 Predecode and corrections
-----------------------------

Every picked instruction is predecoded into its control-flow kind, its RAS
action and, for ``jal`` and ``c.j``, its target. The kinds follow the
RISC-V convention for the return-address stack in the following table, where
a link register is ``x1`` or ``x5``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Instruction
     - Kind
     - RAS action
   * - ``jal`` with a link ``rd``
     - ``CfiCall``
     - push
   * - ``jal`` otherwise, ``c.j``
     - ``CfiJump``
     - none
   * - ``jalr`` with a link ``rd`` (``c.jalr``)
     - ``CfiIndCall``
     - push, or pop then push when ``rs1`` is another link register
   * - ``jalr`` with a link ``rs1`` only (``c.jr``)
     - ``CfiRet``
     - pop
   * - other ``jalr``
     - ``CfiInd``
     - none
   * - conditional branch, ``c.beqz``, ``c.bnez``
     - ``CfiCond``
     - none

The instruction that covers ``end_offset`` of a block with ``taken`` set is
its predicted-taken slot. It gets ``pred_taken`` and ``pred_target`` equal to
``next_pc`` when it starts at ``end_offset``, its kind equals ``cfi`` and, for
a direct jump, its target equals ``next_pc``. Otherwise it is corrected. A
direct jump that is not the predicted-taken slot is also corrected.

A block with ``taken`` clear and a ``cfi`` other than ``CfiNone`` ends at a
branch predicted not taken, and fetch goes on at the address that the
predicted length gives. The instruction that covers ``end_offset`` must
therefore start there with kind ``cfi`` and length ``len``, and is corrected
otherwise. A block with ``taken`` clear and ``CfiNone`` runs to its line end
and is not checked. A stale BTB entry can also end the next block at its
first halfword while that halfword is the second half of a 32-bit
instruction in the last halfword of this window. That block holds no start,
so nothing would end it. A1 therefore also corrects the crossing instruction
when the next window belongs to another block whose ``end_offset`` is that
window's first halfword, and fetch goes on behind the instruction.

That check is made once, when the crossing instruction is picked. A partial
kill after the pick can name the next block, and the block is then fetched
again with the carry restored and possibly a new prediction. A0 therefore
marks the first window of a block that arrives with a carry and whose
``end_offset`` is its first halfword (``end_in_carry``). Such a window holds
no start. While the crossing instruction is still in the buffer, the window
sits behind it and the check above applies. A marked window that reaches
slot 0 follows a crossing instruction that has already been picked, so A1
picks no group in that cycle and raises the correction of the crossing
instruction itself, with the fields that the check above gives (``pos`` of
offset 15 or 31 in the FTQ entry before, ``next_pc`` and ``link`` two bytes
into the window, ``CfiNone``, ``CfiLen4`` and ``RasNone``). The mark is
cleared on the same edge. The correction is not sent when the head has
passed the FTQ entry before, or when the crossing instruction lies at or
past a cut, and the window is then used up as usual.

A window carries ``ras_empty`` from its block, set when the return stack was
empty at the block's start. In such a block a return that is not the matching
predicted-taken slot meets the empty stack and is corrected too, whether it
is at no slot or at a slot of another kind. Its correction has the return's
own PC as ``next_pc`` and ``RasNone`` as ``ras_op``, and the return is
delivered with ``pred_taken`` set and its own PC as ``pred_target``. gz_nextpc
holds P0 on it until the next restart.

A window also carries ``len``, the length that the block's prediction gives
the instruction at ``end_offset``. In a block with ``ras_empty`` set, a return
at the slot whose own length differs from ``len`` is not the matching slot
and is corrected as above. A stale BTB slot can give a compressed return in
the last halfword a length of 4, and the cut then keeps the next entry,
whose halfword 0 starts an instruction. The correction kills that entry, so
no later kill can let the instruction through.

A correction is registered at A1 and presented on ``dec_corr_o`` for one cycle
with the fields in the following table. The corrected instruction is the last
lane of its group and is delivered.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``pos``
     - position of the corrected instruction
   * - ``next_pc``
     - the target of a direct jump, the return's own PC for a return on an
       empty stack, ``pc + len`` for any other instruction
   * - ``cfi``, ``ras_op``
     - kind and RAS action of the instruction, ``CfiNone`` for a
       non-branch, and ``RasNone`` for a return on an empty stack. In a
       block with ``taken`` clear, a correction other than of a direct jump
       or of a return on an empty stack has ``CfiNone`` and ``RasNone``, so
       the entry is recorded as falling through with no branch
   * - ``len``
     - ``CfiLen2`` for a compressed instruction, ``CfiLen4`` otherwise
   * - ``link``
     - ``pc + len``

A corrected direct jump is delivered with ``pred_taken`` set and its own
target. A faulting instruction is never corrected.

3.4 Faults
----------

A window with ``fault`` set keeps only its first start, because its data is
not valid. That instruction carries the window fault with ``fault_addr`` equal
to its ``pc``. A 32-bit instruction whose second halfword lies in a faulting
window carries that window's fault, with ``fault_addr`` equal to the address
of that window (the line start when the instruction crosses a line). The fault
of the first half wins over the fault of the second half. A window none of
whose halfwords is used by a delivered instruction never gives a fault.

After a faulting instruction is picked, no group is picked and every new
window is taken and dropped until ``flush_i``, or a partial kill that names
the block of the fault or an older one.

3.5 Flush and kill
------------------

The unit reacts to the redirect inputs as listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Event
     - Effect
   * - ``flush_i``
     - buffer, carry, output group, correction and stop states are cleared,
       and the window and group transfers of the cycle are void
   * - own correction
     - no window is taken in the cycle the correction is sent. From then on
       no group is picked and every new window is taken and dropped until
       ``kill_i`` with ``all`` set, or ``flush_i``. The buffer keeps its
       windows until then, and the kill or flush clears it. A correction of
       a passed block is not sent and ends this state at once
   * - ``kill_i``, ``all`` set
     - buffer and carry are cleared and the window of the cycle is dropped.
       The output group, which is older, is kept
   * - ``kill_i``, ``all`` clear
     - buffer windows, output lanes and the window of the cycle whose FTQ
       index is the named one or younger are dropped. No group is picked in
       that cycle. The carry is restored to its value at the first window of
       the named block. When the named block has no carry record, as a block
       that the micro-op cache delivered, the carry is kept if the kill
       removes no block that has a record, and cleared otherwise

A block that the micro-op cache delivered is also decoded, and the FTQ head
can pass it while its windows are still in the fetch queue or the aligner,
after which a new block may take its FTQ index. Every window therefore
carries the lap that its block was given at allocation, and the lap of the
head comes from gz_ftq on ``ftq_head_lap_i``. A window whose index and lap
read as older than the head belongs to a block that the head has passed. No
kill covers such a window, so the killed windows of the buffer are always
its younger end. A passed window is written without starts, so that only
its carry reaches the next block, and a buffer window whose block the head
passes loses its starts at the next edge. Its lanes already picked go on,
and gz_merge drops them. A window of such a block leaves no carry record.

A window of a passed block can still be picked from in the cycle in which
the head passes it, and the correction of an instruction picked then, or one
cycle earlier, would reach ``dec_corr_o`` when its block has been passed.
Such a correction belongs to a copy that gz_merge drops. The correction
register therefore keeps the lap of the corrected instruction's window, and
a correction whose block the head has passed in the cycle it is sent is
dropped at the port, and its stop ends on the same edge. Because a
correction leaves the buffer as it is and no window is taken in the cycle a
correction is sent, the pick then goes on from the buffer with nothing lost.
The passed window loses its starts on that edge.

The lap test holds while a copy lags the head by less than one lap, which
the FTQ ensures (Gazipur-IFU Microarchitecture, section 4.1).

The group on ``dec_group_o`` is driven from the output registers. In the
cycle of a kill it can still hold lanes that the kill covers, and gz_dec drops
those lanes when it takes the group, so a killed instruction is never
decoded. The receiver of ``dec_group_o`` must therefore apply ``kill_i`` of
the same cycle to it, as it applies ``flush_i``. Those lanes are always the
younger end of the group, because the lanes of a passed block are older and
are never killed.

The restore of the carry uses the carry recorded for the first window of
each block. A kill drops the records of the blocks it removes, and a flush
drops them all. A block older than the kill keeps its record, also across a
correction or a fault stop, so a later kill may name it. The restore assumes
that no partial kill names a block that raised a correction.

A block that the micro-op cache delivered is not fetched on the decode path,
so its windows never reach the aligner and it leaves no record. Windows
arrive in FTQ order, so a carry that is not restored from a record belongs
to a removed block exactly when the kill removes a block that has a record.
A record of a block that the head passes in the cycle of the kill is not yet
cleared and is left out of that test, because its block is older than any
kill. A carry joins only a window of its own block or the first window of
the next block (``a_carry_joins_own_block``).

3.6 Cut at a return
-------------------

When P2 finds a return on an empty stack in a block that fetch has already
taken, the block is kept and cut after the return instead of refetched.
``cut_i.last`` gives the position of the return. From the cycle ``cut_i`` is
valid until the next kill or flush, every start after that position is
removed: a start of the same FTQ index at a larger offset, or of a younger
index. A kill in the cycle of the cut does not end it.

The cut arrives no later than the cycle in which the first window of the
block enters A0. Windows written while the cut holds are masked at A0, and
no window already in the buffer when the cut arrives starts past it
(``a_cut_not_buffered``). Only the window taken in the cycle of the cut can
therefore start past it. That window is masked in the next cycle, in which
no group is picked when it belongs to the cut block or a younger one. The
carry out of a masked window is kept, so a return that crosses the line end
is completed by the first window of the next FTQ entry, none of whose
instructions is delivered.

The return at the cut is delivered as the last instruction of its block,
with ``pred_taken`` set and ``pred_target`` equal to its own ``pc``, as a
return predicted on an empty stack. A correction of that return is not
sent, because the return holds fetch until its mispredict and a correction
would restart fetch behind it.

4 Timing and Size
=================

A window taken on edge n can be picked on edge n + 1, and its first group is
at the decoders in the cycle after that, which gives one cycle for each of A0
and A1. The A1 loop, from the buffer registers through the start counts, the
lane checks and the pops back to the buffer, holds no predecode and no add.
The paths of each stage are listed in the following table.

The pops select the next contents of about 2,800 buffer flip-flops, so the
end of the A1 loop is kept short. The loop starts from ``live_q``, a
thermometer copy of ``count_q`` with one bit for each slot, so the valid
window flags are flip-flop outputs. The slot that the incoming window is
written into is decoded from ``count_q`` for each possible pop count ahead of
the pick. Every slot then takes one of four sources (the incoming window, its
own entry, or the entry one or two slots up) by a one-hot select that is a
single gate after the pops. The pops therefore drive one fanout tree and no
subtract.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Path
     - Logic
   * - A0, from ``window_i``
     - parallel start walk, predecode and target compare of 16 halfwords,
       write into the buffer slot
   * - A1 loop
     - prefix count over two windows of 16 starts, lane checks, fused-pair
       hold, pops from the window counts, one-hot slot select
   * - A1 to the output registers
     - halfword select, predecode, 21-bit parallel prefix target add with the
       upper PC bits incremented or decremented, correction select
   * - ``kill_i`` to the output registers
     - age compare of each output lane
   * - ``ftq_head_i`` to ``dec_corr_o``
     - lap compare of the registered correction
   * - ``kill_i`` to the carry
     - age compare of each carry record, OR of the records that the kill
       removes

A0 compares a jump target with ``next_pc`` without forming the sum. The
carry into each bit follows from the two operands and ``next_pc``, and the
sum is equal exactly when each of these carries is the carry out of the bit
below. Age compares against ``kill_i`` use the position of each index
relative to ``ftq_head_i`` instead of a subtraction.

The 21-bit target add in A1 uses a Kogge-Stone carry. The increment and
decrement of the window PC take the carry of each bit from a wide AND or OR
of the bits below, because plain adds map to ripple chains that miss the
clock in the whole fetch unit.

The pick does not move the output lanes down, because killed lanes are
always the younger end of the group, and the lap compares sit beside the
start walk and the kill compares.

At the slow corner of ASAP7 with the block constraints and a 2,500 ps
clock, the unit misses the clock in synthesis at some seeds.
``make synth-spread-gz_align`` gives a worst slack of -21.7 to +4.3 ps over
seeds 0 to 2, with a layout estimate of 0 to +9 ps, and the worst path is
the A0 check from ``window_i`` into a buffer slot. The worst slack of
synthesis is taken before the layout buffers the wide nets, so the timing of
the unit is judged from its layout, which the Gazipur-IFU Implementation
document gives in section 6.4. The paths of the whole design are listed in
the Known Issues, section 1.3.

The storage is listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Item
     - Entries
     - Contents
   * - fetch buffer
     - 4 windows
     - data, start mask, checks of 16 halfwords, FTQ index, block fields
   * - buffer fill
     - 3 bits and 4 bits
     - ``count_q`` and its thermometer copy ``live_q``
   * - output group
     - 4 lanes
     - ``gz_inst_t``
   * - carry of each block
     - 32 bits and 32 valid bits
     - carry into the block's first window

5 Verification
==============

The unit testbench (``dv/align``) drives the aligner from a model of next-PC
and fetch. It makes fetch blocks with right, stale, aliased and absent
predictions, cuts them into windows as the fetch unit does, and checks every
delivered instruction against a sequential walk of the same program image from
each block start. Corrections, faults, lost or extra instructions and split
fused pairs are errors. The stimulus contains random compressed and 32-bit
code at every alignment, fusible pairs and near misses, jumps and branches,
page faults and access faults, crossings of windows, lines and pages, random
decoder backpressure and window gaps, flushes in any cycle, kills that arrive
up to three cycles after a correction, partial kills and resets in mid-traffic
with a window in the first cycle after each reset.

The model of the decode stage drops the lanes of a group that a kill of the
same cycle covers, and fails a group whose kept lanes are not one run from
lane 0. A random run fails when fewer than ten lanes were handed on in the
cycle of their kill.

With ``+pass`` the FTQ head of the model may pass the oldest block while its
windows and instructions are still on their way, as after a delivery from
the micro-op cache. Only blocks without a correction or a fault are passed,
unless ``+pass_corr`` is given, which lets the head pass a block whose
correction has not been raised yet. Its corrected instruction can then be
picked in the cycle the head passes the block, and that correction must
not be sent. A block with a faulting window is not passed this way, because
the model walks such a block only up to the corrected instruction.
A block may also be passed in the cycle its correction is sent.
``+passed_corrs`` gives the number of corrected instructions of passed
blocks that must go out, which only happens when they are picked in the
cycle the block is passed or the one before, and ``+sent_corrs`` the number
of blocks that must be passed as their correction is sent. The instructions of a passed block may be delivered or dropped, in
order, and no kill covers them. A window that the kill of the cycle covers
is dropped by the aligner and shown again in the next cycle, as the fetch
queue does. A
passed block leaves the FTQ, so a new block may take its index while the
passed block is on its way. The head does not pass that new block before the
passed one is gone. A run with ``+pass`` fails when fewer than 100
instructions of passed blocks were dropped or fewer than 100 were delivered.
``+ahead`` sets how many windows fetch may run ahead (6 unless given), and
``+reuses`` the number of blocks issued at the index of a passed block still
on its way below which the run fails. ``+mode=straight`` runs straight-line
32-bit code with the random stimulus, which lets fetch run far ahead.

With ``+stop_kill`` a partial kill may name the block of a delivered fetch
fault, or an older block, while the redirect of the fault is still pending.
The model expects the named block again from its start, with the carry into
it. Such a run fails when fewer than 100 of these kills were made or fewer
than five named a block that starts behind a crossing instruction.

With ``+cut`` the model takes a return in the block whose first window is
next at A0 as a return on an empty stack, in the cycle of its A0 transfer or
earlier. It drives ``cut_i`` with a partial kill of the younger blocks, keeps
the next sequential block for its first window when the return crosses the
line end, and stops fetch until the flush that the return's mispredict
causes. The return must end its block, and nothing after it may be
delivered. Such a run fails when fewer than 50 cuts inside a line, ten
across the line end into the next block or 50 delivered returns at a cut
were seen.

With ``+skip`` (per mille of blocks) fetch changes at random between the
decode path and the micro-op cache, whose blocks are allocated but never
sent to the aligner. The change is made only at a block that does not fall
through from a crossing instruction, as the steering of the micro-op cache
keeps it. Partial kills then name blocks that the aligner never received,
and ``+skip_kills`` gives the number of kills of such a block, with a decoded
block behind it already at the aligner, below which the run fails. A block
fetched again after a kill stays on the decode path. A block whose window
has entered the aligner is fetched again with its own prediction when a
partial kill names it, because an override always comes before A0.
``+mode=skip_carry`` runs the traced rewind: entries 0 to 2 come from the
micro-op cache, the first window of entry 3 ends with the first half of a
``divw``, and a rewind kills entry 0 and every younger one while the second
window of entry 3 waits. Entry 0 is then fetched on the decode path from
halfword ``+skip_half`` of its line, and it must be delivered from its own
first instruction (a ``bgeu``), with no carry of the removed ``divw``.

With ``+stale_end`` (percent of blocks) a block ends where a BTB entry learnt
from other code could end it: in the second half of an instruction begun in
the block before, taken or not taken, or at a branch predicted not taken,
either at a conditional with its own or the other length or at any halfword
with any kind. The next block starts where that prediction falls through,
and the model expects the corrections of section 3.3. Such a run fails below
20 corrected and 20 kept not-taken ends, five corrections of a compressed
branch predicted 4 bytes long, five corrections of an end inside the
instruction before and three of those in a taken block.

When a partial kill names the block behind a crossing instruction, the new
prediction is checked again against that instruction, also when it has
already gone out. The correction is then owed after it and must come before
any younger instruction. As the commit pointer of the back end does, the
model's FTQ head stays at a block that ends with a crossing instruction
until an instruction of the next block has gone out, so such a correction
never names a passed block. ``+late_cross`` gives the number of corrections
owed after the crossing instruction went out below which the run fails.
``+rekill`` (percent) kills the block behind a crossing instruction that
went out in the last cycle and, when that block is fetched again behind a
crossing instruction, kills it once more before its first window reaches
A0, which gives it a new prediction.

The tests are listed in the following table and run with ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Stimulus
   * - ``align_random_s1`` to ``_s3``
     - random code and faults, three seeds
   * - ``align_random_high_base``
     - code around the 2 to the power 47 boundary, which exercises carries in
       the address adds
   * - ``align_random_stall``
     - decoders ready 30 percent of cycles, windows missing half the time
   * - ``align_random_redirects``
     - frequent flushes, partial kills and access faults
   * - ``align_page_cross_fault_second_half``
     - a 32-bit instruction at every page end, with page faults on the second
       half, on the first half and access faults on the second half
   * - ``align_page_cross_fault_stall``
     - the same with backpressure and gaps
   * - ``align_ipc_rv32``, ``align_ipc_rvc``
     - straight-line 32-bit and compressed code, no backpressure
   * - ``align_passed_blocks``
     - random code with ``+pass=100``, the head passing a block in flight in
       10 % of cycles, and partial kills in 3 % of cycles
   * - ``align_passed_blocks_stall``
     - the same with decoders ready 30 percent of cycles and windows missing
       40 percent of the time
   * - ``align_passed_index_reuse``
     - straight-line code with fetch up to 40 windows ahead, the head passing
       a block in flight in 30 % of cycles and decoders ready 30 percent of
       cycles, so that new blocks take the index of passed blocks on their
       way; at least 100 such blocks
   * - ``align_fault_stop_kill``
     - random code with access faults in 6 % of windows, and partial kills
       that name the block of a delivered fetch fault, or an older one,
       before the redirect (``+stop_kill``)
   * - ``align_cut``, ``align_cut_stall``
     - random code with returns, some of them 32 bits long at the line end,
       and cuts at a return in the block whose first window is next at A0
       (``+cut``), the second with backpressure and gaps
   * - ``align_skip_kill_carry``
     - the traced rewind (``+mode=skip_carry``), with entry 0 fetched again
       from halfword 0
   * - ``align_skip_kill_carry_mid``
     - the same, with entry 0 fetched again from halfword 3
   * - ``align_skip_random``
     - random code with ``+skip=300`` and partial kills, at least 50 kills
       of a block that the aligner never received
   * - ``align_skip_random_stall``
     - the same with decoders ready 30 percent of cycles and window gaps of
       40 percent
   * - ``align_skip_fault_stop_kill``
     - ``+skip=300`` with the fault-stop kills of ``align_fault_stop_kill``,
       at least 30 kills of an unreceived block
   * - ``align_skip_cut``
     - ``+skip=300`` with cuts and partial kills, at least 20 kills of an
       unreceived block
   * - ``align_stale_end``
     - random code with ``+stale_end=30``: ends inside the instruction begun
       in the block before, taken or not, and stops at conditionals with
       their own or the other length, at other kinds and at any halfword
   * - ``align_stale_end_stall``
     - the same with decoders ready 30 percent of cycles, window gaps of 40
       percent, partial kills and passed blocks
   * - ``align_passed_index_reuse_order``
     - as ``align_passed_index_reuse`` on seed 16, where lanes of a passed
       block leave after the head frees its index and a new block at that
       index starts again at offset 0 (``a_groups_in_order``)
   * - ``align_stale_end_refetch``
     - as ``align_stale_end_stall`` on seed 25, where a partial kill refetches
       the block behind a crossing instruction that A1 has already picked,
       and the new prediction ends that block at its first halfword, at
       least once after the instruction went out
   * - ``align_stale_end_rekill``
     - random code with ``+stale_end=30`` and ``+rekill=100`` over 200,000
       cycles, at least 10 corrections owed after the crossing instruction
       went out
   * - ``align_stale_end_rekill_passed``
     - the same with passed blocks, ``+pass_corr``, decoders ready 30
       percent of cycles and window gaps of 40 percent
   * - ``align_passed_correction``
     - random code with ``+pass=100`` and ``+pass_corr``, at least 50
       corrected instructions of passed blocks delivered and 20 blocks passed
       as their correction is sent
   * - ``align_passed_correction_stale``
     - the same with ``+stale_end=30``, decoders ready 30 percent of cycles
       and window gaps of 40 percent

The throughput figures measured by ``make test`` over 2,000 cycles are given in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Test
     - Figure
     - Instructions a cycle
   * - ``align_ipc_rv32``
     - ``align_ipc``
     - 4.000
   * - ``align_ipc_rvc``
     - ``align_ipc``
     - 4.000
