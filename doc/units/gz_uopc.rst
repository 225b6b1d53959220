===========================================
gz_uopc, gz_merge: Micro-op Cache and Merge
===========================================

1 Design
========

The micro-op cache keeps decoded micro-ops of hot code, so that a block that
hits is delivered without the aligner and the decoders. gz_uopc looks up every
block that fetch takes from the FTQ, in stages F0 to F2 beside gz_ifetch, and
hands the micro-ops of a hit to the merge stage. One lookup serves a whole
block, which is every line of its 64-byte line and up to 32 micro-ops. gz_merge
(stage M) takes blocks from the cache and from legacy decode in program order
and packs them eight micro-ops a cycle into the bundle for gz_taint.

A line holds up to eight micro-ops of one 32-byte region of one block, and it
ends at the region end, at the eighth micro-op or at the end of its block. Its
tag holds the address of its first instruction, the line number, the
privilege and the domain. A region holds at most sixteen instructions, so it
needs at most two lines, numbered 0 and 1. Line 1 follows a full line 0 of
the same region and block. A block therefore needs at most four lines.

The unit is made of the modules in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``gz_uopc``
     - F0 handshake and replays, line write stages, F1 and F2 registers,
       block table, physical hit check
   * - ``gz_uopc_store``
     - tag and data arrays, valid bits, write way, inclusion and the valid
       bits of the block in F1
   * - ``gz_uopc_lookup``
     - F1 pick of lines A to D, cut, cover and branch checks
   * - ``gz_uopc_join``
     - F2 join of the lines into the lanes of one packet in the stored form,
       and its predicted target
   * - ``gz_uopc_steer``
     - F2 handshake, packets of a block, steering, rewinds, held crossing
       blocks and block order
   * - ``gz_uopc_corr``
     - correction register and ``corr_o``
   * - ``gz_uopc_queue``
     - eight-entry packet queue to the merge stage and micro-op rebuild at
       its output
   * - ``gz_uopc_build``
     - line assembly from decoded micro-ops and the build buffer
   * - ``gz_merge``
     - block order, decode lane pick, block cut, packing and the output
       register
   * - ``gz_uopc_pkg``
     - compact micro-op, tag, line and packet types and their conversions

2 Organization
==============

The arrays are listed in the following table. A bank holds the lines of one
region, selected by VA bit 5, and the set is VA bits 10 to 6.

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Array
     - Organization
     - Implementation
   * - Line data
     - 2 banks x 8 ways x 32 sets x 768 bits
     - three 64x256 macros a way and bank (48 macros)
   * - Tags
     - 2 banks x 8 ways x 32 sets x 82 bits
     - ``gz_ram_1r1w`` a way and bank, built from flops
   * - Valid, signature, line identity, I-cache way, crossing flag, next
       way
     - 2 banks x 8 ways x 32 sets
     - flops
   * - Build buffer
     - 16 lines
     - flops
   * - Packet queue
     - 8 packets of 16 compact micro-ops, with the 64-byte line, the
       predicted target and the lane flags once a packet (1,706 bits)
     - ``gz_ram_1r1w`` (27 register-file macros 64x64), FTQ index and last
       flag in flops

A micro-op is stored in 96 bits. The PC, the position and the prediction
fields follow from the block, the register 3 index and the rounding mode from
the encoding, and the length from the encoding and a bit for the second
instruction of a fused pair. The immediate is kept in 21 bits, rebuilt from
the upper immediate of the encoding for ``lui`` and ``auipc``, or from the
encoding plus a 12-bit part for a fused ``lui``/``addi`` or ``auipc``/``jalr``
pair. A micro-op that does not fit this form and an exception micro-op are
never built, and neither is the rest of their block. Micro-ops keep this form
through the join and the packet queue and are rebuilt at the queue output.

3 Ports
=======

The ports of ``gz_uopc`` are listed in the following table. Clock, reset and
the global ``flush_i``, ``kill_i`` and ``ftq_head_i`` are as in every unit.

