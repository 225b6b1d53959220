===========================================
gz_uopc, gz_merge: Micro-op Cache and Merge
===========================================

1 Design
========

The micro-op cache keeps decoded micro-ops of hot code, so that a block that
hits is delivered without the aligner and the decoders. gz_uopc looks up every
block that fetch takes from the FTQ, in stages F0 to F2 beside gz_ifetch, and
hands the micro-ops of a hit to the merge stage. gz_merge (stage M) takes
blocks from the cache and from legacy decode in program order and packs them
eight micro-ops a cycle into the bundle for gz_taint.

A line holds up to eight micro-ops of one 32-byte region of one block, and it
ends at the region end, at the eighth micro-op or at the end of its block. Its
tag holds the address of its first instruction, the line number, the
privilege and the domain. A region holds at most sixteen instructions, so it
needs at most two lines, numbered 0 and 1. Line 1 follows a full line 0 of
the same region and block.

The unit is made of the modules in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``gz_uopc``
     - F0 handshake and cache write stage, F1 and F2 registers, block
       table, physical hit check
   * - ``gz_uopc_store``
     - tag and data arrays, valid bits, write way, inclusion and the valid
       bits of the block in F1
   * - ``gz_uopc_lookup``
     - F1 line pick, cut, cover and branch checks
   * - ``gz_uopc_join``
     - F2 join of the lines into packet lanes and micro-op rebuild
   * - ``gz_uopc_steer``
     - F2 handshake, steering, rewinds, held crossing block and block order
   * - ``gz_uopc_corr``
     - correction register and ``corr_o``
   * - ``gz_uopc_queue``
     - two-entry packet queue to the merge stage
   * - ``gz_uopc_build``
     - line assembly from decoded micro-ops and the build buffer
   * - ``gz_merge``
     - block order, decode lane pick, packing and the output register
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
   * - Valid, signature, I-cache way, crossing flag, next way
     - 2 banks x 8 ways x 32 sets
     - flops
   * - Build buffer
     - 8 lines
     - flops

A micro-op is stored in 96 bits. The PC, the position and the prediction
fields follow from the block, the register 3 index and the rounding mode from
the encoding, and the length from the encoding and a bit for the second
instruction of a fused pair. The immediate is kept in 21 bits, rebuilt from
the upper immediate of the encoding for ``lui`` and ``auipc``, or from the
encoding plus a 12-bit part for a fused ``lui``/``addi`` pair. A micro-op that
does not fit this form, an exception micro-op and a fused ``auipc``/``jalr``
pair are never built, and neither is the rest of their block.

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
     - the micro-ops of one block delivered from the cache, up to sixteen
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
number 0. Line C follows B by the same rule. In F1 every column (bank and way)
is checked on its own: its tag against the block, the columns it can follow,
and its micro-ops against the block end and the prediction. B and C are then
one step from A, through the follow relation and its square, so no compare
waits for the tag of the line before. Both possible starts of A (the block
start and one halfword in, for a carry from the block in F2) are followed,
and the carry guess picks one at the end.

F1 also settles everything that depends on the lines alone and registers it
for F2 as flags: whether A, B or C covers the block, the cut, the block slot,
the first micro-op to correct, the predicted lanes and the one-hot pick of
every packet lane. The block is covered when all of the following hold:

- A, B or C holds the instruction that covers the block end offset, or ends
  its own block with a direct jump before that offset, no line before it
  ended its own block, and at most sixteen micro-ops are kept;
- no fused pair has its second instruction behind the block end offset.

In F2 the block is a hit when it is covered and when:

- the fetch result reports a translation with execute permission, an I-cache
  hit in the way recorded in each line used, and for a line whose last
  instruction crosses into the next 64-byte line, a hit in the recorded way of
  that line;
- a block at a line base that is entered sequentially follows a cache hit,
  and its first instruction is where that block ended (one halfword in when
  its last instruction crossed the line end).

The I-cache ways that the lines allow are registered in F1 as masks, which
F2 indexes with the fetch result. A result that arrives in the cycle is
checked beside the stored one, and the arrival picks between the two.

The lines are joined by the registered picks, the micro-ops are rebuilt, and
those that start after the block end offset are cut. A line that ended its
own block is not joined to the next one, because decode does not fuse a pair
across a block end. A hit is registered as a packet in a two-entry queue,
from which gz_merge takes it in M. On a hit with the FTQ index and lines
ready in F1 and F2, the first micro-op of a block taken in c1 leaves the
merge register at the end of c4.

5 Steering
==========

Fetch runs in one of two modes, which gz_nextpc keeps until a rewind changes
it. In micro-op cache mode gz_ifetch only translates each block and checks
its tags. The rules are these:

- A block in micro-op cache mode that misses is rewound with
  ``uopc_mode`` = 0, and fetch returns to it on the decode path.
- A block on the decode path that hits is delivered from the cache as well,
  and gz_merge drops its decoded copy. The aligner still raises any
  correction from that copy. Because gz_nextpc fetches on the decode path
  after every redirect, a hit right after a redirect keeps the latency of
  the cache path.
- Such a block also rewinds the block behind it, which is in F1 and not yet
  decoded, with ``uopc_mode`` = 1, unless its last instruction crosses into
  the next line, it is corrected (section 8), or fewer than eight blocks
  have completed F2 on the decode path since the last return to it. The eight blocks let the lines missing
  from a loop be built, so that the two paths do not trade one block back and
  forth.
- A block whose last instruction crosses into the next line is held back in
  the packet queue until the next block hits. When that block misses, or
  crosses as well, the rewind goes to the held block instead, because the
  aligner cannot join the second half of an instruction it never saw.
- After a rewind or a correction, blocks are dropped in F2 until the kill
  that gz_nextpc sends for them, or a flush.

Every block that completes F2 enters the block order of gz_merge, also one
that is rewound, whose entry the kill then removes. F2 waits for room in the
block order and the packet queue, and for the fetch result of the block,
whatever the lookup found, which keeps the compares off the handshake. The merge stage takes a block from the packet queue when the
head of the order comes from the cache, and decoded lanes otherwise. Decoded lanes
are taken up to and including a block end as long as the next block also
comes from decode. Each decoded lane is decided from the number of block
ends ahead of it in the bundle, so no lane waits for the decision of the
lane before. A kill removes the killed blocks from the order, the
pending micro-ops and the decode bundle that is waiting, and from the output
register at the edge, so blocks are never lost, duplicated or reordered.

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

An exception micro-op stops the intake from the cycle after it enters the
output register until the flush, or until a kill removes the oldest
exception held.

6 Build
=======

The decoded micro-ops that the merge stage takes are registered with their
compact form, the check that they fit it and a one-hot FTQ index, and are
assembled into lines in the next cycle. A line is closed at the region end,
at the eighth micro-op or at the block end, and at most one line a cycle
enters the build buffer. A second line closed in the same cycle is dropped. A
line whose micro-ops do not follow each other is never written. A closed line
takes its buffer entry in the cycle it is closed, and its data is written into
the entry one cycle later from a stage register, which the checks of the
buffer read in the meantime.

A block is built only when its lookup missed with every way read, its fetch
reported a translation and an I-cache hit, and its line did not come from
the deferred fill buffer. An instruction that crosses into the next 64-byte line is built
only when that line is in the same page and hit, and the line records its
way.

A buffer line is written into the cache after the FTQ head passes its block.
F0 is closed for a cycle, the way is chosen when F1 is empty, and the line is
written in the next cycle from flops, so the write enables come from flops
alone. A redirect opens F0 at once, even when F2 is stalled, and a kill of
the block in F1 frees F1 in the same cycle, and a block taken in the write cycle
ignores the column being written. A flush removes the lines of younger
blocks and the lines of the cut block that hold a micro-op after the restart
position (or at it, when it does not survive), and with them the claim of a
crossing instruction on the next line. The open line of the cut block keeps
its micro-ops up to the restart position and is closed there. Kills and
restarts reach the buffer one cycle late from flops, which is safe because a
squashed block cannot commit in that cycle. A kill removes the lines of the
killed blocks, and a full buffer drops its oldest line. The kill of the open
line is applied after the lanes of its cycle, which keeps the FTQ compare off
the line assembly. This is exact because the merge stage passes no decoded
lane in a kill cycle, which an assertion of ``gz_uopc_build`` checks. The
lanes it takes in a kill cycle are not built, nor are the later lanes of a
block that such a cycle leaves open, so that no line starts inside a block.

The written way is a valid way with the same signature (tag bits 13 to 11 and
the first halfword), a free way, or the rotating victim of the set, in this
order, so that one tag never holds two ways.

7 Invalidation
==============

``fence.i``, ``sfence.vma``, ``gzflush`` bit 0 and a domain switch with
``flush_uopc_on_switch`` clear every valid bit and the build buffer. When the
I-cache drops a line, the cache lines and buffer lines built from it, and
those whose last instruction crosses into it, are invalidated in the same
cycle. Blocks whose fetch result names that line are no longer built.

8 Corrections
=============

The cache path checks a block like the aligner. A micro-op that covers the
predicted-taken end offset must start there, be a branch of the predicted
kind, and for a direct jump reach the predicted target. A direct jump before
the end is an unpredicted jump. In both cases the block is delivered up to
that micro-op and ``corr_o`` is raised two cycles after F2 with the target of
a direct jump, or the address after the micro-op otherwise.

