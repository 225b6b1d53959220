===================================
Gazipur-IFU Interface Specification
===================================

1 Overview
==========

Gazipur-IFU is the instruction fetch unit of an RV64GC out-of-order core. It
predicts fetch blocks, fetches and decodes them, and presents up to eight
micro-ops a cycle to the back end in program order. The back end reports
branch outcomes, untrusted loads, traps and its commit point, and the unit
restarts fetch from the position each report names. Instruction fetches go to
the L2 over a read-only channel, and translations come from a page walker.

The block has one clock (``clk_i``) and one active-low asynchronous reset
(``rst_ni``). Every port is synchronous to the clock. All port types are
defined in ``gz_pkg`` and are listed by field in this document.

2 Conventions
=============

2.1 Positions and age
---------------------

Every instruction in flight has a position, made of the index of its fetch
target queue (FTQ) entry and the halfword offset of its first byte in its
64-byte line. The FTQ has 24 entries, indexed 0 to 23, so ``ftq_idx`` is
5 bits wide and wraps from 23 to 0. The offset is 5 bits wide (0 to 31).

A fetch block never crosses a 64-byte line, so the address of the instruction
at a position is the line address of the entry's start PC with the offset
inserted at bits 5:1. A fused pair takes the position of its first
instruction. An instruction that starts in one line and ends in the next
belongs to the block that holds its first halfword.

Age is compared as the distance of the FTQ index from the commit pointer
(section 5.4), then as the offset. A position is older than another when it
is nearer to the commit pointer, or in the same entry at a lower offset.

2.2 Handshakes
--------------

A transfer takes place on a rising clock edge at which both ``valid`` and the
matching ``ready`` are high. Without a redirect, a presented request or bundle
stays unchanged until it is accepted. Ports without a ready signal (resolution,
load classification, commit, trap, L2 response, walker response, state) are
accepted in every cycle out of reset.

2.3 Reset
---------

While ``rst_ni`` is low, every ready output is low, every valid output is low,
and every input is ignored. All control state (FTQ, queues, miss entries, ITLB
valid bits, I-cache valid bits, policy registers) returns to its reset value.
The back end, the L2 and the walker are reset with the block, so no transfer is
pending on any port when reset ends.

After reset the unit fetches nothing until the first trap-port transfer, which
names the start PC and privilege. The position and ``survive`` fields of that
first trap are ignored, and the first block is written into FTQ entry 0.
Inputs on every port are accepted from the first cycle after reset ends.

3 Port Summary
==============

The top level ``gz_ifu`` has the port groups listed in the following table.
Directions are seen from the unit.

.. list-table::
   :header-rows: 1
   :widths: 18 22 8 52

   * - Group
     - Signal
     - Dir
     - Type and meaning
   * - Clock, reset
     - ``clk_i``, ``rst_ni``
     - in
     - core clock, active-low asynchronous reset
   * - Micro-op
     - ``uop_o``
     - out
     - ``gz_bundle_t``, 8 lanes with a valid bit each
   * -
     - ``uop_ready_i``
     - in
     - one ready for the whole bundle
   * - Resolution
     - ``resolve_i[1:0]``
     - in
     - ``gz_resolve_t``, two lanes
   * - Load classification
     - ``mistaint_i``
     - in
     - ``gz_mistaint_t``
   * - Commit
     - ``commit_i``
     - in
     - ``gz_commit_t``, FTQ index
   * - Trap
     - ``trap_i``
     - in
     - ``gz_trap_t``
   * - CSR
     - ``csr_req_i``, ``csr_req_ready_o``
     - in, out
     - ``gz_csr_req_t`` with its ready
   * -
     - ``csr_rsp_o``
     - out
     - ``gz_csr_rsp_t``
   * - State
     - ``state_i``
     - in
     - ``gz_state_t``: satp and landing-pad enables
   * - L2
     - ``l2_req_o``, ``l2_req_ready_i``
     - out, in
     - ``gz_l2_req_t`` with its ready
   * -
     - ``l2_rsp_i``
     - in
     - ``gz_l2_rsp_t``, always accepted
   * -
     - ``snoop_i``, ``snoop_ready_o``
     - in, out
     - ``gz_snoop_t`` with its ready
   * - Walker
     - ``walk_req_o``, ``walk_req_ready_i``
     - out, in
     - ``gz_walk_req_t`` with its ready
   * -
     - ``walk_rsp_i``
     - in
     - ``gz_walk_rsp_t``, always accepted

4 Micro-op Port
===============

4.1 Bundle
----------

