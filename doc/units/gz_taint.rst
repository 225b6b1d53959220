===================
gz_taint: Taint Map
===================

1 Design
========

gz_taint is stage T, between the merge stage and the guard. It keeps one
taint bit for every integer and floating-point register, computes the taint of
each micro-op's result as a bundle of up to eight micro-ops passes, and writes
it into ``uop.taint``. The map is restored exactly at the position of every
back-end redirect from a checkpoint of the map at the start of each FTQ entry
and a log of the destinations written in that entry. After a mistaint it
sets ``uop.taint`` on the first micro-op of the FTQ entry that the redirect
opens, which is the replayed load (section 6).

The stage is one register deep. The taints
are computed from the input bundle in the cycle the bundle is taken and are
stored with it in the output register. In the next cycle (the record cycle)
the bundle's destinations are folded into the map register, and the checkpoint
and the log are written, all from the output register. A bundle taken in the
record cycle reads the map with the previous bundle already folded in, and the
fold depends on registers only, so the path from the input bundle ends in the
output register.

The merge stage drives ``bundle_i`` from its output register and does not
filter it by a kill of the same cycle. The stage therefore drops every lane
of ``bundle_i`` whose FTQ entry ``kill_i`` covers when it takes the bundle,
and a bundle whose lanes are all covered is not loaded. The covered lanes are
the youngest of the bundle, so no kept lane has read their results. Micro-ops
already in the output register are never covered by a kill, and the top level
asserts that no kill covers a micro-op that has passed the stage
(``a_no_kill_past_taint`` in gz_ifu).

2 Ports and Parameters
======================

The ports are listed in the following table. The types are those of
``gz_pkg`` and are module type parameters (``bundle_t``, ``restart_t``,
``policy_t``, ``kill_t``).

.. list-table:: Ports of gz_taint.
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``flush_i``
     - in
     - logic
     - back-end redirect in this cycle, equal to ``restart_i.valid``
   * - ``kill_i``
     - in
     - ``gz_kill_t``
     - front-end kill in this cycle; the lanes of ``bundle_i`` that it covers
       are dropped
   * - ``restart_i``
     - in
     - ``gz_restart_t``
     - position, ``survive``, trap, privileges and target of the redirect
   * - ``policy_i``
     - in
     - ``gz_policy_t``
     - ``taint_trap_args`` and ``taint_arg_mask`` are read
   * - ``ftq_head_i``
     - in
     - ``gz_ftq_idx_t``
     - oldest FTQ entry, and every entry it passes is freed
   * - ``bundle_i``, ``bundle_ready_o``
     - in, out
     - ``gz_bundle_t``
     - micro-ops from the merge stage and the stage's ready
   * - ``bundle_o``, ``bundle_ready_i``
     - out, in
     - ``gz_bundle_t``
     - micro-ops with their result taints, to the guard
   * - ``rs1_taint_o``
     - out
     - logic x 8
     - bit n is the taint of the ``rs1`` register that lane n of ``bundle_o``
       reads, after every older lane's result, for the fence guard

The parameters are listed in the following table. ``RegCount`` and ``Offsets``
are reduced only by the proof harness.

.. list-table:: Parameters of gz_taint.
   :header-rows: 1
   :widths: 22 18 60

   * - Parameter
     - Default
     - Meaning
   * - ``Cfg``
     - ``GzCfg``
     - ``FtqEntries`` (checkpoints) and ``DeliverWidth`` (lanes) are used
   * - ``RegCount``
     - 32
     - registers in each register file
   * - ``Offsets``
     - 32
     - halfword offsets logged for each FTQ entry

3 Propagation
=============

A register operand is tracked when it is valid and is not ``x0``. A micro-op's
result is tainted when the micro-op is the replayed load of section 6, or
when any tracked source is tainted and the operation is not ``lui``,
``auipc``, the fused ``lui`` and ``addi``, ``jal``, ``jalr`` or the fused
``auipc`` and ``jalr``. The value of ``uop.taint`` that arrives from the merge
stage is ignored. A tracked destination takes the result's taint, and ``x0``
is never tainted. Every valid lane gets ``uop.taint`` set to its result's
taint, stores and branches included, so a replayed load into ``x0`` carries
its mark while the map keeps ``x0`` clean.