.. list-table::
   :header-rows: 1
   :widths: 26 8 22 44

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``restart_i``
     - in
     - ``gz_restart_t``
     - position of a back-end redirect, for the build buffer
   * - ``inval_i``, ``policy_i``, ``flush_req_i``
     - in
     - structs
     - ``fence.i``, ``sfence.vma``, domain, ``flush_uopc_on_switch`` and
       the ``gzflush`` request
   * - ``fetch_req_i``, ``fetch_req_ready_i``
     - in
     - ``gz_fetch_req_t``, logic
     - the block and the joint handshake of fetch and the cache
   * - ``ready_o``
     - out
     - logic
     - the cache can take a block in this cycle
   * - ``fetch_info_i``
     - in
     - ``gz_fetch_info_t``
     - translation and tag result of each block from gz_ifetch at its F2
   * - ``icache_inval_*_i``
     - in
     - logic
     - I-cache line dropped (set, way) or all lines
   * - ``check_line_o``, ``check_next_line_o``
     - out
     - ``gz_pline_t``
     - physical line of the build-buffer head and the line after it, for
       the tag check at the write
   * - ``check_hit_i``, ``check_way_i``, ``check_next_hit_i``,
       ``check_next_way_i``
     - in
     - logic
     - I-cache tag hit and way of the two lines, from the tag flops in the
       same cycle
   * - ``snoop_valid_i``
     - in
     - logic
     - an L2 snoop was accepted in this cycle
   * - ``build_i``
     - in
     - ``gz_dec_out_t``
     - decoded micro-ops taken by the merge stage in this cycle
   * - ``order_o``, ``order_ready_i``
     - out, in
     - ``gz_uopc_order_t``
     - each block in program order with the path that delivers it
   * - ``pkt_o``, ``pkt_ready_i``
     - out, in
     - ``gz_uopc_pkt_t``
     - up to sixteen micro-ops of one block delivered from the cache, with
       ``last`` set on the packet that ends the block
   * - ``rewind_o``
     - out
     - ``gz_rewind_t``
     - return fetch to a block in the other mode
   * - ``corr_o``
     - out
     - ``gz_dec_corr_t``
     - decode correction of a block delivered from the cache

The ports of ``gz_merge`` are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 8 22 44

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cut_i``
     - in
     - ``gz_cut_t``
     - cut of a block after the position ``last``
   * - ``order_i``, ``order_ready_o``
     - in, out
     - ``gz_uopc_order_t``
     - block order, 24 entries
   * - ``dec_bundle_i``, ``dec_bundle_ready_o``
     - in, out
     - ``gz_dec_out_t``
     - decoded micro-ops with the block ends
   * - ``pkt_i``, ``pkt_ready_o``
     - in, out
     - ``gz_uopc_pkt_t``
     - micro-ops of a cache block
   * - ``build_o``
     - out
     - ``gz_dec_out_t``
     - the decoded lanes taken in this cycle
   * - ``bundle_o``, ``bundle_ready_i``
     - out, in
     - ``gz_bundle_t``
     - up to eight micro-ops for gz_taint

The names ``uopc_write_valid``, ``uopc_write_bank``, ``uopc_write_set``,
``uopc_write_way``, ``uopc_write_addr`` and ``uopc_hit_block`` inside
``gz_uopc`` are probes for the testbench.

4 Lookup
========

A block is taken when fetch and the cache are both ready. In F0 the tags and
data of both banks are read at the set of the block start, and the set is
registered one-hot for the read of the valid bits in F1.

Line A must start at the block start in its bank with line number 0, and
line B must start where A ends, in the same bank with line number 1 when A is
full and did not end its block, and otherwise in the next bank with line
number 0. Lines C and D follow by the same rule. In F1 every column (bank and
way) is checked on its own: its tag against the block, the columns it can
follow, and its micro-ops against the block end and the prediction. B is
then one step from A through the follow relation, and C and D are two steps
from A and from B through its square, so no compare waits for the tag of the
line before. Both
possible starts of A (the block start and one halfword in, for a carry into
a line base) are followed, and the carry guess picks one at the end. The
guess reads the block in F2, or when F2 is empty the end of the last block
that completed F2.

F1 also settles everything that depends on the lines alone and registers it
for F2 as flags: whether a line covers the block, the cut, the block slot,
the first micro-op to correct, the predicted lanes, whether a second packet
is needed and the one-hot pick of each of the 32 lanes of the joined block.
The delivered micro-ops of each line are a run from its first slot, so the
packet count is found by threshold sums of the slot flags and not by an
adder.
The block is covered when all of the following hold:

- line A keeps a micro-op. A block whose end offset lies in the second half
  of an instruction begun in the block before keeps none and misses, so
  decode corrects that instruction;
- A, B, C or D holds the instruction that covers the block end offset, or
  ends its own block with a direct jump before that offset, and no line
  before it ended its own block;
- no fused pair has its second instruction behind the block end offset.

A line that ends its own block before the predicted block end (built while a
branch in it was predicted taken) therefore makes the lookup a miss. The
block is then decoded and built again, and its whole line replaces the short
one, because both have the same signature.

In F2 the block is a hit when it is covered and when:

- the fetch result reports a translation with execute permission, an I-cache
  hit in the way recorded in each line used, and for a line whose last
  instruction crosses into the next 64-byte line, a hit in the recorded way of
  that line;
- a block at a line base that is entered sequentially follows a cache hit,
  and its first instruction is where that block ended (one halfword in when
  its last instruction crossed the line end). A block entered by a taken
  branch or a redirect must start at the line base.

The I-cache ways that the lines allow are registered in F1 as masks, which
F2 indexes with the fetch result. A result that arrives in the cycle is
checked beside the stored one, and the arrival picks between the two. For a
line that crosses a 4 KiB page, the fetch result names the way of the first
line of the next page under that page's own translation, so the block is
checked in its own lookup and no hold waits for the block behind it.