``uop_o`` carries up to eight micro-ops. Valid lanes are filled from lane 0
without gaps, lane 0 holds the oldest micro-op, and successive bundles follow
program order. One ``uop_ready_i`` accepts the whole bundle. The unit presents
no micro-op of a killed path from the cycle after the back end presents the
redirect that kills it. Micro-ops transferred in the same cycle as a redirect
are younger than the redirect's position and must be dropped by the back end.

4.2 Micro-op fields
-------------------

The fields of ``gz_uop_t`` are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Meaning
   * - ``pos``
     - 10
     - position (FTQ index, halfword offset) of the instruction, or of the
       first instruction of a fused pair
   * - ``lap``
     - 1
     - lap of the FTQ index in ``pos`` on the decode path, used inside the
       unit only; the back end need not read it
   * - ``pc``
     - 64
     - address of that instruction
   * - ``instr``
     - 32
     - its encoding as fetched, a compressed one in bits 15:0 with bits 31:16
       zero; zero for a fetch-fault micro-op and for an injected fence
   * - ``rvc``
     - 1
     - the (first) instruction is compressed
   * - ``fused``
     - 1
     - the micro-op stands for two instructions
   * - ``len``
     - 4
     - bytes of instruction covered: 2 or 4, 4 to 8 for a fused pair, 0 for a
       fetch-fault micro-op and for an injected fence
   * - ``op``
     - 8
     - operation, ``gz_op_e``
   * - ``rd``, ``rs1``, ``rs2``, ``rs3``
     - 7 each
     - register operands, each ``{valid, fp, idx}``
   * - ``imm``
     - 64
     - immediate, see 4.3
   * - ``rm``
     - 3
     - bits 14:12 of an OP-FP or fused multiply-add instruction (rounding mode
       or function), zero for every other operation, floating-point loads and
       stores included
   * - ``aq``, ``rl``
     - 1 each
     - ordering bits of an atomic, zero otherwise
   * - ``pred_taken``
     - 1
     - the front end predicted a taken transfer after this micro-op
   * - ``pred_target``
     - 64
     - the predicted next PC when ``pred_taken`` is set, zero otherwise
   * - ``taint``
     - 1
     - taint of the micro-op's result, given at decode (section 4.8)
   * - ``exc_valid``
     - 1
     - the micro-op is an exception micro-op
   * - ``exc_cause``
     - 5
     - exception cause: 1 instruction access fault, 2 illegal instruction, 12
       instruction page fault, 18 software check (section 7)
   * - ``exc_tval``
     - 64
     - the trap value that the back end writes into the trap value register

4.3 Operations and operands
---------------------------

``op`` names exactly one RV64IMAFDC, Zicsr, Zifencei or privileged
instruction, the Zicfilp landing pad, one of three fused pairs, an injected
fence or an exception. A compressed instruction is expanded to the operation
of its 32-bit equivalent, and hints decode as their base operation.

An operand's ``valid`` bit is set when the instruction format reads or writes
that register, x0 included, and ``fp`` is set when it is a floating-point
register. ``idx`` is the register number from the (expanded) encoding. Fields
that are not valid are zero.

``imm`` holds the instruction's immediate, sign-extended to 64 bits, as listed
in the following table. Operations not listed have ``imm`` zero.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Operations
     - ``imm``
   * - I-type arithmetic, loads, ``jalr``
     - the 12-bit immediate, sign-extended
   * - shifts by an immediate
     - the shift amount, zero-extended
   * - stores
     - the S-type offset, sign-extended
   * - branches, ``jal``
     - the byte offset, sign-extended
   * - ``lui``, ``auipc``
     - bits 31:12 of the encoding shifted left by 12, sign-extended from bit 31
   * - ``csrrw``, ``csrrs``, ``csrrc``
     - bits 11:0 hold the CSR address
   * - ``csrrwi``, ``csrrsi``, ``csrrci``
     - bits 11:0 hold the CSR address and bits 16:12 the 5-bit immediate;
       ``rs1`` is not valid
   * - ``fence``
     - bits 11:0 hold bits 31:20 of the encoding (fm, pred, succ)
   * - landing pad
     - bits 19:0 hold the label, bits 31:12 of the encoding
   * - fused ``lui`` and ``addi``
     - the sum of both immediates, as the pair would compute it
   * - fused ``auipc`` and ``jalr``
     - the sum of both immediates, the target offset from ``pc``
   * - fused ``slli`` and ``srli``
     - bits 5:0 the left shift amount, bits 11:6 the right shift amount

Register use follows the ISA for every operation. The cases that need a rule
are these:

- ``fence``, ``fence.i``, ``ecall``, ``ebreak``, ``mret``, ``sret``, ``wfi``
  and the landing pad have no valid operand.
