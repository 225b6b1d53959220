==================================
Fetch Unit L2 Protocol Model
==================================

1 Design
========

The protocol between gz_ifetch and the L2 is checked with two Murphi models.
Both are explicit-state models for
Rumur, kept in ``model/``, and sized so that every request can collide with
another one.

The message model (``ifetch_msg.m``) treats each event as one atomic step. It
covers fetch lookups and joins, demand misses with next-line prefetch, L2
requests and two-beat responses with errors, memory writes followed by snoops
that may be held at any length, commits, squashes, fence.i and sfence.vma,
the domain switch and both settings of the deferred fill policy bit. A message
that arrives where the state does not expect it stops the run.

The pipeline model (``ifetch_pipe.m``) advances the whole unit one clock at a
time. Each step computes the next state from the current one only, so two
events in one cycle see each other exactly as flops would. It models the F1
data read, the tag check and miss allocation at F2, the response beats and
the fill-buffer insert, the fill write into the cache, the snoop tag lookup
and invalidate, the commit write of deferred lines, and the micro-op build
from F2 through one decode stage to the build buffer and on to the micro-op
cache at commit. Its only stalls and bypasses are these:

* the first data read after a redirect wins the data macro;
* otherwise a fill write wins, and the F1 read waits a cycle;
* tags and valid bits are flops and need no port;
* an L2 request is accepted in the cycle after allocation.

Data is modeled as a version number for each line. A memory write raises the
version of its line in the L2 and queues a snoop for it, and the version that
an accepted snoop announces is kept as a ghost. Every copy in the unit (cache
way, fill-buffer entry, miss entry, micro-op line, build entry, and the data a
fetch receives) carries the line and version it came from.

2 Sizes
=======

Both models are reduced to the smallest size at which requests collide. The
sizes are listed in the following table.

==========================  ==========  ===========  =================
Structure                   Design      Message      Pipeline
==========================  ==========  ===========  =================
Lines in play               all         2            2
I-cache sets x ways         64 x 8      1 x 1        1 x 1
Miss entries (L2 IDs)       8           2            2
Fill-buffer lines           16          2            2
Micro-op cache lines        512         1            1
FTQ blocks in flight        24          2            2
Decode stages to build      3           none         1
Memory writes a run         any         1            1
Windows a line              2           2            2, tied to line
==========================  ==========  ===========  =================

The next line of line 0 is line 1 and the next line of line 1 is line 0, so
every prefetch collides with a demand line in the one cache way. The miss
entries of the message model form a scalarset, and Rumur's symmetry reduction
is used for them.

3 Properties
============

The properties are checked in every reachable state or at the step where a
copy is made, as given in the following table. An entry of "yes" means the
model checks the property, and "design" means the model enforces it by
construction without an independent check.

===  ===================================================  =======  ========
No.  Property                                             Message  Pipeline
===  ===================================================  =======  ========
P1   A line older than an accepted snoop is never         yes      yes
     installed in the cache or held in the fill buffer
P2   A lookup that starts after a snoop is accepted is    yes      yes
     never served data older than that snoop
P3   A fetch receives the data of its own line            yes      yes
P4   A line that returned with an error is never          design   no
     installed or buffered
P5   Every micro-op line and build entry matches the      yes      yes
     line and version held in its recorded way
P6   With deferred fill on, every deferred buffer         yes      yes
     line has a live user that fetched it, and a
     line fetched only by squashed blocks is never
     installed
P7   A fetch waiting on a miss entry always has its       yes      yes
     beat still to come
P8   At most one open miss entry exists for a line        yes      no
P9   A line requested before fence.i is never             no       yes
     installed or buffered after it
P10  From every state all miss entries can drain          no       yes
     (Rumur liveness)
===  ===================================================  =======  ========

P7 is the progress check of the message model. The L2 there answers every
accepted request in some later step, so a fetch can only wait for ever on an
entry that has passed its beat or was freed, which P7 rules out. The pipeline
model adds P10 as a Rumur liveness property.

4 Results
=========

``make -C model`` builds and runs the three checks below, compiles the
generated C with ``-O2 -mcx16`` and two threads, and stops each run after five
minutes. The target fails on a violation, a crash or a time-out. The
counterexamples of section 6 are rerun by ``make -C model cex``, which fails
unless every variant stops on a property. The results of ``make -C model``
are given in the following table.

==============  ==========================================  ==========  ======  ======
Run             Events                                      States      Time    Result
==============  ==========================================  ==========  ======  ======
msg_errors      all, errors on, policy bit fixed at reset   2,562,816   77 s    pass
msg_toggle      all, errors off, policy bit toggled         3,905,252   114 s   pass
pipe            all, both policy settings from reset        650,285     109 s   pass
==============  ==========================================  ==========  ======  ======

The message model is run twice because errors and policy toggles together
exceed five minutes. Error responses and the policy toggle do not interact
beyond the miss-entry state that both runs cover.

5 Decisions
===========