F1 also marks the lines, from A on, that were found with every line before
them and that neither end their block nor cover the block end offset. When
the physical check of such a block passes but the lookup misses, these lines
are known to be built again unchanged, and the build skips them (section 6).

The lines are joined by the registered picks in the stored form, and the
micro-ops that start after the block end offset are cut. At most one
delivered lane of a packet is predicted taken, so its micro-op is picked
first and a single add gives its target, which the packet holds once. A line
that ended its own block is not joined to the next one, because decode does
not fuse a pair across a block end. A block of up to sixteen micro-ops leaves
F2 in one packet. A longer one stays in F2 for a second cycle, whose packet
holds lanes 16 to 31. The merge stage drains eight micro-ops a cycle
meanwhile. A hit is registered as a packet in the packet queue, from which
gz_merge takes it in M. On a hit with the FTQ index and lines ready in F1 and
F2, the first micro-op of a block taken in c1 leaves the merge register at
the end of c4.

The packet queue holds the packet bodies in a register file. A pushed packet
waits one cycle in a write register and is written from there, so that every
macro pin is driven from flops. The array is read in every cycle at the slot
that will be the head in the next cycle. The head is taken from the write
register when the packet pushed in the cycle before is the head, and from a
copy registered beside the array when the array is read at the slot that it
writes in the same cycle, whose read returns the old contents. The FTQ index
and the last flag of each packet stay in flops, for the kill compares and for
the ready of the merge stage. The micro-ops of the head packet are rebuilt at
the queue output, and a hit reaches the merge register in the same cycle as
with a queue of flops.

A lookup that misses while a write held one of its columns (section 6) is
read again with every column instead of completing F2. The block goes back to
F1, and the block in F1, whose read the replay overwrites, waits one cycle in
a replay register and is read again in the next cycle. Neither cycle takes a
new block or writes a line, so the second lookup of both blocks is complete.
Such a lookup is neither sent to decode nor built.

5 Steering
==========

Fetch runs in one of two modes, which gz_nextpc keeps until a rewind changes
it. In micro-op cache mode gz_ifetch only translates each block and checks
its tags. The rules are these:

- A block in micro-op cache mode that misses is rewound with
  ``uopc_mode`` = 0, and fetch returns to it on the decode path.
- A block on the decode path that hits in one packet is delivered from the
  cache as well, and gz_merge drops its decoded copy. The aligner still
  raises any correction from that copy. Because gz_nextpc fetches on the
  decode path after every redirect, a hit right after a redirect keeps the
  latency of the cache path. A block of two packets is left to decode.
- The last micro-op of such a block goes in a packet of its own. The block
  may commit while its decoded copy is still on the decode path. The copy
  carries the lap its block was given at allocation, reads as older than the
  head once the head has passed it, and gz_merge drops it. The block order
  records the same lap, from the fetch request, for the copies that gz_merge
  discards before the head passes them. The record of an index is cleared
  by the block end of a dropped copy only at that lap, because the copy of
  the lap before can still be on the decode path.
- A block on the decode path that hits also rewinds the block behind it,
  which is in F1, with ``uopc_mode`` = 1, unless its last instruction
  crosses into the next line (a block predicted taken at a crossing branch
  that fetch also marks as crossing excepted, since fetch then sends the
  crossing half to the aligner with the block itself), it is corrected
  (section 8), or the fetch result of the block in F1 has arrived, so that
  the aligner may already hold it.
- A block that falls through from an instruction crossing into the next
  line is held back in the packet queue with every block behind it, until a
  block that does not fall through from a crossing instruction hits and two
  more cycles pass without a kill of that block. The first block behind that
  one that falls through from a crossing instruction then starts a hold of
  its own, since the blocks released before it end at an instruction
  boundary. When a block misses, or the
  held packets fill the queue, the rewind goes to the first held block
  instead, because the aligner cannot join the second half of an
  instruction it never saw. A block predicted taken at its crossing
  instruction is not held, since the block behind it starts at the target.
  The end of the block before the held one is kept across the kill that
  follows the rewind, so the refetched block is checked against it.
- After a rewind or a correction, blocks are dropped in F2 until the kill
  that gz_nextpc sends for them, or a flush.

Once the lines of a loop are all written, every block of its next pass hits.
The pass that finds the first hit delivers it from the cache and returns to
the cache path at the block behind it, so the loop runs from the cache from
its next pass on. A loop with a run of blocks that each fall through from a
crossing instruction is the exception when the held packets of the run fill
the queue, because fetch then returns to the held block on the decode path in
every pass. A return to the cache path costs the refetch of the block
behind the hit (the rewind, the kill and three cycles until the block is in
F2 again).
The two paths cannot trade a block back and forth: a switch to decode
happens only at a block that misses, which decode then delivers and builds,
and a switch back only at a block that hits, which the cache delivers, so
every switch delivers the block that caused it.

