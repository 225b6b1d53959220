===============================
gz_guard: Fence Guard, Stage G
===============================

1 Design
========

gz_guard sits between the taint map (stage T) and the micro-op queue (stage
Q). When the policy of the current privilege asks for fences, it places a
fence micro-op before every load whose address register is tainted and before
every jump through a tainted register. It also holds a block entered through a
predicted jump that does not start with a landing pad. Bundles leave the unit
from one output register of 8 lanes, filled from lane 0.

A group without a new fence goes from the input to the output register in one
cycle, with the lanes behind a failed landing-pad check removed. A group that
needs a fence is taken into a stage register and expanded in the next cycle.
A group of 8 micro-ops with fences fills up to 16 slots, and slots 8 to 15 go
out from the same stage register one cycle later. No later group is taken
while a group is staged, so nothing is lost or reordered.

2 Ports
=======

The ports are listed in the following table. The types are those of
``gz_pkg`` and are also module type parameters.

.. list-table:: Ports of gz_guard.
   :header-rows: 1
   :widths: 22 8 24 46

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``flush_i``
     - in
     - logic
     - back-end redirect acted on in this cycle
   * - ``restart_i``
     - in
     - ``gz_restart_t``
     - the redirect, read for its new privilege
   * - ``policy_i``
     - in
     - ``gz_policy_t``
     - fence kinds ``fence_u``, ``fence_s`` and ``fence_m``
   * - ``state_i``
     - in
     - ``gz_state_t``
     - landing-pad enables ``lpad_en_u``, ``lpad_en_s`` and ``lpad_en_m``
   * - ``resolve_i``
     - in
     - ``gz_resolve_t`` x 2
     - back-end resolutions, for the landing-pad release
   * - ``bundle_i``, ``bundle_ready_o``
     - in, out
     - ``gz_bundle_t``
     - micro-ops from the taint map and their ready
   * - ``rs1_taint_i``
     - in
     - logic x 8
     - bit n is the taint of the ``rs1`` register that lane n of
       ``bundle_i`` reads, after every older lane's result
   * - ``bundle_o``, ``bundle_ready_i``
     - out, in
     - ``gz_bundle_t``
     - micro-ops to the queue and its ready
   * - ``lpad_stall_o``
     - out
     - logic
     - a block is held, so gz_nextpc allocates no new block

``rs1_taint_i`` belongs to ``bundle_i`` and is read only when the bundle is
taken. gz_taint computes this value for each lane anyway and drives it from
its output register (``rs1_taint_o``), so the unit keeps no copy of the map.

``bundle_ready_o`` depends only on registers of the unit and on
``bundle_ready_i``. It is high while the unit is closed after a failed
landing-pad check, and the input is then dropped.

3 Fence Placement
=================

3.1 Rule
--------

The fence kind is taken from ``gzpolicy`` for the privilege of the micro-ops.
That privilege changes only at a back-end redirect, so it is tracked from
``restart_i.priv`` and is M after reset. When the kind is not off, a micro-op
wants a fence in the following cases:

- a load (``lb`` to ``lwu``, ``flw``, ``fld``, ``lr.w``, ``lr.d``) whose
  ``rs1`` is valid and tainted wants a fence of the policy kind;
- a ``jalr`` whose ``rs1`` is tainted wants a serializing fence.

An exception micro-op wants none. The fused ``auipc`` and ``jalr`` has no
valid ``rs1`` and never wants one.

The unit keeps the strength of the strongest fence wanted so far in the
current basic block (none, no-allocate or serializing). A wanted fence is
placed only when it is stronger than that strength, and the strength then
rises to it. A basic block ends after every ``jal``, ``jalr``, conditional
branch and fused ``auipc`` and ``jalr``, and at every flush.

The placed fence has the ``pos`` and ``pc`` of its micro-op, ``op``
``OpFenceNoAlloc`` or ``OpFenceSerial``, and every other field zero. It is
delivered in the slot just before its micro-op.

3.2 Redirects
-------------

Every back-end redirect starts a new basic block, so the block strength after
it is none wherever the redirect falls. The unit therefore clears the
strength at each flush and keeps no checkpoint for each FTQ entry. A fence
belongs to the position of its micro-op, so a redirect that removes the
micro-op removes the fence with it, and a replay places it again.

A load replayed after a mistaint reaches the unit with ``taint`` set. Any
back-end redirect before the replayed load is delivered drops that mark, and
the load fetched again then carries the taint of its sources (gz_taint,
section 6). Loads and jumps whose address register the replayed load feeds
are fenced on the replayed path as well, and the unit needs no state of its
own for the replay.

3.3 Policy timing
-----------------

The fence kind and the landing-pad enable of the current privilege are
registered, so a change on ``policy_i`` or ``state_i`` is seen one cycle
later, and both read as off in the first cycle after reset. A policy write is
followed by a refetch, and so is a change of the landing-pad enables, which
the back end cannot order otherwise (Interface Specification, section 5.3).
No micro-op of the path after the change therefore sees the old value.

4 Expansion
===========

