==========================
gz_nextpc: Next-PC and FTQ
==========================

1 Design
========

gz_nextpc selects the next fetch block at P0, writes it into the fetch target
queue (FTQ) and hands the oldest unfetched block to gz_ifetch. It also takes
every redirect of the unit: the trap port, both resolution lanes, the load
classification port and decode corrections from gz_align. The unit is made of
three modules.

.. list-table:: Modules of gz_nextpc.
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``gz_nextpc``
     - P0 next-PC select, restart select, commit register, fetch request
       bypass, global outputs
   * - ``gz_redirect_arb``
     - age compare of the back-end sources and the register that holds the
       winner and the resolution outcomes for one cycle
   * - ``gz_ftq``
     - 24 entries in flops, head, fetch and tail pointers, truncation, outcome
       records and the training read

In this build no predictor is present. Every block starts at the P0 PC and
runs to the end of its 64-byte line, so ``end_offset`` is 31, ``taken`` is 0,
``cfi`` is ``CfiNone``, ``crosses`` is 0 and ``next_pc`` is the line base plus
64. The predictor fields of each entry are written with the defaults of
section 4.

2 Ports
=======

The ports are listed in the following table. All types are those of
``gz_pkg`` and are also module type parameters.

.. list-table:: Ports of gz_nextpc.
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``trap_i``
     - in
     - ``gz_trap_t``
     - trap redirect, accepted in every cycle out of reset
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
     - decode correction, registered in gz_align, valid for one cycle
   * - ``fetch_req_o``
     - out
     - ``gz_fetch_req_t``
     - next block for gz_ifetch
   * - ``fetch_req_ready_i``
     - in
     - logic
     - gz_ifetch takes the block
   * - ``flush_o``
     - out
     - logic
     - a back-end redirect is acted on in this cycle
   * - ``kill_o``
     - out
     - ``gz_kill_t``
     - a decode correction is acted on in this cycle (``all`` is 1), one
       cycle after ``dec_corr_i``
   * - ``ftq_head_o``
     - out
     - ``gz_ftq_idx_t``
     - oldest allocated entry
   * - ``inval_o``
     - out
     - ``gz_inval_t``
     - fence.i or sfence.vma, asserted in the flush cycle only
   * - ``priv_o``
     - out
     - ``gz_priv_e``
     - privilege of the path being fetched

3 Normal Operation
==================

3.1 Allocation and fetch
------------------------

Each cycle in which the FTQ is not full, P0 builds one block from its PC and
writes it at the tail. The FTQ is full when 24 entries are allocated, and an
entry freed in a cycle can be allocated from the next cycle on. A full FTQ
stalls P0 but never fetch.

Fetch reads the oldest unfetched entry. When no entry is unfetched, the block
that P0 writes in the cycle is also presented on ``fetch_req_o`` in that cycle,
so an empty FTQ adds no cycle. A presented block stays unchanged until it is
taken, unless a redirect or decode correction is acted on.

3.2 Commit and freeing
----------------------

``commit_i`` is registered on every edge (reset value 0). In the next cycle,
when the head entry is strictly older than the registered index, the training
sequencer reads it and it is freed at the end of that cycle. One entry is freed
a cycle. An entry named by ``commit_i`` in cycle c is therefore freed no
earlier than at the end of cycle c + 1, and the n-th entry before it at the end
of cycle c + n.

The training read presents the head entry (block, metadata, outcome records
and the cut flag of section 5.1) for one cycle. In this build it has no
consumer.

3.3 Start after reset
---------------------

After reset nothing is fetched until the first trap-port transfer. Its
position and ``survive`` are ignored, and its block is written into entry 0
and presented in the flush cycle with the trap's PC and privilege. Until then
the other back-end ports and ``dec_corr_i`` are ignored.

4 FTQ Entry
===========

An entry holds the fields listed in the following table. The block fields are
stored in the layout of ``gz_fetch_req_t``.