The models settle the points that the protocol leaves open. These rules are
part of the interface and the fetch unit's behaviour.

L2 side:

* Every accepted read request, prefetch or demand, is answered with exactly
  two beats on its ID. The L2 never drops a prefetch.
* A request accepted in a cycle after a snoop is accepted returns data no
  older than the write that snoop announces. A request accepted in the same
  cycle as a snoop of its line may return older data, and the fetch unit
  closes that entry.
* The L2 keeps sending response beats while a snoop waits on its handshake.
  Otherwise a held snoop can stall the beats that free the unit.
* The error bit applies to its own beat. A beat with the error bit carries no
  usable data. An L2 that cannot read a line sets the bit on both beats.

Fetch unit side:

* A fetch takes its window from the beat when it arrives and holds it until
  delivery in program order, so no line is read back for an older miss.
* Each miss entry keeps its beat-0 window until its last beat. A fetch that
  joins after beat 0 and needs window 0 takes it from the entry.
* A lookup that joins at F2 in the cycle a beat of that entry arrives takes
  that beat from the response.
* A demand miss that joins a prefetch entry makes it a demand entry. An error
  then gives the joined fetch the instruction access fault. Only an entry that
  no demand fetch joined is dropped silently on an error.
* Each miss entry records the deferred fill bit at allocation, and its line
  follows that setting on return. A commit writes the deferred lines it used
  whatever the bit is at that time.
* A snoop is ordered ahead of every write of its line at the same clock edge.
  A last beat, a fill-buffer write into the cache or a deferred commit write
  of that line in the snoop's cycle does not set a valid bit or a buffer
  entry.
* fence.i and sfence.vma close an entry whose last beat arrives in their own
  cycle.
* The user set copied into the fill buffer at a last beat is the set after the
  squash or commit of that cycle. A commit also removes its block from the
  user sets of pending miss entries, because the FTQ index can be reused
  before the line returns. A line whose users have all left is dropped.
* An invalidation or eviction of an I-cache way also kills every block read
  from that way that is between its F2 hit and its build-buffer write,
  including the block at F2 in that cycle.
* A commit write from the build buffer into the micro-op cache is cancelled
  when the source way is invalidated or evicted at the same edge.
* A block is built only from an I-cache hit at F2. A window taken from a beat
  or from the fill buffer is not built, because it has no way to record.
* A block that finds no free miss entry at F2 is refetched from F0. It does
  not wait at F2 and reuse its F1 data on a later hit.
* The tag and valid flops of a way change at the edge of the data write. The
  victim is not invalidated earlier.
* Lookups check the fill buffer with either policy setting. With deferred
  fill off, a full buffer also drops its oldest line.
* A snoop is never held in the pipeline model. Tags and valid bits are flops,
  so the lookup and the invalidate take one cycle.

The models keep the I-cache tags in flops, as the RTL does. With the tags in
one-port macros and snoop tag reads ahead of fetch reads, a snoop would read
in one cycle and invalidate in the next, and the same-edge rules above would
have to cover both cycles.

6 Counterexamples
=================

Each rule in this section is shown by a counterexample of the models with
the rule taken out. The constant that removes it is given with each case, and ``make -C model cex``
reproduces all of them. Cycles are counted from the prediction of the first
block (c1). F2 allocation is at c3 and the request is accepted at c4.

6.1 Join after beat 0 (FixKeepBeat)
-----------------------------------

With deferred fill off, block A misses on line X and its entry sends the
request. Beat 0 returns and serves A. Block B in line X, also needing window
0, then looks up and joins the entry. Beat 0 never comes again, so B waits for
ever (P7). Fix: the entry keeps its beat-0 window, and a late joiner takes it.

6.2 Join in the cycle of a beat (FixForward)
--------------------------------------------

With deferred fill off, block A misses on line X at c3. Block B in line X
needs window 0 and reaches F2 at c5, the cycle in which beat 0 arrives. B
joins the entry, which registers B as a waiter at the same edge that moves
the entry past beat 0, so B waits for ever (P7). Fix: the joining lookup
takes the beat from the response in that cycle.

6.3 Error on a joined prefetch (FixJoinedError)
-----------------------------------------------

With deferred fill on, block A misses on line X and prefetches line X+1.
Block B in line X+1 joins the prefetch entry. The L2 returns beat 0 of the
prefetch with an error, and the entry drops it as an errored prefetch, so B
waits for ever (P7). Fix: the join makes the entry a demand entry, and B gets
the access fault.

6.4 Policy change while a line is pending (FixModeAtAlloc)
----------------------------------------------------------

With deferred fill on, block A misses on line X and prefetches X+1. A policy
write turns deferred fill off, and its refetch squashes A. A requested line
then returns, follows the new setting and is written into the cache, although
only a squashed block fetched it (P6). Fix: the entry keeps the setting it was allocated under, and the
line is dropped because it has no users.

6.5 Snoop and last beat in one cycle (FixSnoopFill)
---------------------------------------------------