The want of each lane is found in parallel, and each lane looks at the wants
of the older lanes of its own basic block and at the block strength carried
from the last group. A wanted fence raises the strength whether or not it is
placed, so the scan needs no placement result.

When no fence is placed, the group goes straight to the output register. When
a fence is placed, the group, its kept lanes and its fence lanes are taken
into the stage register. In the next cycle lane i goes to slot i plus the
number of fences in lanes 0 to i, and its fence to the slot before. Each lane
sums its own fences, and each slot compares only the lanes that can reach it.
A slot holds a lane or a fence, never both, so the two sources are ORed.

A fenced group reaches the output register one cycle later than a plain
one, and holds the input for one more cycle when it fills more than 8 slots.
Code without tainted loads and jumps never takes this path, so its throughput
with the policy on is that of the policy off.

5 Landing-Pad Check
===================

5.1 Check
---------

With landing pads enabled for the current privilege, a jump needs a landing
pad when it is a ``jalr`` (or fused ``auipc`` and ``jalr``) with
``pred_taken`` set whose jump register is not x1, x5 or x7. The jump register
of the fused pair is its ``rd``. The micro-op after such a jump, in the same
group or in the first lane of a later one, is checked. It passes when it is
``OpLpad`` with bits 1:0 of its ``pc`` clear or a fetch-fault micro-op, whose
fault has priority. Anything else, an illegal encoding and a landing pad off a
4-byte boundary included, fails the check. The alignment rule is that of
Zicfilp, and it keeps the tail of one instruction and the head of the next
from passing as a landing pad.

5.2 Hold and release
--------------------

The lanes older than a failed check are delivered as usual, with their
fences. The failing lane and every younger lane are dropped, and the unit is
closed. It asserts ``lpad_stall_o`` and drops every input until the next
flush.

The unit keeps the position of the jump and whether a resolution of that
position without a mispredict has been seen since the jump was taken. A
resolution that arrives while the target is still on its way is recorded in
this way, and the hold is released one cycle after the check. Otherwise the
release follows the resolution by one cycle. On release the held micro-op is
delivered alone, as an exception micro-op with ``exc_cause`` 18,
``exc_tval`` 2, the ``pos``, ``pc`` and ``taint`` of the held micro-op, and
every other field zero. The stall is then lowered, and the unit stays closed
until the redirect of the trap. A resolution with a mispredict is ignored,
since the flush that follows it clears the hold.

The jump position is loaded from the stage register one cycle after the jump
is taken, which keeps the landing-pad lanes off the input path. A resolution
in that cycle is ignored, which is safe because the jump has not yet left the
unit and cannot have been resolved.

6 Registers
===========

The state of the unit is listed in the following table. Control state is
reset, and the data registers are read only while their valid state is set.

.. list-table:: Registers of gz_guard.
   :header-rows: 1
   :widths: 28 12 60

   * - Register
     - Reset
     - Contents
   * - ``out_valid_q``, ``out_q``
     - 0, none
     - the output bundle
   * - ``stage_valid_q``, ``stage_upper_q``
     - 0, 0
     - a fenced group is staged, and its slots 8 to 15 are next
   * - ``stage_q``, ``stage_keep_q``, ``stage_fence_q``, ``stage_serial_q``
     - none
     - the last group taken, its kept lanes and its fence lanes and kinds
   * - ``priv_q``
     - M
     - privilege of the micro-ops
   * - ``fence_kind_q``, ``lpad_enabled_q``
     - off, 0
     - policy of that privilege, one cycle late
   * - ``block_noalloc_q``, ``block_serial_q``
     - 0, 0
     - strength of the current basic block
   * - ``jump_wait_q``, ``jump_pos_q``, ``jump_lane_q``
     - 0, none, 0
     - a jump waits for its target to be checked, its position, and the
       stage lane to load the position from
   * - ``jump_ok_q``
     - 0
     - that jump resolved without a mispredict
   * - ``hold_valid_q``, ``cut_lane_q``
     - 0, 0
     - a held micro-op waits for release, and its stage lane
   * - ``closed_q``
     - 0
     - input is dropped until the next flush

7 Timing
========

``make synth-gz_guard`` meets the 2,500 ps clock at the ASAP7 slow corner,
with the figures of the Gazipur-IFU Implementation, section 5.7. Fenced
groups are staged because counting fences and steering lanes in the same
cycle as the classification misses the clock by 140 to 245 ps in
synthesis.

8 Assertions
============

The concurrent assertions of the unit are listed in the following table.

.. list-table:: Assertions of gz_guard.
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - ``a_held_until_taken``
     - a presented bundle is unchanged until taken unless flushed
   * - ``a_input_packed``, ``a_output_packed``
     - valid lanes are filled from lane 0 without gaps
   * - ``a_fence_kind_known``
     - no fence kind ever holds 3
   * - ``a_slots_counted``
     - a staged group fills exactly as many slots as it has lanes and fences
   * - ``a_stage_blocks_input``
     - no group is taken while one is staged
   * - ``a_stall_only_closed``
     - ``lpad_stall_o`` is only asserted while the unit is closed
   * - ``a_control_known``
     - the control state is never unknown