Within a bundle each lane sees the results of the older lanes. For every source
of every lane the nearest older lane that writes the same register is found
from the register numbers alone. A source with no such lane reads the map. The
lane's own term is its entry taint, or its map reads when the operation can be
tainted. The edges to the older lanes whose results it reads form a graph,
which is closed in three squaring steps for eight lanes. A lane's taint is its
own term or the own term of any lane it reaches. The compares, the map reads
and the closure run side by side, so no lane waits on a ripple through the
older lanes. The map after the bundle takes, for each register, the taint of
the youngest lane that writes it.

The taint of each lane's ``rs1`` is computed in the same pass. It is the map
bit when no older lane writes the register, and otherwise the result taint of
the nearest older writer. It is registered beside the bundle, so the guard
reads it with the bundle and keeps no map of its own.

4 Checkpoints and Log
=====================

The state is listed in the following table. It is held in flip-flops because
up to eight lanes write the log in one cycle and a restore reads a whole entry
at once.

.. list-table:: State of gz_taint.
   :header-rows: 1
   :widths: 24 20 56

   * - State
     - Size
     - Contents
   * - map
     - 64 bits
     - taint of x0 to x31 and f0 to f31 before the bundle in the output
       register while it is recorded, bit 0 held clear
   * - checkpoint
     - 24 x 64 bits
     - map before the first micro-op of each FTQ entry
   * - log
     - 24 x 32 x 8 bits
     - valid, destination and result taint at each halfword offset
   * - entry valid
     - 24 bits
     - the entry holds a checkpoint and is not freed
   * - carry
     - 1 + 10 + 1 + 32 bits
     - argument bits of the last redirect, its position and survive flag
   * - replay flag
     - 24 bits
     - the entry whose first micro-op is a replayed load (section 6)

A micro-op opens an entry when its FTQ index differs from that of the micro-op
before it, and the first micro-op after every redirect opens one, because the
new path always starts in the next entry. Opening an entry writes its
checkpoint with the map before that lane and clears its log. Each micro-op with
a tracked destination then writes the log cell at its offset. These writes
happen in the cycle after the bundle is taken (the record cycle), from the
output register and the map register, which still holds the map before the
bundle. A bundle that is flushed in its record cycle is still logged and
folded, which keeps the flush off the enables of the log. Its cells lie past
the redirect position, the entries it opens are opened again by the new path
before any redirect can name them, and the restore overwrites the map.

An entry is freed when ``ftq_head_i`` moves past it. The freed bit only makes
a redirect into an entry without a checkpoint recognizable.

5 Restore
=========

A redirect is acted on in two cycles. In the cycle ``flush_i`` is asserted the
checkpoint of ``restart_i.pos.ftq_idx`` and its log are read. The log cells
younger than the position, and the position itself unless it survives, are
dropped, and the result is registered. In the next cycle the remaining log is
applied in offset order over the checkpoint, each register taking the taint of
its youngest logged writer. The restored map is written on the edge that ends
this cycle, and ``bundle_ready_o`` is low during the cycle, so the first
micro-op of the new path sees the restored map. The guard and the queue are
empty after a back-end redirect anyway, so the stall costs nothing.

When ``restart_i.trap`` is set, ``restart_i.priv`` is above
``restart_i.prev_priv`` and ``taint_trap_args`` is set, the integer registers
selected by ``taint_arg_mask`` (bits 31 to 1) are also tainted in the restored
map. The policy is sampled in the cycle of the redirect.

A redirect into an entry without a checkpoint keeps the map. Only the first
trap after reset does this, and its position is not meaningful.

An interrupt taken while the back end holds no micro-op names the youngest
committed micro-op and survives. When a trap was taken just after that
micro-op, the interrupt names a position before the trap, although the next
micro-op is still the first of the trap target and must see the trap's
argument taint. The stage therefore keeps the argument bits added by the last
redirect with its position (the carry). A surviving trap at an older position,
or at the same position when the carry's redirect survived, adds the carried
bits again. Every redirect replaces the carry, and the carry is dropped when
the FTQ head passes its entry, after which no redirect can name an older
position.

