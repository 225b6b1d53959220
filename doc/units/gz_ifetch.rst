============================
gz_ifetch: Instruction Fetch
============================

1 Design
========

gz_ifetch runs stages F0 to F2 of the legacy path. It takes one fetch block at
a time from the next-PC unit, splits it into aligned 32-byte windows, translates
each window, reads it from the instruction cache and hands the windows to the
aligner in block order. One window is read every cycle, also across block
boundaries, so straight-line code runs without a bubble.

F0 selects the window, drives the set and half-line address to the data macros
and the tag flops, and looks the window up in the ITLB in parallel. The read
does not wait for the ITLB, so a window that misses in the ITLB is read again
after its walk. F1 compares the eight tags with the physical page number and
selects the hit way. F2 writes the window into the window queue, whose head
drives the aligner. A hit therefore reaches the aligner three cycles after the
block was presented. A miss waits in the queue for its line while younger
windows go on being read. With deferred fill on, a returned line goes into the
fill buffer, which F1 searches together with the tags, and is written into the
cache only when a block that used it commits.

At F2 of the first window of every block the unit reports the block's
translation and tag result to the micro-op cache on ``fetch_info_o``. A block
fetched with ``uopc_mode`` set is only translated and its tags checked. It
takes one cycle in F0, reads no data, sends no miss request and gives the
aligner no window.

F0 holds the block being split in the block register and one more accepted
block behind it, so ``fetch_req_ready_o`` comes from a flop. The block
register is selected without the kill compare, which keeps the FTQ age
compare off the macro address. A window of a block killed in its read cycle
is dropped on its way into F1. The held block and a new request are
translated side by side and meet in one mux selected by the held bit. The
block and waiting registers are steered by the held block's own lookup, so
the lookup of a new request reaches only the valid, window and cross bits of
the block register and the walk state. The held block's page compares come
from registers loaded with its block (section 4). The held block is
translated with the satp of the previous cycle, so in the cycle of a satp
change it waits a cycle and sends no walk. The cross window's line is added up from the block
register, with its page taken from a register loaded one cycle earlier. A
cross window in the next page therefore waits one cycle when it follows the
block's first cycle in the block register.

The unit is made of the modules listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``gz_ifetch``
     - flush and kill handling, the squash and commit masks of the user sets,
       the grant of the data port to a fill write, the testbench probes and
       the connections between the other modules
   * - ``gz_ifetch_select``
     - block register, waiting block and window select (F0), the queue
       credit, the data port grant to a fetch read, the set and half sent to
       the tags and the data RAMs, the ITLB lookup request
   * - ``gz_ifetch_hit``
     - F1 register, tag compare and way select, the stale-way check and the
       fill-buffer lookup (F1), F2 register, the queue push and the micro-op
       cache report
   * - ``gz_itlb``
     - 48-entry ITLB in flops, permission checks, walker port, sfence.vma
   * - ``gz_icache_tags``
     - tags, valid bits and tree pseudo-LRU in flops, snoop match and snoop
       register, the invalidation report
   * - ``gz_icache_data``
     - sixteen 64x256 single-port RAMs, two a way
   * - ``gz_imiss``
     - eight miss entries with their line buffers and user sets, L2 requests,
       next-line prefetch, the move into the fill buffer and the three-step
       line install
   * - ``gz_fill_buffer``
     - 16-line deferred fill buffer, one 64x256 single-port RAM with line
       addresses, user sets and valid bits in flops, the staging and ready
       registers for commit writes
   * - ``gz_ifetch_queue``
     - 16-entry in-order window queue with valid bits and a registered tail,
       registered miss lookup pick, beat capture

2 Ports
=======

The ports of ``gz_ifetch`` are listed in the following table. The module takes
the configuration ``Cfg`` and every port struct as a type parameter.