.. list-table:: FTQ entry fields.
   :header-rows: 1
   :widths: 24 12 64

   * - Field
     - Bits
     - Meaning and value in this build
   * - block
     - 141
     - start PC, end offset, taken, cfi, crosses, predicted next PC,
       privilege, force_taint and the redirect flag, as fetched
   * - ``cond[1:0]``
     - 2 x 7
     - conditional slot: valid, offset, predicted direction; 0
   * - ``tage[1:0]``
     - 2 x 12
     - TAGE metadata of each slot; 0
   * - ``btb``
     - 8
     - BTB hit and way; 0
   * - ``ind``
     - 12
     - indirect predictor metadata; 0
   * - ``ghist``
     - 128
     - global history before the block; 0
   * - ``phist``
     - 16
     - path history before the block; 0
   * - ``ras``
     - 77
     - RAS checkpoint: privilege, top pointer (5), count (6), top entry (64);
       privilege of the block, the rest 0
   * - ``ind_start``
     - 1
     - the block start was predicted for an indirect jump; 0
   * - ``ras_underflow``
     - 1
     - the block was predicted with an empty RAS; 0
   * - records
     - 3 x 74
     - resolution outcomes (offset, kind, taken, mispredict, target) with a
       used bit each
   * - cut
     - 1
     - the instruction at ``end_offset`` is not part of the block

The metadata and record layouts are typedefs of ``gz_nextpc`` and are passed to
``gz_ftq`` as type parameters, which stores them without looking into them.

5 Redirects
===========

5.1 Truncation
--------------

A redirect names a position (FTQ index, halfword offset). The entry at that
index is kept, every younger entry is freed, and the new block is written into
the next entry. With ``survive`` the instruction at the position stays the last
of its entry. Without it the entry is cut before the position and may be left
empty, and its cut flag is set. In both cases the entry's ``end_offset``
becomes the position's offset and its ``next_pc`` the redirect target. For a
resolution the kind and outcome of the branch are also written, and for a
decode correction its ``cfi``.

The PC of a position is the line address of the entry's start PC with the
offset at bits 5:1.

5.2 Back-end redirects
----------------------

The back-end sources are arbitrated on the accepting edge (c0), and the winner
is acted on in the next cycle (c1). The oldest position wins, with age taken as
the index distance from ``ftq_head_o`` in c0 and then the offset. At one
position the trap wins, then the mistaint, then resolution lane 0, then lane 1.
A source that loses is dropped, and a trap that loses also drops its
invalidation.

.. list-table:: Back-end redirect sources.
   :header-rows: 1
   :widths: 20 14 30 36

   * - Source
     - Survives
     - New block PC
     - Privilege
   * - trap
     - ``survive``
     - ``target``
     - ``priv``
   * - mistaint
     - no
     - PC of the load, with ``force_taint`` set
     - that of the load's entry
   * - resolution lane
     - yes
     - ``target`` (the correct next PC)
     - that of the branch's entry

In c1 ``flush_o`` is asserted, the entry is truncated, and the new block is
written into the FTQ and presented on ``fetch_req_o`` with ``redirect`` set.
``inval_o`` carries the fence.i or sfence.vma of a winning trap in c1 and is
zero in every other cycle. A resolution lane without ``mispredict`` records its
outcome in c1, unless an older redirect won in the same cycle. A commit
accepted in c0 also takes effect in c1.

5.3 Decode corrections
----------------------

A decode correction presented in cycle c0 is registered and acted on in c1.
The corrected instruction survives, ``kill_o`` is asserted with ``all`` set in
c1, and the new block at ``next_pc`` is presented in c1 with ``redirect``
set. The register keeps ``dec_corr_i`` off the path to ``fetch_req_o``, and
the unit keeps no combinational path from an input port to an output port. A
back-end redirect still drives P0 and ``fetch_req_o`` in the cycle after it
is accepted.

A correction is dropped in the following cases:

- c0 is a flush cycle.
- c0 is the cycle in which an earlier correction is acted on, because the
  aligner's output in that cycle lies behind the corrected instruction and is
  removed by the kill.
- c1 is a flush cycle, because the back-end redirect acted on in c1 wins.

The aligner drops its windows from its own correction until the kill, so the
later kill costs one cycle of the new path and needs no change there. The RAS
action and link are not used in this build.

5.4 Full FTQ
------------

When a redirect names the youngest entry of a full FTQ, truncation frees
nothing. The flush or kill is still asserted in its cycle, but the new block
waits at P0 with its ``redirect`` and ``force_taint`` flags until commit frees
the head entry, and is then written into that entry and presented. Because an
entry freed in a cycle is allocated from the next cycle on, the block is
presented no earlier than two cycles after the commit index that frees the
head is presented.