Every block that completes F2 enters the block order of gz_merge, also one
that is rewound, whose entry the kill then removes. F2 waits for room in the
block order and the packet queue, and for the fetch result of the block,
whatever the lookup found, which keeps the compares off the handshake. The
merge stage takes a packet from the queue when the head of the order comes
from the cache, and decoded lanes otherwise. The block leaves the order with
its last packet. Decoded lanes are taken up to and including a block end as
long as the next block also comes from decode. Each decoded lane is decided
from the number of block ends ahead of it in the bundle, so no lane waits for
the decision of the lane before. A kill removes the killed blocks from the
order, the pending micro-ops and the decode bundle that is waiting, and from
the output register at the edge, so blocks are never lost, duplicated or
reordered.

A kill does not stop the intake. In the kill cycle the merge stage takes and
drops lanes as in any other cycle, so the lanes of older blocks are delivered
without delay, and its readies do not depend on the kill. Each input lane is
compared with the kill beside the lane pick, and the result travels with the
lane into the join. The micro-ops that survive are a prefix of the join, so
the output lanes and the pending count follow from these flags at the edge.
The block order is cut at its oldest killed entry behind the blocks that
ended in the cycle.

The output bundle is driven from the output register alone. In the cycle of
a kill it can therefore still hold lanes that the kill covers, and gz_taint
drops those lanes when it takes the bundle. The receiver of ``bundle_o``
must apply ``kill_i`` of the same cycle to it, as it applies ``flush_i``.
From the next cycle on no micro-op of a killed block leaves the merge stage.

An exception micro-op stops the intake from the cycle after it enters the
output register until the flush, or until a kill removes the oldest
exception held.

When P2 finds a return on an empty stack in a block that fetch has already
taken, gz_nextpc publishes a cut (``cut_i``) with the position of the
return, together with a kill of the younger blocks. From the cycle of the cut
until the next kill or flush, the merge stage drops every micro-op that it
takes after that position: those of the cut block at a larger offset and
those of younger blocks. The kill that comes with the cut does not end it. A
cut arrives no later than the cycle in which the first packet of its block
is taken, so it is compared with the input lanes beside the kill, and the
pending lanes and the output register never hold a micro-op that it covers.
The dropped lanes are taken as usual, so the block order stays exact. A
decoded lane reaches M three stages after F2 of its block, so decoded lanes
are compared with the registered cut only. The decoded lanes past a cut are
taken and dropped and do not reach ``build_o`` (``a_build_before_cut``).

6 Build
=======

The decoded micro-ops that the merge stage takes are registered with their
compact form, the check that they fit it and a one-hot FTQ index, and are
assembled into lines in the next cycle. A line is closed at the region end,
at the eighth micro-op or at the block end. A decode group closes at most
two lines, and both enter the build buffer in the cycle they are closed. A
third line of one cycle is refused. A line whose micro-ops do not follow each
other is never written. A closed line takes its buffer entry in the cycle it
is closed, and its data is written into the entry one cycle later from a
stage register, which the checks of the buffer read in the meantime.

A full buffer refuses new lines and keeps the older ones, which are nearest
to commit. The lines of a loop that does not fit are built over its next
passes. The buffer holds the lines closed during one commit delay of 15
cycles at the legacy rate of four micro-ops a cycle, about one line a cycle,
and has 16 entries.

A block is built when its lookup missed with every way read and its fetch
reported a translation. Its line may have come from an I-cache hit, from the
deferred fill buffer or from a refill, and the same holds for the next
64-byte line into which its last instruction crosses. A line that fetch
found in the I-cache records the way that fetch reported. A line that fetch
read from elsewhere records the physical page numbers of its line and of
the next line, and takes both ways from a check of the I-cache tags when it
is written (below). A block whose I-cache line was dropped after fetch
reported a hit is not built, as the line may be refilled with other code,
and neither is a block taken in the cycle of a snoop or a drop of every
I-cache line, or before it. An instruction that crosses
into the next page is built only when fetch reported a hit on that line,
because only then is the next page's number known. The lines that the lookup
found unchanged (section 4) are assembled as any other, so that the lines
behind them follow on, but take no buffer entry. A loop larger than the
buffer therefore fills it only with lines still missing, and is built over
its next passes. The lanes that the merge stage takes in a kill cycle are
those the kill leaves, which are older than every killed block, and they and
the rest of their block are built like any others.

A buffer line is written into the cache after the FTQ head passes its block.
A head line that needs the tag check sends the physical addresses of its
line and of the next one to the I-cache tags, registers the hits and ways,
and uses them in the next cycle, when it is still the head. Once the head
has found its lines, or needs no check, the entry behind it is checked
instead, and its result passes to it when it becomes the head, so lines
that need the check are written one a cycle. A result read in a cycle with
an I-cache invalidation is not used. The line is
written when the tags hold its line, and the next line too when its last
instruction crosses into it, and it takes both ways from the check. A
committed head that does not find them within 16 cycles is discarded, so no
line waits for an install that has already happened or will never come, and
a drop or a snoop of the line in the fill buffer strands nothing. An
assertion checks that a committed head leaves the buffer within 22 cycles
that carry no redirect.