.. list-table::
   :header-rows: 1
   :widths: 26 8 22 44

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
     - back-end redirect, drops every window in flight
   * - ``restart_i``
     - in
     - ``gz_restart_t``
     - position of the back-end redirect, in the cycle of ``flush_i``
   * - ``kill_i``
     - in
     - ``gz_kill_t``
     - front-end kill of everything, or of a block and all younger blocks
   * - ``ftq_head_i``
     - in
     - ``gz_ftq_idx_t``
     - oldest FTQ entry, the base of age compares
   * - ``ftq_head_lap_i``
     - in
     - logic
     - lap of the FTQ head
   * - ``fetch_req_i``, ``fetch_req_ready_o``
     - in, out
     - ``gz_fetch_req_t``
     - fetch block from the next-PC unit
   * - ``window_o``, ``window_ready_i``
     - out, in
     - ``gz_window_t``
     - one 32-byte window to the aligner
   * - ``fetch_info_o``
     - out
     - ``gz_fetch_info_t``
     - translation and tag result of each block, at F2 of its first window
   * - ``copy_valid_o``, ``copy_idx_o``, ``copy_lap_o``
     - out
     - logic, ``gz_ftq_idx_t``, logic
     - FTQ index and lap of the oldest window held (section 3)
   * - ``inval_i``
     - in
     - ``gz_inval_t``
     - fence.i and sfence.vma, in the flush cycle of the trap
   * - ``state_i``
     - in
     - ``gz_state_t``
     - satp
   * - ``policy_i``
     - in
     - ``gz_policy_t``
     - ``deferred_fill``, sampled at each miss allocation
   * - ``flush_req_i``
     - in
     - ``gz_flush_req_t``
     - ITLB flush and domain switch pulses
   * - ``l2_req_o``, ``l2_req_ready_i``
     - out, in
     - ``gz_l2_req_t``
     - line request with its miss entry as ID
   * - ``l2_rsp_i``
     - in
     - ``gz_l2_rsp_t``
     - response beats, always accepted
   * - ``snoop_i``, ``snoop_ready_o``
     - in, out
     - ``gz_snoop_t``
     - snoop invalidation
   * - ``walk_req_o``, ``walk_req_ready_i``
     - out, in
     - ``gz_walk_req_t``
     - page walk request
   * - ``walk_rsp_i``
     - in
     - ``gz_walk_rsp_t``
     - leaf PTE or fault, always accepted
   * - ``icache_inval_valid_o``, ``icache_inval_all_o``, ``icache_inval_set_o``,
       ``icache_inval_way_o``
     - out
     - logic
     - one evicted or invalidated line a cycle, or the whole cache

``snoop_ready_o`` is high in every cycle out of reset, because the tags and
valid bits are flops and a snoop needs no RAM port. ``fetch_req_ready_o`` is
high when no block waits behind the block register, and in every cycle with
``flush_i`` or a kill of everything. During reset both ready outputs are low.

3 Windows of a Block
====================

A block covers the halfwords from its start to the end offset plus one,
clamped to the line end, because the last instruction may be 32 bits long.
Its windows are listed in the following table, in delivery order.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Window
     - ``first_half``
     - ``last_half``
     - Flags
   * - the window holding the start
     - start halfword in the window
     - 15, or the end position when the block ends in it
     - ``block_first``
   * - the second window, when the end lies in it
     - 0
     - end position in the window
     - ``block_last``
   * - the first window of the next line, when ``crosses`` is set
     - 0
     - 0
     - ``cross_extra``

A window that is both first and last carries both flags. The cross window has
its own translation and may fault on its own.

A block that the micro-op cache delivered is also fetched on the decode path,
and the FTQ head can pass it while its windows wait in the queue. Every
window carries the lap that its block was given at allocation, from the
fetch request, and the lap of the head comes from gz_ftq on
``ftq_head_lap_i``. A window whose index and lap read as older than the head
is covered by no kill and goes on to the aligner, which uses only its carry
into the next block. Such windows come first in the queue, so the windows a
kill covers are always its tail. A head window that the kill of the cycle
covers stays in the queue, while the aligner drops it.

The unit reports the oldest window it holds on ``copy_valid_o``,
``copy_idx_o`` and ``copy_lap_o``: the head of the queue, whether its data
has arrived or not, else the window in F2, else the window at the select.
gz_ftq holds its head on it to bound how far a copy lags the head.

4 Translation
=============

The ITLB holds 48 entries in flops, each with the virtual page, the page level
(4 KiB to 512 GiB), the ASID, the global bit, the user bit and the physical
page. An entry matches when its page covers the address and it is global or
its ASID equals the ASID in satp. Machine mode and a satp mode other than Sv39
or Sv48 fetch with bare addresses.

A window is checked in F0 in the order given in the following table. The
first row that applies decides the outcome.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Condition
     - Outcome
   * - bare and address bits 63:56 not zero
     - access fault
   * - Sv39 with bits 63:38 not all equal, Sv48 with bits 63:47 not all equal
     - page fault
   * - ITLB hit, user bit differs from (privilege is U)
     - page fault
   * - ITLB hit
     - translated
   * - failed walk for this page and privilege in the current block
     - that walk's fault
   * - otherwise
     - F0 waits and one walk is sent