- ``sfence.vma`` reads ``rs1`` and ``rs2``.
- ``lr`` reads ``rs1`` only. ``sc`` and the other atomics read ``rs1`` and
  ``rs2`` and write ``rd``.
- Floating-point loads write a floating-point ``rd`` and read an integer
  ``rs1``. Floating-point stores read an integer ``rs1`` and a
  floating-point ``rs2``.
- Conversions, moves, compares and ``fclass`` take each operand from the
  register file that the ISA names for it. Fused multiply-adds read ``rs3``.
- The encoding ``auipc x0, imm`` is the Zicfilp landing pad in every mode,
  whether or not landing pads are enabled. The back end treats it as a
  no-operation where they are off.

4.4 Illegal encodings
---------------------

An encoding that is not an instruction of the listed extensions becomes an
exception micro-op with ``exc_cause`` 2 and ``exc_tval`` equal to the encoding
(16 bits for a compressed one, zero-extended). Its ``pc``, ``pos``, ``instr``,
``rvc`` and ``len`` are those of the encoding, and every operand is not valid.
Decode does not depend on the privilege or on CSR state, so an instruction
that is illegal only because of the privilege or of ``mstatus`` is delivered
as its operation and is trapped by the back end. The following encodings are
illegal at decode:

- a 16-bit encoding of all zeros, and every reserved compressed encoding
  (``c.addi4spn`` with a zero immediate, ``c.lui`` and ``c.addi16sp`` with a
  zero immediate, ``c.jr`` with ``rs1`` x0, ``c.lwsp`` and ``c.ldsp`` with
  ``rd`` x0, and the reserved slots of quadrants 0 to 2);
- an encoding with bits 1:0 equal to 11 and bits 4:2 equal to 111 (longer
  instructions);
- any unassigned major opcode, funct3 or funct7 combination;
- a floating-point instruction with a static rounding mode of 5 or 6;
- a shift by an immediate whose shift amount does not fit the operation
  (bit 25 set in a word shift);
- ``ecall``, ``ebreak``, ``sret``, ``mret`` and ``wfi`` in any form other
  than their exact encodings, ``sfence.vma`` with ``rd`` not x0, and ``lr``
  with a nonzero ``rs2`` field;
- ``fsqrt``, ``fcvt``, ``fmv`` and ``fclass`` with an ``rs2`` field other
  than the defined values, and the formats H and Q (fmt 10 and 11);
- quadrant 0 slot 100, and the ``c.subw`` and ``c.addw`` slots with bits 6:5
  equal to 10 or 11.

``fence`` and ``fence.i`` ignore their reserved fields, and ``c.slli``,
``c.srli`` and ``c.srai`` with a zero shift amount are hints, not illegal.

4.5 Fused pairs
---------------