The committed line at the buffer head gets its way in W0 from the valid bits
and signatures, and is written in W1 from flops, so the write enables come
from flops and ``flush_i`` alone. The write takes its column (one way of one
bank, three macros) ahead of the lookup read, and a lookup of the same cycle
reads every other column. A block held in F1 counts every column written
while it waits as unread. The write waits only in a cycle whose read needs
every column: the first lookup after a redirect (the flush cycle) and the two
replay reads of section 4. A line of the set that W1 holds waits one cycle,
so that two writes never choose the same free way. A line whose tag is
already valid in its set is taken from the buffer without a write. Because
replays come at most in two consecutive cycles after a write, the oldest
committed line is taken for writing within four cycles that carry no
redirect, which an assertion of ``gz_uopc`` checks.

A flush removes the lines of younger blocks. A line of the cut block keeps
its micro-ops up to the restart position (and the one at it, when it
survives) and then ends its block there. A line with no such micro-op is
removed, and with it the claim of a crossing instruction on the next line.
The open line is cut in the same way and closed. The line of a block that
ends at a mispredicted loop branch is therefore written in the pass that
mispredicts it, and a later lookup predicted past that branch finds it short
and rebuilds it whole. A second flush in the cycle after the first, which
the back end may send for an older position, keeps the open line again, and
the line is then cut at the second position only. Kills and restarts reach
the buffer one cycle late from flops, which is safe because a squashed block
cannot commit in that cycle. A kill removes the lines of the killed blocks.
The kill of the open line is applied after the lanes of its cycle, which
keeps the FTQ compare off the line assembly. This is exact because the lanes of a kill cycle belong to
older blocks than the kill. The kill is compared only with an open line and
a chain that are valid, because the index that an empty one keeps is stale
and may count as younger than the kill.

The written way is a valid way with the same signature (tag bits 13 to 11 and
the first halfword), a free way, or the rotating victim of the set, in this
order, so that one tag never holds two ways. A line counts as already valid
when a valid way of its set agrees in the whole tag: the signature, the
address bits above it, the I-cache ways, the crossing flag, the line number,
count, end, privilege and domain.

7 Invalidation
==============

``fence.i``, ``sfence.vma``, ``gzflush`` bit 0 and a domain switch with
``flush_uopc_on_switch`` clear every valid bit and the build buffer. When the
I-cache drops a line, the cache lines and buffer lines built from it, and
those whose last instruction crosses into it, are invalidated in the same
cycle. Blocks whose fetch result names that line are not built after the
drop. A
buffer line that takes its ways from the tag check is not compared with an
invalidation of a way it has not taken yet, since the check finds the line
gone. An accepted snoop removes every buffer line and open line that waits
for the check, and marks every block in the block table as not to be built,
because the fill buffer may have held the snooped line. A drop of every
I-cache line marks them in the same way. The mark is also set for the block
taken in the cycle of the snoop or drop, since fetch may still read the old
line for it (Gazipur-IFU Interface Specification, section 9.2).

8 Corrections
=============

The cache path checks a block like the aligner. A micro-op that covers the
predicted-taken end offset must start there, be a branch of the predicted
kind, and for a direct jump reach the predicted target. A direct jump before
the end is an unpredicted jump. In both cases the block is delivered up to
that micro-op and ``corr_o`` is raised two cycles after F2 with the target of
a direct jump, or the address after the micro-op otherwise.

A block with ``taken`` clear and a predicted branch (``cfi`` other than
``CfiNone``) stops at that branch and falls through by its predicted length.
The micro-op that covers the end offset must start there with the predicted
kind and length, and is corrected otherwise. Such a correction, and any
other correction in a block with ``taken`` clear except of a direct jump or
a return on an empty stack, has ``CfiNone``, ``RasNone`` and the address
after the micro-op as ``next_pc``, so the entry is recorded as falling
through with no branch. A block with ``taken`` clear and ``CfiNone`` runs
to its line end and its end is not checked.

A block with ``ras_empty`` set starts on an empty return stack, and every
return in it that is not its matching predicted-taken slot meets that empty
stack. The first such return is checked like an unpredicted jump: the block
is delivered up to the return, which gets ``pred_taken`` and its own PC as
the packet target, and ``corr_o`` gives the return's own PC as ``next_pc``
and ``RasNone`` as ``ras_op``, as the aligner's correction does. A return at
the slot whose length differs from the predicted length is not the matching
slot. A line built while the stack held links can hold such a return before
its end, and a block on the decode path that needs this correction is left
to decode like any other corrected block.