A walk response with a page fault or access fault gives that fault. A leaf
gives a page fault unless V, X and A are set, the encoding is not W without R,
bits 63:54 are zero, the user bit matches the privilege, the level exists in
the walk's mode and a superpage is aligned. Only a leaf that passes every check
is written into the ITLB, into the lowest free entry or else the entry under a
round-robin pointer. The same write removes every entry whose page overlaps
the new one and that a lookup could match together with it (either entry is
global, or both have one ASID). Such entries are left behind when the tables
change without sfence.vma, for example a superpage laid over a cached 4 KiB
page. A lookup therefore matches at most one entry, and the hit entry is taken
with an AND-OR select. A failed walk is kept for the block that asked for it and
is dropped when a new block is accepted, on a flush or kill of that block and
on any ITLB flush, so faults are never cached.

The entry compares of a new request are made in its own cycle. Those of the
held block are kept in registers, one bit an entry. The block register and
the waiting register each keep the compares of their block's start page,
taken from the request's compares when they load it and passed on when the
waiting block moves up. The page after the held block's start is compared in
every cycle and registered for a block whose cross window lies in the next
page, which uses it from the block's second cycle in the block register. A
fill writes the compare of the new entry with each of these pages into its
row on the fill edge, so the block that asked for the walk hits in the next
cycle, as with a compare of its own. Entries that are flushed or removed by
a fill are masked by their valid bits, and the ASID test uses the entries and
the registered satp at the lookup. The held lookup therefore starts from
flops and costs no cycle on a hit.

A second match port compares every entry with the page after the one looked
up, with the privilege, satp and ASID of the lookup. F0 registers the looked-up
page and the privilege, and F1 adds one to the page and compares it with the
registered satp, which is the satp that F0 used for any window that issued.
It starts no walk and keeps no fault, and its frame is used only for the
next line of set 63 (section 5). A miss on it makes the micro-op cache miss that block, and the
decode path then translates the cross window in the usual way.

sfence.vma flushes the entries listed in the following table in the cycle of
the pulse. A gzflush write with the ITLB bit flushes every entry.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Operands
     - Entries flushed
   * - none
     - every entry
   * - address
     - every entry whose page covers the address
   * - ASID
     - non-global entries of that ASID
   * - address and ASID
     - non-global entries of that ASID whose page covers the address

A walk pending when sfence.vma or an ITLB flush arrives is not cancelled on the
port. Its response is dropped, and the next walk is sent after it. F0 sends no
read in a cycle with fence.i, sfence.vma or an ITLB flush, so the first window
after the pulse sees the flushed state.

5 Instruction Cache
===================

The cache holds 32 KiB in 64 sets of 8 ways with 64-byte lines, indexed by
VA[11:6] and tagged with the 44-bit physical page number. Each way has two
64x256 RAMs, one for each half line, and F0 reads the half named by VA[5] in all
eight ways. Tags, valid bits and seven pseudo-LRU bits a set are flops
(2,816 tag bits a way), so fence.i and sfence.vma clear the cache in one cycle
and a snoop is matched without a RAM port. A hit updates the pseudo-LRU bits in
F2.

The data RAMs have one port. The port is shared as listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Request in the same cycle
     - Winner
   * - first window of a block with ``redirect`` set while no walk is
       pending, and a fill write
     - the window read, the fill waits
   * - any other window read, and a fill write
     - the fill write, the read waits a cycle
   * - fill write alone, or read alone
     - that request

``icache_inval_*`` reports, in the cycle whose edge clears the valid bit, one
line a cycle: a fence.i or sfence.vma (``all``), a snoop hit, or the eviction
of a valid victim. The set and way are not defined when ``valid`` is low or
``all`` is set. A snoop is matched against the tags in the cycle it is
accepted, and its way is cleared and reported in the next cycle if it is
still valid then. A read in that next cycle already sees the way cleared. An
install does not start its eviction in a cycle that reports a snoop. An
eviction in the cycle of a fence.i or sfence.vma is covered by the ``all``
report, and its install is abandoned.

Each read also fetches the tags and valid bits of the next set, and F1
compares them with the physical page of that line. Within a page this is the
page of the window. The next set of set 63 is set 0 of the following page,
whose frame F1 finds through a second match port of the ITLB (section 4).
When that page misses in the ITLB or faults, no next line is reported.

The report on ``fetch_info_o`` is made at F2 of the first window of every
block, and of the single step of a block with ``uopc_mode`` set, in block
order. It is not made for a window dropped by a flush or kill in its F2
cycle. Its fields are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``itlb_ok``
     - the window translated without a fault
   * - ``hit``, ``way``
     - the block's line is valid in that way
   * - ``next_hit``, ``next_way``
     - the next 64-byte line, also across a page, is valid in that way
   * - ``fill_buffer``
     - the line missed in the cache and was found in the fill buffer