5.5 FTQ reads and timing
------------------------

Every read of an FTQ array (fetch, training, mistaint line, restart
privilege, outcome record flags) is an AND-OR select over the 24 entries, so
an index of 24 to 31 reads zero and not an undefined value. The mistaint line
is read in c0 from the index on ``mistaint_i``. Its path into the registered
redirect target has a slack of +462.5 ps in ``make synth-gz_nextpc``, so it
is left in c0.

``make synth-gz_nextpc`` reports a worst slack of +241.5 ps at the ASAP7 slow
corner (it was +88.9 ps on the path from ``dec_corr_i`` to ``fetch_req_o``).
The worst path now runs from the registered redirect valid through the
restart select into the truncated FTQ entry.

6 Assertions
============

The concurrent assertions of the unit are listed in the following table. They
are left out of synthesis.

.. list-table:: Assertions of gz_nextpc.
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``a_pointer_order``
     - head, fetch and tail agree with the allocated and unfetched counts,
       so head <= fetch <= tail in age
   * - ``a_count_in_range``
     - at most 24 entries allocated, unfetched entries no more than allocated
   * - ``a_no_alloc_when_full``
     - no allocation into a full FTQ
   * - ``a_take_needs_entry``
     - fetch takes only an existing block
   * - ``a_restart_in_range``
     - a redirect or correction names a fetched entry
   * - ``a_commit_in_range``
     - the commit index names an allocated entry
   * - ``a_one_winner``, ``a_one_restart_source``
     - one redirect source is acted on per cycle
   * - ``a_winner_when_requested``
     - a valid back-end request always produces a winner
   * - ``a_correction_next_cycle``
     - a registered correction is acted on in the next cycle unless a
       redirect is acted on
   * - ``a_fetch_held``
     - a fetch request is held until taken unless a restart is acted on
   * - ``a_no_fetch_before_start``
     - nothing is fetched before the first trap

7 Verification
==============

The testbench ``dv/nextpc`` drives gz_nextpc alone with a fetch sink of random
readiness and a back-end model. Its FTQ model keeps the fetched blocks in
order, picks the expected winner of each cycle by list order and offset,
frees entries on the commit timing of section 3.2, and checks every presented
fetch request field by field, ``flush_o``, ``kill_o``, ``inval_o`` and
``ftq_head_o``. It also checks that P0 stalls exactly when 24 entries are in
use. The back-end model reports only on blocks fetched at least 6 cycles
earlier and at or after its commit block, and raises decode corrections on
blocks fetched 2 to 4 cycles earlier. It also presents stale corrections in
flush cycles, which must be ignored. The model acts on a correction one cycle
after it is presented and drops it by the rules of section 5.3, and the log
counts corrections overtaken by a redirect and dropped on arrival.

The tests are listed in the following table and run with ``make test``.

.. list-table:: Tests of gz_nextpc.
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Case
   * - ``nextpc_dr2_full_ftq_redirect``
     - FTQ filled behind a held commit, mispredict in the youngest entry, the
       new block must wait for the free and take the freed entry
   * - ``nextpc_two_lane_mispredict``
     - both lanes mispredict in one cycle, in either lane order and within one
       entry
   * - ``nextpc_mistaint_vs_mispredict``
     - mistaint with a mispredict at the same or a younger position, the
       mistaint must win every time
   * - ``nextpc_redirect_commit_same_cycle``
     - redirect and commit in one cycle, with the FTQ full and not full
   * - ``nextpc_trap_first_cycle``
     - first trap in the first cycle after reset
   * - ``nextpc_reset_mid_traffic``
     - reset asserted under random traffic, then restart
   * - ``nextpc_soak_seed1`` to ``seed3``
     - random redirects, corrections, commits and backpressure, 20,000
       cycles each
   * - ``nextpc_soak_slow_commit``
     - random traffic with a slow commit, so the FTQ is often full when
       redirects arrive

Every training read is checked against the testbench's own model of the
block, its cut and its outcome records. Not covered: training data consumers,
predictor metadata and the ``crosses`` flag of a cut entry.