A redirect in the cycle after another one starts a new restore, which replaces
the first one on the following edge. A mistaint that wins over a younger
mispredict in the same cycle reaches the stage as a single redirect at the
load, so its restore is exact.

The log must hold every micro-op that a redirect can name. A micro-op is logged
one cycle after it is taken, and the back end names only micro-ops it has
received, which leave the guard and the queue at least two cycles after the
stage. This holds for every build of the pipeline in which the guard and the
queue register their outputs.

6 Replay After a Mistaint
=========================

A mistaint is a redirect at the load, which does not survive. The load's
entry is cut before it, and the new path starts at the load in the next
entry, so the first micro-op that the stage takes in that entry is the load.
In the cycle of a mistaint the stage sets the replay flag of the entry after
``restart_i.pos.ftq_idx``. The first lane of a bundle in a flagged entry gets
``uop.taint`` set, whatever its operation and destination, and a bundle that
takes a live lane of the entry clears the flag. A lane that a kill covers
neither uses nor clears it.

Every redirect clears all flags before a mistaint sets its own. The back end
names only micro-ops it has received, and these are older than the first
micro-op of a flagged entry, so the redirect has removed that entry. A load
fetched again after such a redirect carries the taint of its sources and may
be reported and replayed again, because the redirect has made progress. At
most one entry is flagged at a time. A mistaint that wins over a younger
mispredict in the same cycle reaches the stage as one redirect with
``restart_i.mistaint`` set and flags its entry as usual.

Two events that end an entry's life elsewhere keep its flag, as the
following table lists.

.. list-table:: Events that keep the replay flag.
   :header-rows: 1
   :widths: 28 72

   * - Event
     - Reason
   * - front-end kill of the entry
     - after a mistaint only a refetch (an override or a rewind) covers the
       flagged entry, and it fetches the entry again from the load. The
       corrections of decode and the micro-op cache keep their own block
   * - ``ftq_head_i`` passing the entry
     - when the FTQ is full and the load lies in the youngest entry, the
       next entry is the oldest one. The new path waits at P0 until the head
       frees it, so the flag is set before that free

The flag is kept in the stage rather than in the FTQ, because the stage
sees every redirect and every taken micro-op, and a refetch reads the block
again from the FTQ without the flag of the first fetch. The value of
``uop.taint`` that reaches the stage is ignored (section 3).

7 Timing
========

The path from the input bundle runs through the operand compares and the
dependency closure into the taint bits of the output register, and ends in
registers only. The output register's data bits ignore ``flush_i``, which would
otherwise reach some 3,300 enables late in the cycle, and only its valid bit
and the record flag drop a flushed bundle. The kill reaches only the valid
bits, the record flag and the write bits of the fold. The replay flag of each
lane is selected by the lane's FTQ index beside the operand compares, and
joins the lane taints as an entry taint.

The fold and the maps before each lane for the checkpoints take, for every
register, the youngest writer among the lanes concerned, found side by side,
because a chain of one multiplexer a lane would put eight loaded stages on
the paths from the output register to ``rs1_taint_q`` and to the
checkpoints. The write bits of the fold are registered with the bundle.

The synthesis and layout figures of the unit are given in the Gazipur-IFU
Implementation, sections 5.7 and 6.4.

8 Assertions
============

The assertions are listed in the following table.

.. list-table:: Assertions of gz_taint.
   :header-rows: 1
   :widths: 36 64

   * - Assertion
     - Statement
   * - ``a_held_until_taken``
     - a presented output bundle is held until it is taken
   * - ``a_flush_is_restart``
     - ``flush_i`` equals ``restart_i.valid``
   * - ``a_lanes_packed``
     - a taken bundle fills its lanes from lane 0
   * - ``a_x0_clean``
     - the map never holds ``x0`` tainted
   * - ``a_one_start_per_entry``
     - no entry is opened twice in one bundle
   * - ``a_one_writer_per_cell``
     - no two lanes write the same log cell
   * - ``a_restart_names_live_entry``
     - once any entry is valid, a redirect names an entry with a checkpoint
   * - ``a_one_forced_entry``
     - at most one entry holds the replay flag