A way whose invalidation is reported in the F0 or F1 cycle of the window is
reported as a miss, although the window itself is still served from the data
it read, because its lookup began first. An invalidation reported in the F2
cycle is left to the receiver, which sees both in one cycle. A reported hit
therefore names a way that still holds the line up to that cycle.

A block with ``uopc_mode`` set is split into one step only, on its first
window. It reads the tags but not the data port, so it never waits for a
fill write. It waits for a walk on an ITLB miss like any window, and it
neither looks up the miss entries nor reaches the window queue.

6 Misses and Fills
==================

6.1 Miss entries
----------------

There are eight miss entries, one for each L2 ID. Each entry holds the line
address, a line buffer of two 256-bit halves and the flags listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Flag
     - Meaning
   * - ``valid``
     - the entry owns its ID
   * - ``sent``
     - the request has been loaded into the L2 request register
   * - ``closed``
     - no window may join, and the line is never installed
   * - ``prefetch``
     - the entry was opened by next-line prefetch
   * - ``arrived[1:0]``
     - beat 0 or 1 has returned
   * - ``error[1:0]``
     - that beat returned with ``error`` set

A window that misses in F1 enters the queue as waiting for a lookup. Each cycle
the oldest such window looks the line up in the miss entries. It joins an open
entry of the same line, or else allocates the lowest free entry, or else tries
again in the next cycle. Because misses are looked up in queue order and one a
cycle, the queue lets up to eight lines be in flight while delivery stays in
order. The window to look up is held in a register together with its line, half
and block, and the next one is found among the other waiting windows before the
result is known. No lookup is made in a cycle with a flush or kill, and the
search starts again from the head in the next cycle. The miss entries decide
the join or allocation from the pick alone and apply the kill last, to the
valid bit, the user set and the choice between the pick and a pending prefetch.
The fields of a free entry can therefore be loaded for a pick that the kill
stops. A joining window whose beat has already returned takes it from the line
buffer, and one whose beat returns in that cycle takes it from the response.

Requests leave from one register, held until ``l2_req_ready_i``. Demand
entries are sent before prefetches, lowest ID first.

6.2 Prefetch
------------

Each demand allocation proposes the next line when it lies in the same 4 KiB
page (the physical next line is not known across a page). The proposal is
allocated in a cycle without a demand allocation when at least two entries are
free and the line is neither valid in the cache, nor pending in an open entry,
nor held in the fill buffer.
A newer demand miss replaces it. A demand lookup of the same line, a snoop of
it, or a full invalidation drops it.

6.3 Beats and install
---------------------

A beat is stored in the line buffer and written into every queue window that
waits on its ID and half. An errored beat is not stored, and the waiting
windows take an access fault. When both beats of an open, error-free entry are
in, the entry installs its line in three steps, one line at a time. The entry
and its probe of the tags are registered a cycle ahead, and a probe taken in a
cycle that set or cleared a valid bit is taken again. The first step checks
that the line is not already valid in the set (an entry can be allocated from a
lookup that began before another entry installed the same line, and is then
released unwritten), picks the lowest invalid way or the pseudo-LRU way and
clears that way's valid bit. It needs no port and no input of its cycle. The
second step writes the low half through the port, and the third writes the high
half, the tag and the valid bit. A close of the entry before the third write
abandons the install. A close by a snoop or a clear in the cycle of a write
lets that write through the port into the victim way, which the first step left
invalid, and only keeps the valid bit clear. The snoop compare therefore
reaches the valid bit and the report, and not the port grant, the fetch read or
the tag write. The tag is written in every cycle of the third step, so the tag
flops do not wait for the port grant either. The entry keeps its ID until the
third write, or until it is released.

An entry that is closed or errored is released as soon as its last beat is in,
without a write. A closed entry whose line is already in the buffer is
released at once. An errored prefetch is released the same way, and no window
sees its fault unless one had joined it.

The error is kept by half, so a window takes an access fault only when the beat
of its own half carried ``error``. The other half of the line is delivered
with its data. Because an errored entry is never installed or buffered, the
next fetch of the line sends a new request, and its windows take the errors of
that response alone.

The entry to install is picked in one cycle, probes the tags in the next and
starts in the third. The pick is registered ahead of the probe so that the
priority pick and the install-state compare stay off the path into the tag
compare. A staged fill-buffer line (section 6.4) is picked ahead of every
miss entry and follows the same three steps.

