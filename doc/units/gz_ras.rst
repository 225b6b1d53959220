=========================
gz_ras: Return Stacks
=========================

1 Design
========

gz_ras holds one return stack of 32 entries for each of the privileges U, S
and M, in flops. Each stack is circular, with a top pointer and a count that
saturates at 32, so a push onto a full stack overwrites the oldest entry. A
copy of the top entry is kept in a register of its own, so a return target
is read at P0 without the 32-entry select.

gz_nextpc drives two operations a cycle. A repair restores one stack from an
FTQ checkpoint and applies the cut block's own action. A push writes the
link that gz_nextpc forms from the call's length, the address after the call
(``pc`` plus 2, 4 or 8 for a fused ``auipc`` and ``jalr`` pair). The P0 action then
pushes or pops the stack of the P0 privilege. When both name one stack, the
P0 action applies to the repaired state. The outputs show the state of the
P0 privilege's stack after the repair and before the P0 action, which is the
return target of the P0 block and the checkpoint written with it.

2 Ports
=======

The ports are listed in the following table. ``PtrW`` is 5 and ``CountW`` is
6 for 32 entries, and ``EpochW`` (``RasEpochW``) is 2.

.. list-table:: Ports of gz_ras.
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clear_i``
     - in
     - logic
     - every count to zero, after this cycle's repair, and a new epoch from
       the next cycle
   * - ``repair_i``
     - in
     - logic
     - repair the stack of ``repair_priv_i``
   * - ``repair_priv_i``
     - in
     - ``gz_priv_e``
     - privilege of the checkpoint
   * - ``repair_top_i``, ``repair_count_i``
     - in
     - ``[PtrW-1:0]``, ``[CountW-1:0]``
     - top pointer and count of the checkpoint
   * - ``repair_value_i``
     - in
     - ``gz_vaddr_t``
     - top entry of the checkpoint, written back at the top pointer
   * - ``repair_epoch_i``
     - in
     - ``[EpochW-1:0]``
     - epoch of the checkpoint
   * - ``repair_op_i``, ``repair_link_i``
     - in
     - ``gz_ras_op_e``, ``gz_vaddr_t``
     - action of the cut block up to the restart position
   * - ``priv_i``
     - in
     - ``gz_priv_e``
     - privilege of P0
   * - ``op_valid_i``, ``op_i``, ``link_i``
     - in
     - logic, ``gz_ras_op_e``, ``gz_vaddr_t``
     - action of the block allocated at P0
   * - ``top_o``, ``count_o``, ``value_o``
     - out
     - ``[PtrW-1:0]``, ``[CountW-1:0]``, ``gz_vaddr_t``
     - state of the P0 stack after the repair
   * - ``epoch_o``
     - out
     - ``[EpochW-1:0]``
     - current epoch, written into the checkpoint of the P0 block

3 Operations
============

The actions are listed in the following table. A pop of an empty stack
leaves the count at zero and moves only the top pointer, which no live entry
depends on.

.. list-table:: Stack actions.
   :header-rows: 1
   :widths: 20 80

   * - Action
     - Effect
   * - ``RasPush``
     - top advances by one, the link is written there, count rises to 32 at
       most
   * - ``RasPop``
     - top steps back by one, count falls by one and stays at zero
   * - ``RasPopPush``
     - the top entry is replaced by the link, count becomes 1 when it was 0
   * - ``RasNone``
     - no change

A repair sets the top pointer and count from the checkpoint and writes the
checkpoint's top entry back at the top pointer. Entries below the top that a
squashed path overwrote after a pop are not restored. A wrong path that pops
and then pushes can therefore leave a wrong target below the top, which
costs a return mispredict later. This top-of-stack checkpoint and overwrite
repair for each fetch block is the scheme that the requirements name, and
``top_weak_ras_repair`` is kept as a listed limitation of it.

The entry rows that a cycle writes are kept one-hot. The checkpoint's top
pointer is decoded once, the rows next to it are rotations of that decode,
and the repair and P0 actions only pick among them, so no pointer add lies
ahead of the row decode. The repair data of a row is picked from the
checkpoint's row alone, and the late write enable and P0 pick of the row
then drive its 64 bits side by side.

Each stack is read at two pointers in a cycle. The new top of a repaired pop,
which ``value_o`` shows, is read from the entries renumbered one row down in
the wiring, so the checkpoint's top pointer selects it with no subtract. The entry
under the base top, which a P0 pop loads into the top copy, is read at a
pointer picked first from the stored top and the checkpoint, so
``repair_top_i`` drives the select of the first read only.

4 Privileges and Domains
========================

A trap repairs the stack of the old privilege to its checkpoint at the trap
position, and P0 then uses the stack of the new privilege, which is left as
it was. ``clear_i`` is asserted by gz_nextpc on a domain switch and again in
the cycle of the next back-end redirect, so every stack is empty before the
first prediction in the new domain.

A clear also starts a new epoch, and every checkpoint carries the epoch in
which it was taken. A repair whose checkpoint epoch differs from the current
one takes the count as zero before it applies its action, so a repair from a
checkpoint taken before the last clear restores an empty stack, whether it
comes in the cycle of the clear or any cycle after it. The FTQ entries
older than a switch's refetch have committed before the next switch, so no
checkpoint in use has seen more than three clears, and two bits tell every
such checkpoint from a current one. A checkpoint taken in the cycle of a
clear shows an empty stack and the old epoch, which restores the same empty
stack.

5 Assertions
============

The concurrent assertions of the unit are listed in the following table.

.. list-table:: Assertions of gz_ras.
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``a_count_in_range``
     - no count exceeds 32
   * - ``a_value_is_top``
     - the top copy equals the entry at the top pointer of a non-empty
       stack
   * - ``a_op_row``
     - the one-hot row of a P0 push or pop-push is the row of the new top
       pointer
   * - ``a_repair_priv_known``
     - a repair names U, S or M
   * - ``a_inputs_known``
     - the clear, repair and action valids are never unknown

6 Verification
==============

The bench ``dv/nextpc/tb_gz_ras.sv`` checks the top pointer, the count and
the top entry of the P0 stack in every cycle against a model that keeps the
entries of each stack and counts clears without bound. Its directed cases
put the clear and a repair from an older checkpoint in adjacent cycles, in
both orders and in one cycle, for each privilege, and then 40,000 random
cycles follow, in which about 7,100 of some 10,000 repairs come from a
checkpoint older than the last clear (``ras_clear_repair_seed1``,
``ras_clear_repair_seed2``). gz_ras is also the real unit in the gz_nextpc
prediction bench, whose stack model checks every predicted return target
(``nextpc_ras_overflow_trap``, ``nextpc_underflow_stall``,
``nextpc_domain_switch``). The links of compressed and fused calls are
checked at the top level by ``top_weak_rvc_return`` and
``top_weak_fused_link``, and the empty-stack hold after a restart by
``top_pred_ras_empty_restart``.

The reads of section 3 keep a subtract off the path from ``repair_top_i``
through the entry read of a repaired pop to ``value_o``, which misses setup
in layout by 4.9 ps at WC when the pointer is subtracted. The synthesis and
layout figures of the unit are given in the Gazipur-IFU Implementation,
sections 5.7 and 6.4. The worst path of ``make synth-gz_ras`` runs from
``repair_epoch_i`` to ``count_o``, and that of ``make pnr-gz_ras`` at WC
from ``repair_top_i`` to ``value_o``.