9 Verification
==============

9.1 Unit tests
--------------

The testbench ``dv/taint/tb_gz_taint.sv`` drives random micro-op streams in
blocks of 1 to 12 micro-ops, each block in its own FTQ entry, with random
operands over a few registers so that chains form inside bundles. Its model
applies the rules of section 3 one micro-op at a time and keeps the map before
and after every micro-op that has been delivered. A redirect picks a delivered
micro-op at random, and the model takes the stored map (after it when it
survives, before it otherwise) with the trap arguments added. The bench checks
the position, operation and taint of every delivered lane and, in every cycle
outside a restore, compares the stage's map with the model's map, and it
checks ``rs1_taint_o`` of every delivered lane against the model's map before
that micro-op. After a trap with argument taint, half of the time the next
redirect is a surviving trap at the delivered micro-op just before it, as an
interrupt taken with nothing held would be. The tests are listed in the
following table and run with ``make test``.

.. list-table:: Tests of gz_taint.
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``taint_random_seed1``
     - random traffic, 8 registers in use, redirects of every kind
   * - ``taint_random_seed2``
     - as above with 4 registers, so most lanes depend on older lanes
   * - ``taint_backpressure``
     - guard ready in 30% of cycles
   * - ``taint_restart_heavy``
     - a redirect in 15% of cycles, half of them followed by an older one in
       the next cycle
   * - ``taint_reset``
     - reset in traffic, then the first trap or a bundle in the first cycle
   * - ``taint_wide_regs``
     - all 32 registers of each file in use, fast commit
   * - ``taint_kill``
     - a kill in 15% of cycles, from a block boundary of the input bundle
       (lane 0 included) or covering no lane, with the guard ready in 60% of
       cycles
   * - ``taint_replay``
     - a redirect in 6% of cycles, and after 70% of mistaints an older
       redirect of a random kind in the next cycle, before the replayed load
       reaches the stage. Loads at replayed addresses recur in 8% of
       micro-ops
   * - ``taint_replay_kill``
     - as ``taint_replay`` with kills as in ``taint_kill``, so that replayed
       loads are killed and fetched again
   * - ``taint_mistaint_x0``
     - as ``taint_replay``, with half of the replayed loads and of the loads
       at replayed addresses writing ``x0``. Half of the redirects are
       mistaints of a delivered ``ld x0`` whose taint is clear, as the back
       end reports one from an untrusted address, and its replay is the same
       ``ld x0``
   * - ``taint_mistaint_full``
     - the FTQ may fill all 24 entries, commit is slow, and half of the
       redirects name a micro-op in the entry before the head, so that the
       replay opens the oldest entry. That block reaches the stage 1 to 6
       cycles after the head frees the entry
   * - ``taint_props_seed1``, ``taint_props_reset``
     - the proof harness of section 9.2 with random choices and the
       properties as concurrent assertions, without and with reset in traffic

Redirect kinds are drawn among mispredict (surviving), mistaint (followed by
the replayed load), exception, interrupt (surviving or not) and ``xret``,
with random privileges. The policy changes every 200 cycles on average. The
bench sets ``uop.taint`` on one input micro-op in eight at random, which the
stage must ignore. A test fails when it reaches no redirect, replayed load,
ignored entry taint, tainted result, tainted address register or carried
argument taint.

The model keeps its own replay flags by the rule of section 6, from the
redirects and the micro-ops taken live. ``taint_replay`` and
``taint_replay_kill`` fail when no flag is dropped by a later redirect of
each kind (mispredict, mistaint, trap, interrupt, ``xret``), and
``taint_replay_kill`` also when no killed replay is fetched again.
``taint_mistaint_x0`` fails when no replayed load into ``x0`` is delivered,
and ``taint_mistaint_full`` when no replayed load opens the oldest entry of a
full FTQ. In the bench's terms, a mispredict is a surviving redirect at any
delivered micro-op.