6.4 Deferred fill
-----------------

Each miss entry records ``policy_i.deferred_fill`` when it is allocated, and
its line follows that setting when it returns. It also keeps the set of
blocks (FTQ indices) whose windows looked it up. A block leaves the set when
it is squashed. A block leaves it as well when the head passes it, because
its index can be reused before the line returns, and the entry is then marked
as committed. The squash and commit masks are registered, so both take effect
one cycle after the flush, kill or head move is presented. A user added in
that cycle is newer than the mask and stays, and an index cannot be reused
sooner.

A complete, error-free and open entry with the bit set is moved into the fill
buffer instead of the cache. The move writes the two halves through the
buffer RAM in two cycles and then sets the buffer entry with the user set and
the committed mark of its last cycle. A line with no user and no mark is
dropped without a move. A line already in the buffer takes the users of the
new copy, which is not written. The entry keeps its ID until the move ends.

The user set handed to the buffer is taken without the lookup of the same
cycle, which keeps the lookup compare off the buffer. A window that tries to
join the entry in the last cycle of its move, or in the cycle in which it
would be dropped without a user, therefore keeps the entry for another cycle
instead of releasing it. The entry then moves again, and the buffer merges
the late user into the copy it already holds, or takes a new copy. A join
that the kill stops costs only that second move. Without this rule the late
user would be lost, and a line whose only user came from such a join would
never be installed after that user commits.
The buffer entry for a new line is the lowest free one, or else the oldest
entry, which is dropped.

F1 compares the window's line with the 16 buffer lines. A hit reads the RAM in
F1 and the data is taken in F2, unless the cache hits as well. A window served
from the buffer adds its block to the entry's users. An entry whose users all
leave by squash is freed when the squash takes effect. When the head passes a
user,
the entry is marked for the cache. A marked entry is read into the staging
register, half by half, and moves on to the ready register, from which it is
installed into the cache like a miss entry. The next marked entry is read
while that install runs, so committed lines drain at the pace of the install.
The buffer entry is freed when the install ends, or
when the probe finds the line already in the cache. The staged and the ready
entry are never taken as the victim of a move, so their lines are copied into
registers of their own when they are picked, and a snoop is compared with
those copies.

A window served from the buffer reaches the queue in F2, the same cycle as a
cache hit, so a restart into a buffered line delivers its first window three
cycles after the flush, as a restart into a cached line does.

The buffer RAM has one port, which is shared as listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Request in the same cycle
     - Winner
   * - F1 read of a buffer hit, and a move write or a staging read
     - the F1 read
   * - move write and staging read
     - the move write
   * - one request alone
     - that request

With the bit clear, new lines are installed as the cache port allows. Lookups
still search the buffer, and a commit still writes the buffered lines it used.

7 Invalidation, Flush and Kill
==============================

The events that change the cache and the miss entries are listed in the
following table. Each takes effect at the edge that ends the cycle in which it
is presented.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Effect
   * - snoop accepted
     - closes every entry of the line, and an entry allocated for the line in
       the same cycle, and clears the line's valid bit at the next edge
   * - fence.i
     - clears every valid bit and closes every entry, including one allocated
       in the same cycle
   * - sfence.vma
     - as fence.i, and flushes the ITLB as in section 4
   * - domain switch
     - closes every entry
   * - ``flush_i``, kill with ``all``
     - drops the block register, F1, F2 and the queue; entries stay and
       complete
   * - kill of ``ftq_idx``
     - drops every window of that block and of every younger block, by age
       from ``ftq_head_i``, and the queue sets its tail again in the next
       cycle

Every event that closes the miss entries also clears the fill buffer. A snoop
drops the buffered copy of its line, and fence.i, sfence.vma and a domain
switch empty the buffer. A snoop or a clear in the last cycle of a move, or in
the cycle of a staged install's last write, cancels that write, and a cancelled
install leaves its way invalid. A staged line cancelled in the cycle its
install starts is not written at all, because the next staged line can take
the ready register in that cycle and must not inherit the way evicted for it. A squash removes its blocks from every user
set, as given in the following table. The restart position is taken from
``restart_i``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Blocks removed from the user sets
   * - ``flush_i``
     - every block younger than the restart position, or every block when
       ``restart_i.valid`` is low
   * - kill with ``all``
     - every block younger than ``kill_i.ftq_idx``
   * - kill without ``all``
     - ``kill_i.ftq_idx`` and every younger block
   * - head passes a block
     - that block, which marks its lines for the cache