9 Verification
==============

9.1 Testbench
-------------

The testbench ``dv/guard`` drives random groups of 1 to 8 micro-ops with
random ``rs1`` taint, loads of every kind, atomics and stores, jumps through
x1, x5, x7 and other registers, fused ``auipc`` and ``jalr``, branches,
landing pads, and fetch-fault and illegal exception micro-ops. After a jump
the next group can be delayed by up to 40 cycles, so that the jump resolves
before its target arrives. A back-end model resolves delivered jumps in random
order with random mispredicts, which redirect one cycle later, and traps a
delivered exception micro-op after 1 to 12 cycles. Random redirects change
the privilege, and the fence kinds and landing-pad enables change at random
cycles, also inside a basic block. Reset is applied in traffic, and a group is
presented in the first cycle after every reset.

The reference model applies the rules of the Interface Specification,
section 7, to one micro-op at a time and builds the expected output stream.
Every delivered lane is compared with it in full, and ``lpad_stall_o`` is
checked against the hold state of the model in every cycle. The model
passes a landing pad only on a 4-byte boundary, as section 5.1 states. A
test fails when a scenario it is named for never occurs, and the watchdog
ends a run after 2,000,000 cycles. ``guard_random``, ``guard_lpad``,
``guard_backpressure`` and ``guard_reset`` fail unless landing pads passed,
blocks were held, holds were released before and after their target and
held jumps mispredicted, and unless at least one landing pad off a 4-byte
boundary was held.

9.2 Tests
---------

The tests are listed in the following table with their results. They run
with ``make test``, or one at a time with ``make test-NAME``.

.. list-table:: Tests of gz_guard.
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Case
     - Result
   * - ``guard_random``
     - 20,000 groups of every kind
     - pass
   * - ``guard_fences``
     - 60 % tainted lanes, half of them loads, full groups and frequent
       policy changes, for spills and the strength rule
     - pass
   * - ``guard_lpad``
     - 40 % jumps, delayed targets, releases before and after the target
     - pass
   * - ``guard_backpressure``
     - output ready 30 % of cycles and no idle input
     - pass
   * - ``guard_reset``
     - reset in traffic and a group in the first cycle after reset
     - pass

9.3 Planted faults
------------------

The bench was checked against the deliberate test bugs in the following
table, each applied to a copy of ``gz_guard.sv`` and run with the bench by
hand. They are not part of the mutant table.

.. list-table:: Deliberate test bugs of gz_guard.
   :header-rows: 1
   :widths: 56 22 22

   * - Fault
     - Test
     - Result
   * - a serializing fence does not cover a later no-allocate one
     - ``guard_fences``
     - caught
   * - no basic block ends at a control-flow micro-op
     - ``guard_random``
     - caught
   * - x7 needs a landing pad
     - ``guard_random``
     - caught
   * - an illegal encoding passes the landing-pad check
     - ``guard_random``
     - caught
   * - a resolution is taken before the new jump position is loaded
     - ``guard_lpad``
     - caught
   * - a fence goes to the slot of its micro-op
     - ``guard_random``
     - caught
   * - the privilege ignores the redirect
     - ``guard_random``
     - caught
   * - lanes behind a failed check are delivered
     - ``guard_random``
     - caught
   * - a hold is released without a resolution
     - ``guard_random``
     - caught
   * - the first lane of a group is never checked
     - ``guard_random``
     - caught
   * - slots 8 to 15 of a staged group are lost
     - ``guard_random``
     - caught

The first fault needs a change of fence kind inside a basic block and
survived ``guard_random``. The fifth needs an unrelated resolution in the cycle
after a jump is taken and survived ``guard_random``.

9.4 Top-level tests
-------------------

The guard and the taint map are checked together by the policy tests of the
top-level testbench. Its back end compares every fence with the reference
model and holds every micro-op behind a serializing fence, resolutions
included, until each branch before the fence has resolved. The bounds-check
gadget runs with the tests in the following table. The fence counts are
those of the committed path in one run of ``make test-NAME``.

.. list-table:: Bounds-check gadget tests.
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Fences on the committed path
     - Result
   * - ``top_gadget_serial``
     - one serializing fence before the first tainted load of each in-bounds
       call, 3 in each privilege, which also covers the tainted load and jump
       after it in the same basic block
     - pass
   * - ``top_gadget_noalloc``
     - one no-allocate fence before that load and one serializing fence before
       the jump, 3 of each in each privilege
     - pass
   * - ``top_gadget_off``
     - none
     - pass

In these runs the secret-steered jump on the wrong path of the out-of-bounds
call is held behind its serializing fence until the bounds check resolves,
and the secret target line is never requested.

10 Limitations
==============

The items below are open:

- a fenced group reaches the queue one cycle later than a plain one (section
  4);
- the bench feeds the taint bits directly and does not run with gz_taint.
  The pair is checked together only by the top-level tests.