A copy of the stage without the carry fails ``taint_random_seed1`` on the map
compare, and a copy whose ``rs1_taint_o`` ignores older lanes fails it on the
address-register compare. A copy that keeps the lanes a kill covers fails
``taint_kill`` on the map compare. Four copies of the replay flag fail as
follows. One that clears the flag on a kill of its entry fails
``taint_replay_kill`` on the taint of a refetched load, and one that clears
it when the head passes its entry fails ``taint_mistaint_full`` on the map
compare. One that marks only loads with a tracked destination fails
``taint_mistaint_x0`` on the taint of a replayed ``ld x0``, and one whose
flags outlive a redirect fails ``taint_replay`` on the map compare.

Every test also checks that no kill covers an FTQ entry that the stage has
taken since the last redirect, until the FTQ head passes it. This is the
bench's half of the rule of section 1, and the tests with kills fail when no
kill is checked against a taken entry.

In ``taint_kill`` the bench removes the covered lanes of a bundle that waits,
as the merge stage does at the edge, and a test with kills fails when it
reaches no killed lane, no kill from lane 0 or no kill that covers nothing.

9.2 Formal proof
----------------

``formal/gz_taint.sby`` checks the stage at 4 FTQ entries and 2 lanes against
``formal/gz_taint_model.sv``, which turns free choices into a legal stream and
stores the whole map before and after every position. The model keeps the
replay flag of section 6, so ``p_taint_0`` and ``p_taint_1`` include the
replay, and ``uop.taint`` enters as a free choice. The harness holds
``kill_i`` low, so the kill is checked by ``taint_kill`` alone. Redirects
name only delivered micro-ops that are still live, the FTQ never holds more
than 3 entries, so the full FTQ is checked by ``taint_mistaint_full`` alone,
and reset may come in any cycle. The properties are listed in the following
table.

.. list-table:: Properties of the taint proof.
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``p_restore``
     - from the second cycle after a redirect on, the map equals the model's
       map at the redirect position (after it when it survives), with the trap
       arguments added, and the carried ones when a surviving trap names a
       position before the last redirect (section 5)
   * - ``p_valid``, ``p_pos_0``, ``p_pos_1``
     - the stage delivers exactly the micro-ops the model expects, in order
   * - ``p_taint_0``, ``p_taint_1``
     - every delivered micro-op carries the model's serial taint

The jobs of ``make formal`` are listed in the following table, with the
results of one run of each.

.. list-table:: Jobs of the taint proof.
   :header-rows: 1
   :widths: 24 30 46

   * - Job
     - Size and engine
     - Result
   * - ``taint_bmc``
     - 4 registers, 4 offsets, abc bmc3, depth 8
     - no counterexample
   * - ``taint_bmc_small``
     - 2 registers, 2 offsets, abc bmc3, depth 12
     - no counterexample
   * - ``taint_prove_small``
     - 2 registers, 2 offsets, abc pdr
     - every property proved, unbounded, in 1,122 s of wall-clock time
       beside other jobs, against the limit of 1,800 s
   * - ``taint_cover``
     - 4 registers, 4 offsets, smtbmc yices, depth 12
     - all 8 reach points hit, the carry and a replay flag dropped by a
       later redirect (``c_replay_dropped``) by step 4, a replayed load
       (``c_replay_forced``) and a replayed load into ``x0``
       (``c_replay_x0``) by step 5

The small size keeps every register class (``x0``, one integer register, two
floating-point registers) and two offsets in each of the four entries, so the
unbounded proof covers redirects at both offsets, with and without
``survive``, across entry reuse and reset. At the full size the bounded check
slows by a factor of about ten from depth 7 to depth 8, so deeper bounds were
not run there. An unbounded run (abc pdr) at the full size ended undecided at
its 50-minute limit, so it is not a job.

A copy of the stage that drops the surviving position from the restore gives
a counterexample on ``p_restore`` at step 5, and a copy without the dependency
edges gives one on ``p_taint_1`` at step 2. A copy without the carry gives one
on ``p_restore`` at step 6 in ``taint_bmc_small``. These three copies were
run against the stage of an earlier build, which kept replay slots, and not
against the current stage. A copy
that never sets the replay flag gives counterexamples on ``p_restore``,
``p_taint_0`` and ``p_taint_1`` at step 6 in ``taint_bmc_small``.