A lookup that starts after a snoop is accepted reads the cleared valid bit and
cannot join the closed entry, so it allocates a new one. Two entries for one
line can therefore be pending, at most one of them open. A window that joined
an entry before it was closed still takes its beats. The fetch request
presented in a flush or kill-all cycle is accepted, and its first window is
read in that cycle. After a partial kill the request is accepted when no block
waits, and when the block register held a killed block, its first window is
read one cycle later.

A partial kill only clears valid bits in the queue. No window can enter the
queue in the next cycle, because F2 then holds a window younger than a killed
one or none, so the tail is set again in that cycle from the valid bits.

8 Timing
========

The unit is synthesized on its own at the slow corner of ASAP7 against a
2,500 ps clock, with 40 % of the period given to the logic outside every port.
The structures that keep its paths inside the period are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Structure
   * - F0 to the data macros
     - The window is selected by ``flush_i`` and a kill of everything only, and
       the port is granted without the ITLB result or an age compare.
   * - F0 to ``fetch_req_ready_o``
     - The ready comes from the waiting-block flop, ``flush_i`` and
       ``kill_i``.
   * - F0 through the ITLB
     - The held block and the request are each translated in full, and the
       results are selected last. The wide block and waiting registers are
       steered by the held block's result, the walk fields load in every idle
       cycle, and the F1 and tag registers load without the port grant.
   * - Request, flush and kill to the block registers
     - A new request is written into the block register when nothing is
       held and into the waiting register whenever it is empty, so the port
       meets one mux before either register.
   * - Request and flush to the next-page frame
     - F0 registers the looked-up page. F1 adds one to it through a prefix
       AND, matches it against the entries, and compares the frame and the
       window's own frame with the next set's tags before it selects one.
   * - ITLB frame select
     - The frames of the hit entries are ORed in a balanced tree.
   * - Kill to the held block's page matches
     - A fill is written into the kept, moved and new match vectors before
       the select, so the kill meets only the last mux.
   * - Block register through the ITLB to itself
     - The held block's page compares are registers (section 4), the next
       page of a crossing block comes from a register, and the held block's
       ASID compares use the satp of the previous cycle.
   * - Queue kill and push
     - Valid bits and a registered tail, set again in the cycle after a kill.
       The push writes the tail entry without the kill compare.
   * - Queue to ``window_o`` and to the miss entries
     - A one-hot copy of the head selects the output. The lookup pick and its
       line, half and block are registers.
   * - Flush and kill to the miss entries
     - The join and the allocation are decided from the pick, and the kill
       reaches only the valid bits and the user sets.
   * - Snoop to ``icache_inval_*``
     - The snoop is matched when accepted, and cleared and reported from
       flops in the next cycle.
   * - Install to the report and the port
     - The entry, its probe and the eviction come from flops, and the port
       writes follow as separate steps.
   * - Install pick to the probe register
     - The picked entry is registered before the tag probe, so the probe
       starts from one line mux.
   * - F1 to the fill-buffer RAM
     - The 16 line compares select the row, and only an F1 hit takes the
       port ahead of the move and staging requests.
   * - Flush and kill to the tag read
     - The set is decoded for the held block and for the request apart, and
       the held-or-new mux selects the decoded set, so the tags are read by
       an AND-OR under a one-hot select.
   * - F0 to the next-set tags
     - The state of set s+1 is wired to index s, so the read select has no
       increment.
   * - Kill to the queue data
     - A lookup result is written into the picked window without the kill,
       and only the window state waits for it.
   * - Flush, kill and head to the user sets
     - The squash and commit masks are registered and applied a cycle late.
   * - Snoop to the fill-buffer marks and to the report
     - A staged install starts without the snoop of its cycle, and the mark
       of a free entry is not cleared.
   * - Snoop to the fill-buffer staging state
     - The staged and ready lines are registers, each compared once with the
       snooped line.

The page of a crossing window is matched in F1 and not in F0, because a
second match port in F0 misses the clock by 146.8 ps from
``fetch_req_i`` through the page increment, the entry compares and the
frame select into the F1 next-page frame register. The synthesis figures of
the unit are given in the Gazipur-IFU Implementation, section 5.7. Its
worst path is the tag check of the micro-op cache's build buffer, from
``uopc_next_line_i`` to ``uopc_next_hit_o``, a path from an input to an
output that the port budgets allow 500 ps.

9 Verification
==============