The checks run in F1 on every column. The target of the last kept micro-op
of a column is compared with the predicted target without a carry chain,
bit by bit against the carry that the predicted target needs. F2 keeps the
corrected micro-op, its block start and the upper address parts one above
and one below the block (from the adds of the lane targets) in registers of
their own. ``corr_o`` is built from these in the next cycle with two 21-bit
adds, for the target and for the address after the micro-op, each followed
by a choice of the upper part.

9 Verification
==============

The testbench in ``dv/uopc`` runs gz_uopc and gz_merge with models of the
FTQ, fetch, decode and the back end over a random page of code with loops. It
checks every delivered micro-op against the program in block order, every
cache write against the program, the block commit, the restart cut, the
deferred fill buffer and the I-cache invalidations, and every valid bit
against its own model of the cache contents. Its back end drops the lanes of
``bundle_o`` that the kill of the same cycle covers, as gz_taint does. A
test that drives random kills (``kill_permille`` above zero) fails when the
merge stage takes no micro-op in any kill cycle. The
tests are listed in the following table with their results from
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
   * - ``uopc_flush_kill``
     - back-end redirects and front-end kills in traffic
     - pass
   * - ``uopc_truncate``
     - frequent redirects that cut blocks
     - pass
   * - ``uopc_dr7_stale_slot``
     - predicted-taken ends at non-branches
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

The testbench was checked against deliberate bugs on scratch copies of the
design: a build buffer without the restart cut, an open line kept whole at a
flush, a hit check without the recorded way, a merge stage whose output
register keeps killed lanes, and a cache path without the predicted-slot
check. Each made a test of
the table fail (``uopc_truncate``, ``uopc_dr3_remap``, ``uopc_flush_kill``,
``uopc_dr7_stale_slot``).

The hot-loop figure is that of the testbench, whose back end is always ready
and whose FTQ model predicts every loop branch. The figure of the whole unit
is measured by the top-level tests.

10 Implementation
=================

The results of ``make synth-gz_uopc`` at the slow corner with a 2,500 ps
clock are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30

   * - Figure
     - Value
   * - Cells
     - 327,615
   * - Flip-flops
     - 72,050
   * - SRAM macros
     - 48 (64x256)
   * - Area
     - 120,101 um2, of which 72,836 um2 macros
   * - Worst setup slack
     - +157 ps
   * - Slack in the layout estimate
     - -10 ps

The clock is met. The worst paths run through the line assembly of the build
to its stage register, from port to port (``kill_i`` to ``ready_o`` and
``fetch_info_i`` to ``order_o``), and from the tag registers through the
column checks to the F2 registers, all with at least 157 ps to spare. The
estimate of the layout in the synthesis log misses the clock by 10 ps on the
path from ``flush_i`` to ``ready_o``, which is a single gate from port to
port, where the unit constraints leave a fifth of the clock. The slack of
one path moved by up to 170 ps between synthesis runs with small changes
elsewhere in the unit, so the margin is smaller than the table suggests.

The figures of ``make synth-gz_merge`` at the slow corner are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30

   * - Figure
     - Value
   * - Cells
     - 62,137
   * - Flip-flops
     - 8,736
   * - Area
     - 8,628 um2
   * - Worst setup slack
     - +33.1 ps
   * - Slack in the layout estimate
     - -23 ps

The worst paths run from the FTQ index of a decoded lane through the discard
lookup and the lane pick to ``build_o`` and ``dec_bundle_ready_o``. These
paths run from port to port, where the unit constraints leave them a fifth of
the clock, and their slack moved between +33 ps and +87 ps over small changes
of the logic. The layout estimate misses the clock on the path to
``dec_bundle_ready_o``. The worst path into a register ends in the block order
count with 57.6 ps, and in the layout estimate the latest path from
``kill_i``, also into the block order count, has 149 ps.

11 Limits
=========

The following are known limits of this build:

- A lookup reads three lines and delivers sixteen micro-ops, so a longer
  block is a miss and runs on the decode path.
- At most one line a cycle enters the build buffer, so a decode group that
  closes two lines builds only the first.
- A block at a line base entered sequentially hits only after a cache hit.
- A page-crossing instruction is never built, and the testbench has no code
  that reaches one.
- Direct jumps that the block did not predict are checked but are not in the
  testbench program. The hit of a block predicted past a line that ended at
  a direct jump is therefore exercised only by the top-level tests.
- The merge stage does not drop a bundle that gz_taint has already taken when
  a kill names it. The kills of this design reach a block before it leaves
  decode, which the steering rules above keep.