Two instructions are fused into one micro-op exactly when they are adjacent in
program order (the second starts at the first's ``pc + len``), both start in
the same fetch block, and they form one of the pairs in the following table. The fused micro-op has ``fused`` set, the
position, ``pc``, ``instr`` and ``rvc`` of the first instruction, and ``len``
equal to the sum of both lengths. Compressed forms are fused after expansion.
Only ``rd`` is valid for the first two pairs, and the third reads ``slli``'s
``rs1``. ``pred_taken`` and ``pred_target`` come from the second instruction,
and ``taint`` is set when either instruction's would be.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Pair
     - Condition
     - Micro-op
   * - ``lui rd`` then ``addi rd, rd``
     - the same ``rd``, not x0
     - ``OpLuiAddi``, writes ``rd``
   * - ``auipc rd`` then ``jalr rd, rd``
     - ``jalr``'s ``rd`` and ``rs1`` equal ``auipc``'s ``rd``, not x0
     - ``OpAuipcJalr``, writes ``rd`` with the link address
   * - ``slli rd, rs1`` then ``srli rd, rd``
     - the same ``rd``, not x0
     - ``OpSlliSrli``, reads ``rs1``, writes ``rd``

Two adjacent instructions in one block are therefore never delivered as two
micro-ops when they form a pair, and a pair split by a block boundary, a
redirect or a trap is never fused. A block boundary inside a pair is seen at
the port as two micro-ops with different ``pos.ftq_idx``. It can fall there
for reasons the program does not show, because a stale prediction that names
the first instruction of a pair as a taken branch makes decode correct the
block to end at that instruction (section 5.5). A stale prediction can also
end a block at a branch predicted not taken whose kind or length differs from
the code, or at a halfword that starts no instruction, including the first
halfword of a block that completes an instruction begun in the block before.
Decode then corrects the block to end at the instruction that covers the
predicted end, and the next block starts right after that instruction. A checker therefore takes the
block boundaries from the delivered positions: the pair must be fused when
both instructions would carry the same ``ftq_idx``, and must be two micro-ops
in different blocks otherwise. A fused ``auipc`` and ``jalr`` is a jump
through a register, and its resolution reports the position of the pair.
Because ``auipc`` has no compressed form, the ``jalr`` starts two halfwords
after that position, and a block that ends at the pair has its end offset at
the ``jalr``.

4.6 Exception micro-ops
-----------------------

A fetch fault becomes an exception micro-op at the instruction it belongs to.
Its cause is 12 for a page fault (a translation that fails the checks of
section 10.3, or a walk that reports a page fault) and 1 for an access fault
(a walk that reports an access fault, an L2 response with ``error`` set, or a
bare-mode address at or above 2 to the power 56). A fetch fault belongs
to a 32-byte window: a translation fault to every window of the page, an L2
error to the beat that carried the error. ``exc_tval`` is the address of the
instruction when its own first window faults. For an instruction whose second
part lies in the next window, and only that window faults, it is the address
of the second part, the first byte of that window. ``instr``, ``len``, ``rvc`` and ``imm`` are zero, no
operand is valid, and ``pos``, ``pc``, the prediction fields and ``taint`` are
those of the instruction.

After an exception micro-op the unit delivers nothing younger until the next
back-end redirect.

4.7 Prediction fields
---------------------

``pred_taken`` and ``pred_target`` tell the back end what the front end
followed after the micro-op. The predicted next PC of a micro-op is
``pred_target`` when ``pred_taken`` is set and ``pc + len`` otherwise. The back
end compares it with the outcome and reports a conditional branch or a jump
through a register on the resolution port. Direct jumps (``jal``) are always
delivered with ``pred_taken`` set and their own target, because decode corrects
them, so the back end never reports them.

Returns are predicted from a return stack for each privilege. A return
reached while the stack of its privilege is empty is delivered with
``pred_taken`` set and ``pred_target`` equal to its own ``pc``, whether a
predictor holds the return or only decode finds it. The back end reports it
as a mispredict, and the unit delivers nothing younger until that redirect or
an older one arrives. A write to ``gzdomain`` that changes the domain empties
every stack, so the first returns after its refetch are delivered this way,
and no later redirect restores a link pushed before the write.

4.8 Taint field
---------------

``taint`` is the taint of the micro-op's result as computed at decode. A load
replayed after a mistaint (section 5.2) is delivered with ``taint`` set, so
that instance is never reported again.

5 Back-end Report Ports
=======================

5.1 Resolution
--------------

``resolve_i`` has two lanes of ``gz_resolve_t``. The back end reports every
conditional branch and every jump through a register (``jalr``, including
returns and a fused ``auipc`` and ``jalr``) exactly once, when it resolves.
Direct jumps are never reported. The fields are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``valid``
     - the lane carries a report
   * - ``pos``
     - position of the branch
   * - ``kind``
     - ``CfiCond``, ``CfiInd``, ``CfiIndCall`` or ``CfiRet``
   * - ``len``
     - length of the branch: ``CfiLen2`` for a compressed instruction,
       ``CfiLen4`` for a 32-bit one, ``CfiLen8`` for a fused ``auipc`` and
       ``jalr`` pair and ``CfiLen6`` for a fused ``auipc`` and ``c.jalr``
       pair, whose position is that of the ``auipc``
   * - ``taken``
     - the branch was taken (always set for a jump)
   * - ``target``
     - the correct next PC: the target when taken, otherwise the fall-through
       address
   * - ``mispredict``
     - the correct next PC differs from the predicted next PC of the micro-op
       (section 4.7)

A report with ``mispredict`` set is a redirect. The branch survives, and fetch
restarts at ``target``. A report without it only records the outcome for
training and for the landing-pad release. Both lanes may be valid in one
cycle, in any order of age.

5.2 Load classification
-----------------------

``mistaint_i`` reports a load that the back end found untrusted while its
micro-op's ``taint`` was clear. It is a redirect at the load, and the load
does not survive. Fetch restarts at the load in the next FTQ entry, and the
first micro-op that the unit delivers in that entry is the replayed load (or
the exception micro-op that stands for it). That micro-op is delivered with
``taint`` set whatever its operation and destination, so a load into x0 is
marked as well, while the taint map keeps x0 clean (section 7).

The mark is kept by position only, in the entry that the redirect opens,
and applies to one delivery. A back-end redirect of any kind before that
delivery drops it. Such a redirect names an older micro-op, so the machine
has made progress. A load that is fetched again after a back-end redirect,
before or after its replay was delivered, carries the taint of its sources,
may be reported again, and is replayed again. The unit's own corrections and
refetches, and the wait for a free entry when the FTQ is full (section 5.5),
keep the mark. Nothing is kept by address, so a mistaint on a path that a
redirect later removes leaves no state behind.

5.3 Trap
--------

``trap_i`` carries a trap, an exception return, an instruction or address
translation fence, or a refetch. Every trap is a redirect to ``target`` at the
privilege ``priv``. The kinds and the required ``survive`` values are listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - ``kind``
     - ``survive``
     - Position and effect
   * - ``TrapException``
     - 0
     - the excepting micro-op; also used to retry an instruction (target equal
       to its own PC)
   * - ``TrapInterrupt``
     - 0 or 1
     - the oldest micro-op that the back end holds uncommitted, with
       ``survive`` 0; when it holds none and the commit pointer names the
       entry of the youngest committed micro-op, that micro-op with
       ``survive`` 1; otherwise the back end waits for the next micro-op
   * - ``TrapXret``
     - 1
     - the ``mret`` or ``sret``
   * - ``TrapFenceI``
     - 1
     - the ``fence.i``; the I-cache, the micro-op cache and the fill and build
       buffers are invalidated
   * - ``TrapSfenceVma``
     - 1
     - the ``sfence.vma``; as ``TrapFenceI``, and ITLB entries are flushed as
       section 10.3 says
   * - ``TrapRefetch``
     - 1
     - the instruction after which fetch restarts, sent after every write to a
       policy CSR and after any instruction whose effect on fetch the back end
       cannot order otherwise

The unit registers ``trap_i`` where it enters and acts on a trap one cycle
later than on a resolution or mistaint. A trap therefore costs one cycle more
before the first micro-op of its target, which neither limit of section 11
covers. In the cycle after a trap the micro-op port presents nothing,
whatever ``uop_ready_i`` says, and the bundle held then is flushed with the
trap in the following cycle.

5.4 Commit pointer
------------------

``commit_i.ftq_idx`` names the FTQ entry of the oldest micro-op that the back
end holds uncommitted, or, when it holds none after a commit, the entry of the
youngest committed micro-op. Every entry older than it is retired and may be
reused. It is 0 after reset and never moves back, so after a redirect that
removes every micro-op the back end holds it stays where it was. Every position
and FTQ index that the back end names on any port belongs to a micro-op it has
received. A commit and a
redirect in the same cycle both take effect.

5.5 Redirect order
------------------

Within one cycle the oldest redirecting position among the trap port, the two
resolution lanes with ``mispredict`` set and the load classification port is
taken. At equal positions the trap wins, then the load classification, then
lane 0, then lane 1. A mistaint and a younger mispredict in the same cycle
therefore resolve as the mistaint, and the branch is reported again after the
replay. Because the trap acts a cycle late, a resolution or mistaint of the
trap's cycle at the same or a younger position is acted on first and the trap
then replaces its path, and one at an older position removes the trap. Redirects from the back end always win over the unit's own decode
corrections.

The back end presents a redirect once. From the cycle after a redirect it
presents no report for any micro-op younger than the redirect's position, and
the unit may present micro-ops of the killed path in that first cycle only. A
redirect for a younger position followed in a later cycle by one for an older
position is allowed (a wrong-path branch resolved early), and the second one
decides the path.

Each redirect puts the return stack of its entry's privilege back to its
state before that entry. A resolution then applies the action of its branch:
a mispredicted return pops, and a mispredicted indirect call pushes the
address after the call (``pc`` plus 2 for ``c.jalr``, plus 4 for ``jalr``,
and plus 8 or, with ``c.jalr``, plus 6 from the ``pc`` of a fused
``auipc``/``jalr`` pair). A trap, surviving or not, applies no action. It
moves prediction to the stack of the new privilege.

The instruction at a redirect position is kept when it survives and removed
when it does not. Its FTQ entry is cut after it (or before it), every younger
entry is freed, and the new path starts in the next entry. When the FTQ is
full and the position is in the youngest entry, the new path waits until the
commit pointer frees an entry.

6 Policy CSRs
=============

6.1 CSR port
------------

The back end forwards every access to the supervisor custom addresses 0x5C0
to 0x5C3 on the CSR port, and follows every write with a ``TrapRefetch``
redirect on the trap port. ``csr_req_ready_o`` is high in every cycle out of
reset. The response follows one cycle after the request is accepted, and
accesses complete in order. A read returns the value after every earlier
write. An access to any other address responds with ``error`` set and
``rdata`` zero, and changes nothing.

A write takes effect on the following edge. Micro-ops fetched before the
refetch may have been fetched under the old policy, and the refetch removes
every one of them younger than the CSR instruction. Every micro-op delivered
after the refetch follows the new policy.

6.2 Registers
-------------

The registers are listed in the following table. Reserved bits read as zero
and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 12 16 16 56

   * - Address
     - Name
     - Reset
     - Contents
   * - 0x5C0
     - ``gzpolicy``
     - 0x0001_0000
     - fence kinds, taint sources, deferred fill, flush on domain switch
   * - 0x5C1
     - ``gzdomain``
     - 0x0
     - current 4-bit domain ID
   * - 0x5C2
     - ``gztaintarg``
     - 0x0003_FC00
     - integer registers tainted on a trap from a lower privilege
   * - 0x5C3
     - ``gzflush``
     - 0x0
     - write-one flush requests, reads as zero

The fields of ``gzpolicy`` are listed in the following table. A fence-kind
field encodes 0 as off, 1 as no-allocate and 2 as serializing, and a write of 3
leaves that field unchanged.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``FENCE_U``
     - fence kind for micro-ops fetched in U-mode
   * - 3:2
     - ``FENCE_S``
     - fence kind for S-mode
   * - 5:4
     - ``FENCE_M``
     - fence kind for M-mode
   * - 8
     - ``TAINT_TRAP_ARGS``
     - a trap from a lower privilege taints the registers of ``gztaintarg``
   * - 9
     - ``TAINT_UNTRUSTED_LOAD``
     - untrusted loads are taint sources. The back end reads this bit to
       decide whether it classifies loads. The unit acts on every mistaint
       report, and a replayed load is tainted whatever the bit says.
   * - 16
     - ``DEFERRED_FILL``
     - lines fetched for unresolved paths wait in the fill buffer until commit
   * - 24
     - ``FLUSH_PRED_ON_SWITCH``
     - a domain switch flushes the BTB, indirect predictor and micro-BTB
   * - 25
     - ``FLUSH_UOPC_ON_SWITCH``
     - a domain switch flushes the micro-op cache

``gzdomain`` holds the domain ID in bits 3:0. A write that changes it is a
domain switch: the fill buffer is emptied, pending misses are closed
(section 10.2), every return stack is made empty, and the flushes enabled in
``gzpolicy`` are done before the first prediction in the new domain. Blocks
fetched in the old domain that commit after the switch write no BTB,
indirect predictor or micro-BTB entry. The only exception is a BTB or
indirect predictor write that already waits for its port when a switch
without ``FLUSH_PRED_ON_SWITCH`` is taken, which is completed.

``gztaintarg`` bits 31:1 select x1 to x31, and bit 0 reads as zero. The reset
value selects a0 to a7 (x10 to x17).

A write of one to ``gzflush`` bit 0 flushes the micro-op cache, bit 1 the
predictors (micro-BTB, BTB, indirect predictor) and bit 2 the ITLB.

7 Taint and Fences
==================

The unit keeps a taint bit for each integer and floating-point register, and
x0 is never tainted. A micro-op's result is tainted when any of its valid
source operands is tainted. A load's result is also tainted when the load was
replayed after a mistaint. The results of ``lui``, ``auipc``, the fused
``lui`` and ``addi``, and link values are never tainted. The taint of a jump
is that of its link, so it is never set. Any other micro-op without a result
(a conditional branch, a store) carries in ``taint`` the taint of its valid
sources, so that the back end sees what reached it. When
``TAINT_TRAP_ARGS`` is set, a trap whose new privilege is higher than the old
one taints the integer registers selected by ``gztaintarg`` from the first
micro-op of the trap target on. The old privilege of a trap is that of the
micro-op at its position, and for an interrupt with ``survive`` set it is
that of the path after that micro-op. The taint map is restored exactly to its value
at the position of every redirect. An interrupt that survives at the youngest
committed micro-op can name a position before a trap that was taken after
that micro-op. Its restore keeps the registers that trap tainted, because the
next micro-op is still the first of the trap target.

When the fence kind for the privilege of a micro-op is not off, a fence
micro-op of that kind is placed immediately before every load (integer and
floating-point loads and ``lr``, whose address the back end may use
speculatively; atomics and ``sc`` are performed at commit) whose ``rs1`` is
tainted and before every jump through a tainted register (always
serializing for such a jump), unless a fence of at least the same strength
already stands earlier in the same basic block. Serializing is stronger than
no-allocate. A basic block begins after every control-flow micro-op and at the
first micro-op after every redirect. The fence micro-op has the load's (or
jump's) ``pos`` and ``pc``, ``len`` 0, no operands, and ``op``
``OpFenceNoAlloc`` or ``OpFenceSerial``. A fence belongs to the position of its load, so a redirect that removes
the load removes its fence too, and the replay places it again. A no-allocate
fence lets younger loads execute but keeps them from allocating in any cache. A serializing fence holds
younger micro-ops until every older branch has resolved.

With landing pads enabled for the current privilege (``state_i``), the first
micro-op of a block that was entered through a predicted jump through a
register whose ``rs1`` is not x1, x5 or x7 must be a landing pad on a 4-byte
boundary, as Zicfilp defines. If it is not, the unit holds that block until the jump resolves. A resolution
without a mispredict releases it, and one with a mispredict redirects as
usual. The jump's resolved state is kept with the block, so a resolution that
arrived before the block reached the check releases it at once.

The jump is a ``jalr`` or a fused ``auipc`` and ``jalr`` delivered with
``pred_taken`` set, and the register of the fused pair is its ``rd``. A
fetch-fault micro-op passes the check because its fault has priority, and an
illegal encoding does not. While a block is held, fetch allocates no new
block. On release the held micro-op becomes an exception micro-op with
``exc_cause`` 18 (software check) and ``exc_tval`` 2 (landing-pad fault). It
keeps the ``pos``, ``pc`` and ``taint`` of the micro-op it replaces, and every
other field is zero. The control-flow micro-ops that end a basic block are
``jal``, ``jalr``, the conditional branches and the fused ``auipc`` and
``jalr``.

8 State Port
============

``state_i`` carries ``satp`` and the landing-pad enables for U-, S- and
M-mode. The unit samples them when a block is translated and checked. A change
of ``satp`` takes effect for blocks fetched after the next redirect. The back
end sends ``sfence.vma`` when it requires older translations to be dropped.

9 L2 Port
=========

9.1 Requests and responses
--------------------------

``l2_req_o`` asks for one 64-byte line by physical line address with an ID
from 0 to 7. At most one request with a given ID is outstanding, and an ID is
free again after the second response beat with that ID. ``prefetch`` marks a
next-line prefetch. The L2 may hold ``l2_req_ready_i`` low for any number of
cycles.

``l2_rsp_i`` returns a line as two beats of 256 bits, beat 0 (bytes 0 to 31)
first, then beat 1. Every accepted request, demand or prefetch, gets exactly
two beats on its ID, and the L2 keeps sending beats while it holds a snoop. A
request accepted in a later cycle than a snoop returns data no older than the
write that caused the snoop. A beat with ``error`` set carries no data, and an
unreadable line has the bit on both beats. Beats of different IDs may interleave in any order, and
responses need not follow request order. A beat with ``error`` set faults the fetches
that take their window from it, and a line with an error in either beat is
never installed. Responses are always accepted. An ID that returned a line
without error stays busy until the line is written into the I-cache.

9.2 Snoop invalidations
-----------------------

``snoop_i`` names a physical line that must no longer be used. The unit may
hold ``snoop_ready_o`` low, and the snoop waits. A snoop accepted in cycle t
removes the line from the I-cache, the fill buffer and the micro-op cache, and
closes any miss pending for that line: its data still reaches a fetch that was
already waiting for it, but it is never installed and nothing joins it. A
lookup that starts after cycle t misses on that line and requests it again.
Micro-ops decoded from the old data are never written into the micro-op
cache, and once a lookup that starts after cycle t has delivered the line's
new data, no micro-op of the old data is delivered again.
Each window is looked up on its own, so a 32-bit instruction that crosses
from a window looked up before cycle t into one looked up after it can join
old and new halves.

10 Fetch, Translation and Cache Rules
=====================================

10.1 Cache contents
-------------------

A line is installed only from a response without ``error`` to a request that
is still open when the response ends. With ``DEFERRED_FILL`` set, a line is
installed only after a block that used it commits, and a line used only by
squashed blocks is never installed. ``fence.i``, ``sfence.vma`` and a write of
``gzflush`` have effect before the first fetch of the redirect that follows
them.

10.2 Requests that meet
-----------------------

The outcome where two requests meet on one line or resource is given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Two demand misses to one line
     - the second joins the pending request, one L2 request is sent
   * - A demand miss to a line with a pending prefetch
     - the demand joins the prefetch; an error then faults the demand
   * - A prefetch to a line that is present or pending
     - no request is sent
   * - A snoop and a pending miss of that line
     - the miss is closed (section 9.2) and a later lookup requests again
   * - A snoop and a fill of that line in the same cycle
     - the snoop wins, and the line is not valid afterwards
   * - A snoop and the last beat of a pending miss of that line in the same
       cycle
     - the line is not installed
   * - ``fence.i`` or ``sfence.vma`` in the cycle of a last beat
     - the line is not installed
   * - A demand lookup that joins a pending miss after beat 0 has returned
     - the lookup is served from the entry, and no second request is sent
   * - ``fence.i`` or ``sfence.vma`` with misses pending
     - every pending miss is closed, and its ID stays busy until its last beat
   * - ``sfence.vma`` with a walk pending
     - the walk's result is dropped and a later lookup walks again
   * - A domain switch with fills pending
     - the fill buffer is emptied and every pending miss is closed
   * - A snoop, ``fence.i`` or ``sfence.vma`` and a line in the fill buffer
     - the buffered line is dropped and a later lookup requests it again
   * - A write of ``DEFERRED_FILL`` with misses pending
     - each line follows the setting in force when its miss was allocated
   * - A commit of a block in the cycle of the last beat of a line it used
     - with deferred fill, the line is buffered marked for the cache and is
       installed
   * - A squash of every block that used a pending or buffered line
     - the line is dropped and never installed
   * - A new deferred line and a full fill buffer
     - the oldest buffered line is dropped, and fetch does not stall
   * - A block fetched with ``uopc_mode`` that misses in the cache
     - no L2 request is sent, but an ITLB miss still starts a walk
   * - A block's ``fetch_info`` hit and an invalidation of that way
     - in the same cycle both are shown, and the micro-op cache matches
       them. An invalidation in either of the two cycles before turns the
       report into a miss.
   * - An error response to a prefetch
     - the line is dropped and nothing faults
   * - An error response to a demand miss
     - a fetch whose window comes from the errored beat gets an instruction
       access fault; nothing is installed
   * - Two resolution lanes in one cycle
     - the older mispredict redirects; both outcomes are recorded
   * - A mistaint and a younger mispredict in one cycle
     - the mistaint redirects; the branch is reported again later
   * - A redirect and a commit in one cycle
     - both take effect
   * - A redirect into a full FTQ
     - the new path waits until commit frees an entry
   * - A CSR write and fetch under the old policy
     - the refetch after the write removes every micro-op fetched under the
       old policy
   * - Fills and snoops pending at a redirect
     - the first fetch read of the new path takes the SRAM port first

10.3 Translation
----------------

In M-mode, and in S- and U-mode with ``satp.MODE`` bare, the fetch address is
the physical address, and an address at or above 2 to the power 56 gives an
access fault. In Sv39 and Sv48 the unit translates through a 48-entry ITLB
that holds 4 KiB, 2 MiB, 1 GiB and 512 GiB pages with their ASID and global
bit, and walks on a miss. A fetch is allowed when the address is canonical
(Sv39: bits 63:39 equal bit 38, Sv48: bits 63:48 equal bit 47) and the leaf
has V, X and A set, U set in U-mode and clear in S-mode, and a superpage PPN
aligned to its size. Any other leaf gives a page fault. A leaf with W set and
R clear, or with any of bits 63:54 set, gives a page fault as well. Faulting
translations are not kept.

``sfence.vma`` without operands flushes every entry. With an address only it
flushes the entries that map that address, with an ASID only the non-global
entries of that ASID, and with both the non-global entries of that ASID that
map the address.

10.4 Walker port
----------------

``walk_req_o`` carries the virtual page number (VA bits 47:12), the
translation mode, the ASID and the root page number from ``satp``. One walk is
outstanding at a time. ``walk_rsp_i`` returns the leaf PTE and its level (0
for 4 KiB up to 3 for 512 GiB), or a fault. A page fault gives an instruction
page fault, and an access fault an instruction access fault.

11 Measurement
==============

Mispredict latency is the number of cycles from the clock edge that accepts a
mispredict on the resolution port to the edge that accepts the first
correct-path micro-op on the micro-op port, with ``uop_ready_i`` high and a
free FTQ entry. The limits are 8 cycles on a micro-op cache hit and 12 on the
decode path. The limit of 8 covers a restart whose first correct-path
micro-op is delivered from the micro-op cache, and the limit of 12 one whose
first correct-path micro-op is decoded from a line held in the L1 or the fill
buffer when the mispredict is accepted. A restart whose line is requested from
the L2 after that edge, or is still awaited from it then, is counted apart
with no limit, because the L2 latency alone exceeds both limits.

Throughput is counted in micro-ops (or instructions, where stated, with a
fused pair counting as two) accepted on the micro-op port per cycle, with
``uop_ready_i`` high, over the cycles from the first to the last accepted
micro-op of a measured loop or code region. The targets are 7.2 micro-ops a
cycle from the micro-op cache on hot loops, 3.5 instructions a cycle through
legacy decode on straight-line code that hits in the L1 but not in the
micro-op cache, and, with the taint policy on, within 3% of the policy-off
figure on code without untrusted loads.