The unit testbench in dv/ifetch contains an L2 model, a walker model and a
model of the next-PC unit. The L2 model answers after at least 20 cycles,
sends beats of different IDs in any order, applies random request
backpressure, injects errors and snoops recently requested lines, often while
they are pending. An error is set on both beats of a response, or on the beats
that a directed test names. With ``+split_errors`` a random error picks one
beat or both. The walker model reads Sv39 and Sv48
tables from the same memory image, with every page size, faulting leaves, a
misaligned superpage, non-canonical addresses and a table that answers with an
access fault. Each window is checked against the testbench's own translation
and image. A window's data must match a version of its line between the one at
block acceptance and the current one, and an access fault needs an L2 error on
the beat of that window's half during the block's lifetime. A report checker keeps the bench's own
copy of the cache contents and compares every I-cache invalidation report and
the valid state of every set and way in each cycle. It expects the report of a
snoop in the cycle after the snoop is taken.

For the cases found by the protocol model (Fetch Unit L2 Protocol Model,
section 6), a directed test can hold the beats of a line in the L2 model and
let each one out in a cycle it chooses, ahead of every other beat. Each trial
records the cycles of the beats, lookups, snoops, fences and install steps of
its line and fails when the intended offsets were not reached. For cases 6.8
and 6.9 the micro-op cache itself is not in the unit bench, so those tests
check the part of each rule that the fetch unit owns, the report and the
invalidation it must be matched with.

The bench's next-PC model keeps the head at the oldest block with a window
still to deliver, and a block counts as committed when the head passes it. A
flush keeps the head block, as the FTQ does, and the new path takes the entry
after it. A directed test can hold the head to keep a block from committing.
The bench holds at most as many blocks as the FTQ has entries and never
allocates an entry that the head has not passed, and it fails when a block
arrives for such an entry. The FTQ size is a parameter of the testbench
(``FtqSize``), and every test also runs with 16 entries under the name
``NAME_ftq16``. Where the FTQ cannot hold the 20 blocks of the full-buffer
step of ``ifetch_deferred_fill``, the step uses 10 blocks that each cross
into a second line. The bench keeps its own user sets from the translated lines of every block.
A line may enter the fill buffer only while a live block uses it or after a
user has committed since its miss entry was allocated. With deferred fill on
and the setting fixed, a line may enter the cache only after a user has
committed since then. Every report on ``fetch_info_o`` is checked in block
order against the bench's translation and its copy of the cache contents. The
line after the last line of a page is checked against the bench's
translation of the following page, and with the ITLB model on, only a page
that the model holds may report it.