The checks run in F1 on every column. The target of the last kept micro-op
of a column is compared with the predicted target without a carry chain,
bit by bit against the carry that the predicted target needs. F2 keeps the
corrected micro-op, its block start and the upper address parts one above
and one below the block (from the adds of the lane targets) in registers of
their own. ``corr_o`` is built from these in the next cycle with two 21-bit
adds, for the target and for the address after the micro-op, each followed
by a choice of the upper part.

A kill in the cycle between F2 and ``corr_o`` that covers the corrected
block drops the correction. Such a kill comes from an older correction
that gz_nextpc took in the F2 cycle, for example one of the aligner, and the
corrected block is then no longer in the fetched range of the FTQ.

9 Verification
==============

The testbench in ``dv/uopc`` runs gz_uopc and gz_merge with models of the
FTQ, fetch, decode and the back end over a random page of code with loops. It
checks every delivered micro-op against the program in block order, every
cache write against the program, the block commit, the restart cut, the
deferred fill buffer and the I-cache invalidations, and every valid bit
against its own model of the cache contents. Except in the hot loop, the
page ends with a branch at its last halfword, and a restart behind that
branch goes to its target, so no path leaves the page. The FTQ model does not
free its head while the oldest copy on the decode path has been passed and
lags the head by 16 entries or more, as gz_ftq does, because the lap of a
copy is exact only within one lap (Gazipur-IFU Microarchitecture, section
4.1). Its head also stays at a block that ends with an instruction crossing
into the next line until a micro-op of the next block has been delivered,
because the commit pointer names the entry of the youngest committed
micro-op until the back end receives a younger one (Gazipur-IFU Interface
Specification, section 5.4). The last block of the drain at the end of a
run is let go. A correction that names a block the head has already passed
fails the test. Its I-cache model sends a line fetched for the first time
through the fill buffer in ``fill_pct`` per cent of cases, and a line dropped by an
invalidation or remapped in half of them. It installs such a line 5 to 60 cycles later or, one time in ten,
never, and answers the tag check of the build-buffer head from that model. A remap gives the line a new physical page. A line from the fill
buffer must be written only while its line is installed and with its way,
and a test with fill-buffer blocks fails unless some such line is written
and some is discarded after the check wait. Its back end drops the lanes of
``bundle_o`` that the kill of the same cycle covers, as gz_taint does, and
every test fails when a micro-op of a block that an earlier kill removed
leaves the merge stage, when a block commits while its model decoder still
holds one of its micro-ops, or when a lookup that missed beside a write
completes F2. A test that drives random kills (``kill_permille`` above zero)
fails when the merge stage takes no micro-op in any kill cycle.

With ``ghost_pct`` a block behind an instruction that crosses into its line
may be predicted to end at offset 0, inside that instruction (a ghost
block), and the BTB model keeps that end on every pass. The crossing
instruction starts in the line before. With ``cross_lines`` every line but
the last ends with an instruction that crosses into the next. With
``stop_pct`` a block may stop at a branch predicted not taken with the right
length, with the other length or at an instruction that is no branch, and
the next block starts where that prediction falls through. A ghost block must never hit or
commit, nothing may be delivered past it before its correction, and a stale
block that the cache delivered must have been corrected before it commits.

With ``hazard=snoop`` the testbench asserts ``snoop_valid_i`` in the cycle
that a decode block is taken, at most once in ``hazard_gap`` cycles, and
``hazard=drop`` drops every I-cache line in that cycle instead.
``snoop_permille`` and ``drop_permille`` send them at random, naming the line
of the block taken in the same cycle in half of the cases and any line of
the page otherwise. The code of the named line then changes at the same
address, as a snooped line may be refilled with new data. The I-cache model
reports the way of a snooped line one cycle later and installs the new code
through the fill buffer 5 to 20 cycles after the change. A block not yet
taken gets the new code, and a block taken in the cycle of the change or
before keeps the old code. A test fails when a line of a block taken in the
cycle of a snoop or drop of its line enters the build buffer, when a line is
written from code older than the last change of its line, and when a
delivered micro-op differs from the code of its block, as it does when a
lookup hits an old line. The cover points ``uopc_snoop_same_cycle`` and
``uopc_drop_same_cycle`` count a snoop or drop in the cycle that a decode
block of the named line is taken, and a test fails when a cover point named
in ``+require`` is not hit.