With deferred fill off, block A misses on line X. Beat 0 arrives at c5. At c6
beat 1 arrives and a snoop of X is accepted. The snoop finds no copy in the
cache or buffer and closes the entry at the same edge at which the last beat
writes X into the fill buffer, where the stale line survives (P1). Fix: the
snoop of the same cycle closes the entry before the last beat is handled. The
same rule covers a fill write or a commit write of X in the snoop's cycle.

6.6 Squash or commit and last beat in one cycle (FixBeatUsers)
--------------------------------------------------------------

With deferred fill on, block A misses on line X, and beat 0 serves A at c5. At
c6 beat 1 arrives and A commits. The line enters the fill buffer with a user
set that still names A, whose FTQ index is now free, and a later block at that
index inherits it (P6). A squash of A in that cycle fails the same way. Fix:
the copied user set is the one after the cycle's commit or squash.

6.7 fence.i and last beat in one cycle (FixFenceBeat)
-----------------------------------------------------

With deferred fill off, block A misses on line X and beat 0 arrives at c5. At
c6 beat 1 arrives in the cycle of a fence.i redirect. The fence closes the
entries it sees, but the last beat writes X into the fill buffer at the same
edge, and the line requested before the fence is installed later (P9). Fix:
the fence closes an entry whose last beat is in its cycle.

6.8 Invalidation during the build (FixBuildKill)
------------------------------------------------

With deferred fill off, line X is filled into the way at c7. Block B in X hits
at F2 at c9 and enters decode. At c10 a snoop of X invalidates the way and
every build entry of it, but B's build is still in decode and is written at
the same edge, pointing at the invalidated way (P5). Once X is refilled with
new data, a micro-op cache hit would deliver the old micro-ops. Fix: the
invalidation also kills builds in flight from that way.

6.9 Invalidation at the micro-op commit (FixCommitKill)
-------------------------------------------------------

With deferred fill off, block A misses on line X and is served from the
beats, and X is filled into the way at c7. Block B hits X at F2 at c9, and its
build entry is written at c10, when A commits. At c11 B commits and a snoop
of X is accepted. The snoop clears the build entries and
micro-op lines it sees, and B's build entry is written into the micro-op cache
at the same edge (P5). Fix: the commit write is cancelled when its source way
is invalidated or evicted at that edge.

6.10 Weakness shown by reasoning
--------------------------------

A block that finds no free miss entry at F2 and waits there would keep the
data it read at F1. If a fill of its line lands while it waits, the repeated
tag check hits, and the block is served the data of the line that was in the
way at F1 (P3). The pipeline model has no path that fills the line while F2
waits, because it has no prefetch, so the case did not fail there
(``FixReplay`` false passes). The rule of section 5 refetches such a block
from F0.

7 Left Out
==========

The following parts of the protocol are not covered by either model:

* The ITLB, the page walker and the rule that sfence.vma discards a pending
  walk's response. The rule was read but not model-checked.
* Prefetch, errors and the domain switch in the pipeline model, which are
  covered at message level only.
* A stall of F2 from aligner back-pressure, and any repeat of the tag check it
  would need.
* Port conflicts on the fill-buffer macro between a fetch read and a write
  into the cache. The pipeline model reads the buffer as flops.
* In-order delivery to the aligner, which the FTQ ordering proof covers. The
  message model lets each fetch hold its window until commit.
* More than one way or set, more than one memory write a run, and more than
  one decode stage before the build buffer. The hazards above need only one
  of each.
* The cross-line build rule, in which a micro-op line also records the way of
  the next line.
* Snoops held on the handshake in the pipeline model. The message model lets
  a snoop wait for any number of steps.
* The user set of a buffered line and its staging for the cache. Both models
  write a committed line into the cache in one step, where the RTL reads it
  out of the buffer RAM into a staging register, passes it to a ready
  register and installs it in the three steps of a miss install.

The RTL departs from the models in the points below, which the models
therefore do not check:

* A commit removes its block from the user set of a pending miss entry, as in
  the models, but also marks the entry for the cache. The line is then
  buffered with the mark and installed, where the models drop it. Without the
  mark a block that ran on the first beat and committed before the second
  would leave its line out of the cache on every pass.
* A line that returns while the same line is already buffered is not written
  again. The buffered copy takes its users.
* A full buffer drops its oldest line, but never the two lines being staged
  for the cache.
* The pipeline model invalidates in the cycle of the lookup. In the RTL the
  tags are read in F0 and the hit is reported in F2, so an invalidation of
  the way reported in F0 or F1 turns the report into a miss, and only one in
  the F2 cycle is matched by the micro-op cache (case 6.8).
* The flush keeps the restart block and its users, as the FTQ keeps its
  entry. The models squash whole fetches.
* A squash or commit takes effect in the RTL one cycle after it is
  presented, so the user set copied at a last beat is the one after the
  squash or commit of the cycle before (case 6.6 with that offset). The
  entry written in that cycle is cleaned by the same late mask.