The tests are registered in dv/ifetch/tests.mk and listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - ``ifetch_dr5_error_line_not_installed``
     - errored prefetch and errored wrong-path miss, then good data from a
       second request for each line
   * - ``ifetch_dr11_redirect_wins_port``
     - 24 redirects to cached lines while fills and snoops are pending; the
       first window appears three cycles after the flush cycle
   * - ``ifetch_snoop_pending_miss``
     - snoop during a miss; a later block requests the line again and sees
       the new data, and the stale line is never installed
   * - ``ifetch_fencei_pending_miss``
     - fence.i during a miss; the next fetch requests the line again
   * - ``ifetch_sfence_pending_walk``, ``_sv48``
     - a page remapped, then unmapped, while its walk is pending; the walk
       result is dropped
   * - ``ifetch_sfence_remap``, ``_sv48``
     - pages remapped across two ASIDs and flushed by address, by ASID, by
       both, with a global entry and without operands; every window's frame
       and the walk count of every page are checked
   * - ``ifetch_late_join``
     - model case 6.1, 25 trials: block B joins A's miss 0 to 4 cycles after
       beat 0 and 1 to 5 cycles before beat 1; B gets the line's data and one
       request is sent
   * - ``ifetch_join_beat_cycle``
     - model case 6.2, 5 trials: beat 0 arrives from two cycles before to two
       cycles after B's F2; B gets the line's data and one request is sent
   * - ``ifetch_joined_prefetch_error``
     - model case 6.3, 5 trials: B joins the prefetch of the next line 0 to 4
       cycles before its errored beat 0; B takes an access fault, the line is
       not installed and the unit drains
   * - ``ifetch_snoop_last_beat``
     - model case 6.5, 10 trials: a snoop from two cycles before to two after
       beat 1, and from two before to two after the last install write; the
       line is not valid after the snoop, and the next fetch requests it again
       and gets the new data
   * - ``ifetch_snoop_last_beat_deferred``
     - model case 6.5 with deferred fill, 10 trials: the snoop swept around
       beat 1 and around the write into the fill buffer; the line is neither
       buffered nor valid after the snoop
   * - ``ifetch_fencei_last_beat``
     - model case 6.7, 5 trials: beat 1 from two cycles before to two after a
       fence.i redirect; the line is not installed, and the first fetch after
       the fence sends a request and gets the new data
   * - ``ifetch_soak_*``
     - 20,000 random cycles with flushes, kills, fences, sfence.vma, satp
       changes, backpressure, and by seed errors, snoops and resets with a
       request in the first cycle after reset
   * - ``ifetch_soak_split_error_9``
     - the soak with errors on one beat or both, picked at random, and
       snoops
   * - ``ifetch_soak_deferred_*``
     - the soak with deferred fill on and the user-set checks; by seed
       micro-op cache blocks, errors, snoops, resets, and the setting
       toggled at refetches
   * - ``ifetch_itlb_overlap``, ``_sv48``
     - a 2 MiB page written over a cached 4 KiB page, and a global page over
       a non-global entry of another ASID, both without sfence.vma; the page
       under both entries gives the code of one of the two frames
   * - ``ifetch_cross_page_walk``, ``_sv48``
     - 8 blocks in the last line of a page end in a taken jump that crosses
       into the next page, which is not walked yet; both pages are walked
       once, the cross window is served from the new entry, and the held
       block's registered page match is checked against the entries
   * - ``ifetch_policy_change_pending``
     - model case 6.4, 6 trials: beat 1 from three cycles before to two after
       a refetch that turns deferred fill off and squashes A; the line is
       never installed or kept, and the next fetch requests it again
   * - ``ifetch_commit_last_beat``
     - model case 6.6, 26 trials: A commits, or is squashed, from 4 cycles
       before to 8 after beat 1, covering one cycle before, at and after the
       buffer write; the buffered user set holds A exactly when A was still
       live, the line is installed once after a commit and never after a
       squash, and the next block at A's index leaves it alone
   * - ``ifetch_deferred_fill``
     - a commit installs a buffered line, and both halves are served from the
       buffer before it; a flush that restarts in the using block keeps the
       line; a squash, a domain switch, a snoop and a fence.i each drop it;
       20 lines fill the buffer and only the 16 newest are installed; an
       errored line is never buffered
   * - ``ifetch_inval_after_hit``
     - model case 6.8, 7 trials: a snoop of B's line around B's tag read,
       with the report in B's F0, F1 and F2 cycles; a reported hit names a
       way that held the line up to the report
   * - ``ifetch_inval_at_commit``
     - model case 6.9, 5 trials: a snoop 0 to 4 cycles after B's hit report;
       the invalidation names B's way one cycle after the snoop, and the next
       fetch reports a miss and requests the line again
   * - ``ifetch_fill_restart``
     - 4 trials, both halves of a line: a restart into a line held in the
       fill buffer delivers its first window in the cycle that a restart into
       a cached line does, three cycles after the flush, and neither line is
       requested again
   * - ``ifetch_join_at_move``
     - 11 trials: B looks the line up from before to after the cycle in
       which A's miss entry moves into the fill buffer, covering a join in
       that cycle; B is a user of the buffered copy, and the line is installed
       once after the commits
   * - ``ifetch_join_at_drop``
     - 13 trials: A's miss is squashed by a restart into the same line, and
       B of the new path joins the entry around the cycle in which its last
       beat leaves it without a user, covering a join in that cycle; the line
       is installed once after B commits
   * - ``ifetch_prefetch_buffered``
     - 4 trials: the next line is in the fill buffer when a demand miss
       proposes it as a prefetch; it is requested once only, and installed
       after its block commits
   * - ``ifetch_error_beat_refetch``
     - 4 trials: a line fails one beat in its first response and the other
       beat in its second, then returns clean. The first response is a
       prefetch whose low beat is in before the demand joins it, or a
       demand miss. Exactly the window of the failed beat faults in each
       response, the other window has data, and the line is installed only
       after the clean response
   * - ``ifetch_snoop_install_start``
     - 7 trials with deferred fill: two committed lines wait in the ready and
       staging registers while snoops of another line hold back every install
       start, then the ready line is snooped from before to after its install
       start, covering the start cycle; the staged line is installed only
       into a way of its own set evicted for it, and the snooped line is not
       valid and comes back with new data
   * - ``ifetch_uopc_mode``
     - eight blocks for the micro-op cache back to back, one report a cycle,
       with hits, next-line hits, a snooped next line and cold lines that
       send no request; a faulting page and a walk; legacy blocks
   * - ``ifetch_uopc_page_cross``, ``_sv48``
     - four blocks for the micro-op cache on the last line of a page, whose
       next page is remapped to a frame apart from the first; each reports
       the first line of the next page in the way that holds it