The tests are listed in the following table with their results from
``make test-NAME``.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Stimulus
     - Result
   * - ``uopc_basic``
     - loops with back-end and fetch backpressure
     - pass
   * - ``uopc_backpressure``
     - heavy backpressure and late fetch results
     - pass
   * - ``uopc_hot_loop``
     - a 40-instruction loop, no backpressure
     - pass, 8.00 micro-ops a cycle
   * - ``uopc_write_rate``
     - lines built at the decode rate with a commit delay of 20 cycles and
       I-cache invalidations, a block offered in every cycle; every line
       pushed is written, found valid or squashed, a line is refused only
       by a full buffer, and the oldest committed line waits at most four
       cycles without a redirect
     - pass
   * - ``uopc_write_rate_6``
     - seed 6 of ``uopc_write_rate``, at which a line waiting in the write
       stage is dropped with its I-cache line and counts as squashed
     - pass
   * - ``uopc_dual_commit``
     - frequent redirects and a back end that commits one cycle after the
       last micro-op, so that blocks hit on the decode path and commit while
       their decoded copy is still on its way; at least one such commit
     - pass
   * - ``uopc_flush_kill``
     - back-end redirects and front-end kills in traffic
     - pass
   * - ``uopc_truncate``
     - frequent redirects that cut blocks
     - pass
   * - ``uopc_truncate_4``, ``uopc_dr3_remap_4``, ``uopc_dr3_remap_12``,
       ``uopc_dr3_remap_18``
     - seeds of ``uopc_truncate`` and ``uopc_dr3_remap`` at which a second
       flush comes in the cycle after the first while the open line waits
       for its cut
     - pass
   * - ``uopc_dr7_stale_slot``
     - predicted-taken ends at non-branches
     - pass
   * - ``uopc_store_identity``
     - ``gz_uopc_store`` alone, lines whose upper addresses differ only in
       bits that an 8-bit fold maps alike, against a model of whole tags
     - pass
   * - ``uopc_page_cross``
     - the last instruction of the page is 32 bits long and crosses into the
       next, and the path reaches it often; it must come from the cache
     - pass
   * - ``uopc_page_cross_14``
     - seed 14 of ``uopc_page_cross``, a loop of one block that hits on the
       decode path, whose decoded copies fall behind until the FTQ model
       holds its head
     - pass
   * - ``uopc_lookup_jump_target``
     - ``gz_uopc_lookup`` alone, a jal at the predicted end with its own
       target or a wrong one, against a 64-bit add
     - pass
   * - ``uopc_inclusion``
     - I-cache invalidations, remapped lines, fill-buffer blocks
     - pass
   * - ``uopc_dr3_remap``
     - code changed under a virtual address into another I-cache way
     - pass
   * - ``uopc_clear``
     - ``gzflush`` and ``fence.i``
     - pass
   * - ``uopc_reset``
     - reset in traffic and a block in the first cycle after it
     - pass
   * - ``uopc_random_s1``, ``uopc_random_s2``
     - all of the above at lower rates
     - pass
   * - ``uopc_merge_cut``
     - ``gz_merge`` alone: blocks from both paths, cuts of cache blocks
       from the block order push to the cycle their first packet is taken,
       and of decoded blocks before their first lane arrives, each with the
       kill of the younger blocks and a flush once drained
     - pass
   * - ``uopc_stale_end_ghost``
     - ghost blocks at 60 per cent of the lines entered behind a crossing
       instruction (``ghost_pct=60``), in a program whose lines all end
       with a crossing instruction (``cross_lines``), looping in cache mode
       and corrected on the decode path
     - pass
   * - ``uopc_stale_end_ghost_18``
     - seed 18 of ``uopc_stale_end_ghost``, a ghost block behind a block that
       hit on the decode path and ends with a crossing instruction
     - pass
   * - ``uopc_stale_end_stop``
     - blocks stopped at a branch predicted not taken (``stop_pct=10``),
       with the right or the other length or at a non-branch
     - pass
   * - ``uopc_stale_end_random``
     - the random test with ghost blocks, stops, backpressure, flushes,
       kills and invalidations
     - pass
   * - ``uopc_stale_end_random_cross_4``, ``uopc_stale_end_random_cross_15``,
       ``uopc_stale_end_random_cross_19``
     - ``uopc_stale_end_random`` with ``cross_lines``, at seeds that reach a
       ghost block behind a block whose micro-ops are all delivered
     - pass
   * - ``uopc_snoop_accept``
     - a snoop in the cycle that a decode block is taken, at most once in 40
       cycles, after which the code of that block's line changes
     - pass
   * - ``uopc_drop_accept``
     - ``uopc_snoop_accept`` with a drop of every I-cache line in place of
       the snoop
     - pass
   * - ``uopc_snoop_random_23``, ``uopc_snoop_random_25``,
       ``uopc_snoop_random_26``
     - the traffic of ``uopc_random_s1`` without remaps, clears and
       first fetches through the fill buffer, with 10 snoops and 3 drops in
       a thousand cycles; each reaches both cover points
     - pass

The testbench was checked against deliberate bugs on scratch copies of the
design: a build buffer without the restart cut, an open line kept whole at a
flush, a hit check without the recorded way, a merge stage whose output
register keeps killed lanes, and a cache path without the predicted-slot
check. Each made a test of
the table fail (``uopc_truncate``, ``uopc_dr3_remap``, ``uopc_flush_kill``,
``uopc_dr7_stale_slot``). A buffer that refuses a line with one entry free,
and a block in F1 that keeps columns written while it waits, made
``uopc_write_rate`` fail.

Seeds 24 and 31 of the random variant fall
short of the stimulus minimum for corrections raised by the cache, so the
variant is registered at seeds 23, 25 and 26.

The bench of ``uopc_merge_cut`` checks every delivered micro-op against a
model that removes the cut tail and the younger blocks, and fails unless cuts
of both paths, cuts that drop micro-ops and cuts in the cycle the first
packet is taken were reached. Three deliberate bugs on scratch copies of
``gz_merge`` each made it fail: a merge stage that ignores the cut, one whose
cut is cleared by the kill that comes with it, and one that applies the cut
only from the cycle after it arrives. The assertion ``a_cut_kept`` of
``gz_merge`` fails when a micro-op past the cut enters the pending lanes or
the output register, including one that was taken before the cut arrived.

The random traffic with ``cross_lines`` misses the stimulus minimum of
corrected stops at seeds 2, 3, 8, 10, 16, 17 and 20, and of ghost blocks at
seed 6, so the combination is registered only at the seeds in the table.
The faults that the merge-stage assertion of the block order has shown, and
their fixes, are listed in the Design Review (CR-11, CR-25 and SW-4).

The top-level testbench binds a cycle-account probe
(``dv/top/tb_gz_account_probe.sv``) into gz_uopc. For every hot-loop kernel it
prints one ``ACCOUNT`` line with the bound, the figure and the steady cycles by
cause: cycles that deliver eight micro-ops, cycles short for want of a block,
path switches, cache misses by reason (not built, refused by the build buffer,
short line, page crossing, write conflict, inclusion drop, sequence rule,
I-cache way), mispredicts and corrections, merge-stage holds, prediction
overrides, holds after the merge stage and a back end that is not ready. A
short cycle takes the cause of the merge-stage output that it follows. A test
whose account leaves a cycle without a cause fails.

The hot-loop figure is that of the testbench, whose back end is always ready
and whose FTQ model predicts every loop branch. The figure of the whole unit
is measured by the top-level tests (section 11).

10 Implementation
=================

The synthesis and layout figures of gz_uopc and gz_merge are given in the
Gazipur-IFU Implementation, sections 5.7 and 6.4. gz_uopc misses the clock
in synthesis on the occupancy count of the build buffer, from
``u_build.head_q`` to ``u_build.count_q`` (36 cells). gz_merge misses it
from the decoded lanes (``dec_bundle_i``) to the build port (``build_o``),
a path from an input to an output that the port budgets allow 500 ps.

The merge stage keeps its paths from the decoded lanes short as follows:

- the ready is worked out for every pattern of dropped lanes and selected by
  the drop flags;
- the copy test of each lane, from ``ftq_head_i`` to
  ``dec_bundle_ready_o``, looks up a table of the indices below the head.
  Other forms of the test, among them a direct compare of each lane with the
  head, a head compare split at bit 2, a one-hot lookup and the ready as a
  sum of products, miss by 63.6 to 573.9 ps in synthesis, mostly behind the
  unbuffered fan-out of ``ftq_head_lap_i``, ``flush_i`` or a lane index;
- the kill compare of the build lanes is made in gz_uopc_build from a
  register, which keeps the path from ``kill_i`` to ``build_o`` off the
  port, where it misses by 206 ps in one run;
- decoded lanes are compared with the registered cut, because a compare
  with ``cut_i`` in the same cycle lies on the path from ``dec_bundle_i``
  to ``dec_bundle_ready_o`` (-11.7 ps in synthesis and -40 ps in the layout
  estimate).

11 Limits
=========

The following are known limits:

- The merge stage takes one packet a cycle. A pass of a loop whose blocks
  leave packets of fewer than eight micro-ops (a short first or last block,
  the rest of a block of more than sixteen) delivers fewer than eight a
  cycle in those cycles.
- A run of blocks that each fall through from a crossing instruction stays
  held until a block that does not cross hits. When the held packets fill
  the queue first, fetch returns to the first held block on the decode
  path, from which it cannot switch back before the run ends.
- A block at a line base entered sequentially hits only after a cache hit.
- A decode group closes at most two lines into the build buffer, and a third
  is refused.
- A fused ``auipc``/``jalr`` pair that the BTB predicts at its first
  instruction is split by decode, and the cache builds and delivers it as
  decode does. Training places a pair at its ``jalr`` (Design Review,
  CR-12), so only a stale BTB entry splits a pair this way.
- Direct jumps that the block did not predict are checked but are not in the
  testbench program. The hit of a block predicted past a line that ended at
  a direct jump is therefore exercised only by the top-level tests.
- The merge stage does not drop a bundle that gz_taint has already taken when
  a kill names it. The kills of this design reach a block before it leaves
  decode, which the steering rules above keep.
