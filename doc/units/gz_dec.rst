=====================
gz_dec: Decode Stage
=====================

1 Design
========

gz_dec is stage D0 of the legacy path. It takes a group of up to four
instructions from the aligner, decodes them in four identical lanes, fuses
adjacent pairs, packs the resulting micro-ops into the low lanes of a bundle
and registers that bundle for the micro-op queue. A group is decoded in the
cycle in which it is accepted and appears at the output on the next edge.

Besides the output register the unit keeps one halt bit. Lanes behind an
exception micro-op are dropped, the bit is set, and until the next flush every
group is accepted and discarded, so nothing younger than an exception
micro-op reaches the queue. An illegal encoding is found only here, which is
why the rule is kept in decode and not in the aligner.

The unit is made of four modules and a package, listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``gz_dec``
     - four lanes, the fusion block, the output register and the handshakes
   * - ``gz_dec_lane``
     - one decoder for RV64IMAFDC, Zicsr, Zifencei, the privileged
       instructions and the landing pad, with its exception micro-ops
   * - ``gz_dec_rvc``
     - expansion of a 16-bit encoding into its 32-bit equivalent, and the
       immediate and register fields read from the 16-bit encoding
   * - ``gz_dec_fuse``
     - detection of the three fused pairs and compaction of the lanes
   * - ``gz_dec_pkg``
     - decode types, encodings and the floating-point groups (fused
       multiply-add and OP-FP) that the lanes call

2 Ports
=======

The ports of ``gz_dec`` are listed in the following table. Every module takes
the configuration ``Cfg`` and its port structs as type parameters
(``inst_t``, ``group_t``, ``uop_t``, ``out_t``, ``kill_t``).

.. list-table::
   :header-rows: 1
   :widths: 24 8 20 48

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
     - back-end redirect, drops the output register and the group of the
       same cycle
   * - ``kill_i``, ``ftq_head_i``
     - in
     - ``gz_kill_t``, ``gz_ftq_idx_t``
     - front-end kill and FTQ head; the lanes of the group that a partial
       kill covers are dropped, and a kill of the block whose exception
       micro-op halted decode ends the halt
   * - ``ftq_head_lap_i``
     - in
     - logic
     - lap of the FTQ head
   * - ``dec_group_i``
     - in
     - ``gz_dec_group_t``
     - up to four instructions in lanes 0 to 3 without gaps
   * - ``dec_group_ready_o``
     - out
     - logic
     - the group is taken at the next edge
   * - ``dec_bundle_o``
     - out
     - ``gz_dec_out_t``
     - registered micro-ops in lanes 0 to 3, with ``block_end`` set on the
       last micro-op of each fetch block
   * - ``dec_bundle_ready_i``
     - in
     - logic
     - the merge stage takes the bundle at the next edge

3 Operation
===========

3.1 Decode lanes
----------------

Each lane decodes a 32-bit word with one case on the major opcode. The decode
yields the operation, the register file of each operand, an immediate format,
and whether bits 14:12 are a rounding mode. Two copies of this decode run in
every lane, one on the fetched word and one on the expansion of a compressed
encoding (bits 1:0 not equal to 11), and the result is selected at the end by
the encoding length. The 32-bit path therefore never waits on the expansion.

The immediate and the register indices of a compressed encoding are read from
the 16 bits directly by ``gz_dec_rvc``, beside the expansion, so the expansion
feeds only the operation and the operand register files. The immediate of a
32-bit encoding is formed from the fetched word by the format of its own
decode. The illegal flag of a compressed encoding is the expansion's own
reserved-encoding flag, because every legal expansion decodes without an
exception. For the same reason ``rm``, ``aq``, ``rl`` and ``rs3`` come from
the 32-bit decode alone. Assertions in ``gz_dec_lane`` compare the fields
read from the halfword with the decode of its expansion. ``instr``, ``rvc``
and ``len`` describe the encoding as fetched. ``pos``, ``lap``, ``pc`` and
``pred_taken`` are copied, ``pred_target`` is cleared when ``pred_taken`` is
low, and ``taint`` is zero, because gz_taint sets it.

3.2 Compressed expansion
------------------------

Every RV64C encoding is expanded, including c.ld, c.sd, c.ldsp and c.sdsp in
the slots that RV32 gives to single-precision loads and stores, and the
double-precision c.fld, c.fsd, c.fldsp and c.fsdsp. Hints expand to their base
operation (for example c.addi with a zero immediate, c.slli with ``rd`` x0 and
c.srli with a zero shift amount). The reserved encodings listed in section 4.4
of the Gazipur-IFU Interface Specification, quadrant 0 slot 100, and the
quadrant 1 c.subw and c.addw slots with bits 6:5 equal to 10 or 11 are
illegal.

3.3 Fusion and compaction
-------------------------

Lanes i and i+1 form a pair when both are valid without a fetch fault, have
the same FTQ index, are adjacent, and match one of the three pairs of section
4.5 of the Gazipur-IFU Interface Specification. The pair check reads the
fetched encodings and not the decoded micro-ops, so it runs beside the
expansion and decode. Each lane's encoding is classified as a first (lui,
auipc with a nonzero ``rd``, slli) or a second (addi, jalr, srli), with its
``rd`` and ``rs1`` fields. The encoding is classified both as a 32-bit and
as a 16-bit encoding, the register check of a pair is made for all four
combinations of lengths, and the lengths of the two lanes select the
result, so the length decode does not lie ahead of the register compares.
The candidates are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operation
     - Encodings
   * - lui
     - lui, c.lui with a nonzero immediate and ``rd`` other than x2
   * - auipc
     - auipc with a nonzero ``rd``
   * - slli
     - slli with bits 31:26 zero, c.slli
   * - addi
     - addi, c.addi, c.addi16sp with a nonzero immediate
   * - jalr
     - jalr with bits 14:12 zero, c.jalr
   * - srli
     - srli with bits 31:26 zero, c.srli

These are exactly the encodings that decode to the operation without an
exception. c.li, c.addi4spn and c.jr never meet the register rule and are not
listed. Assertions in ``gz_dec_fuse`` compare every pair with the decoded
operations and registers, and check that every decoded pair is found.

Adjacency is checked as equal line addresses and a line offset of the second
PC that follows the first by its length, which equals the full PC comparison
because a block never leaves its line. The offsets are compared bit by bit
rather than through a sum, so no carry chain lies on the pair path. The first operations and the second operations are
disjoint, so two pairs never share a lane.

The fused immediate of lui with addi and of auipc with jalr is the sum of both
immediates. Because the upper immediate has its low 12 bits clear, the sum is
formed as the 12-bit immediate below the sign-extended difference of the
20-bit upper field and the sign of the 12-bit one. Both are taken from the
encodings. The upper field less one is formed from the first encoding alone,
and the sign of the second selects it, so the sign never ripples through a
subtraction. A fused micro-op starts from the first lane's micro-op, and only
``fused``, ``len``, ``op``, ``imm``, ``pred_taken``, ``pred_target`` and
``taint`` are replaced, so the pair select drives only those fields.

The second lane of each pair is dropped, and every kept lane moves down by the
number of pairs before it. At most i/2 lanes are dropped below lane i, so
output lane j is taken from input lane j to 2j. With four lanes this is at
most a two-input select per output lane. The pairs below each lane are
counted one-hot, and an output lane takes the plain or the fused micro-op of
an input lane by one select, so no adder, compare or second select lies
between the pair flags and the payload.

The payload select is steered by the pairs alone and not by the valid or live
lanes, because a fetch fault and the illegal flag would otherwise drive every
payload bit. Lanes that are not seconds land on distinct output lanes, so a
valid output lane still receives its own micro-op. An output lane that comes
out invalid may carry the payload of a dropped lane and is cleared behind the
output register (section 3.5).

3.4 Exception micro-ops
-----------------------

The decode lanes give every exception micro-op its decoded fields and set
only ``exc_valid`` and the cause, because the illegal flag is the deepest
decode result and the fetch fault steers the pair checks. ``exc_tval`` of
every lane holds ``fault_addr``. After the output register the operation,
operands, immediate, ``rm``, ``aq`` and ``rl`` of an exception micro-op are
cleared, an illegal encoding takes its encoding as ``exc_tval``, a fetch
fault has its ``instr``, ``len`` and ``rvc`` cleared, and the cause and
``exc_tval`` of any other micro-op are cleared, so the bundle shows the
values below.

An instruction with a fetch fault becomes ``OpException`` with cause 12 for a
page fault and 1 for an access fault, and ``exc_tval`` is the instruction's
``fault_addr``. An illegal encoding becomes ``OpException`` with cause 2 and
``exc_tval`` equal to the encoding. An exception micro-op has no valid
operand, a zero immediate and zero ``rm``, ``aq`` and ``rl``, and is never
fused.

The decode choices that the interface specification leaves open are listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Decode
   * - fetch-fault micro-op
     - ``instr``, ``len`` and ``rvc`` are zero, because the encoding may not
       be known
   * - ``rm`` of floating-point loads and stores
     - zero, since bits 14:12 give the width there
   * - ``rm`` of OP-FP and fused multiply-add
     - bits 14:12 for every operation of these opcodes
   * - ``ecall``, ``ebreak``, ``sret``, ``mret``, ``wfi``
     - the exact encoding, any other bit set is illegal
   * - ``sfence.vma``
     - ``rd`` must be x0
   * - ``fence`` and ``fence.i``
     - the reserved ``rd``, ``rs1`` and immediate fields are ignored
   * - ``lr.w``, ``lr.d``
     - a nonzero ``rs2`` field is illegal
   * - ``fsqrt``, conversions, ``fmv``, ``fclass``
     - an ``rs2`` field outside the listed values is illegal

3.5 Output register and flush
-----------------------------

``dec_group_ready_o`` is high when the output register is empty or the queue
takes it. A group is taken when it has a valid lane, the ready is high and
``flush_i`` is low. In a flush cycle the output register is cleared and the
group is not taken, whatever the handshakes show. Only the lane valid bits
are reset, and the payload is written when a group is taken.

The registers of the unit are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Register
     - Reset
     - Contents
   * - ``valid_q``
     - 0
     - valid bit of each output lane, cleared when the queue takes the bundle
   * - ``halted_q``
     - 0
     - set by a taken group with an exception micro-op, cleared by a flush
   * - ``uop_q``
     - none
     - micro-op payload of each output lane
   * - ``filled_q``
     - none
     - lanes that were valid when the payload was written, written with it

A payload lane whose ``filled_q`` bit is clear is shown as all zeros.

Lanes behind an exception are found on the decoded lanes before compaction,
which gives the same result as on the packed lanes because an exception is
never fused. Only lanes ahead of the first exception enter the compaction as
valid.

The aligner hands on its group without applying the kill of the cycle. A lane
whose block a kill covers is compared with the kill beside the decoders and
enters the compaction as not live, so the kill reaches the valid bits of the
output register and none of the payload selects. A kill with ``all`` set
spares the corrected block and every older one. The FTQ head can pass a
block that the micro-op cache delivered while its decoded copy is still on
the decode path. The lap of its index then reads as older than the head, and
no kill covers its lanes, which gz_merge drops. The lap of the head comes
from gz_ftq on ``ftq_head_lap_i``. Killed lanes therefore always form the
younger end of the group. A pair never spans two blocks, so no pair is split
by a kill.

4 Timing
========

The target is the clock of 400 MHz at the ASAP7 slow corner, with inputs
arriving at 1,000 ps. The decode keeps the wide selects short as follows:

- the immediate and register fields of a compressed encoding do not pass
  through the expansion, and the 32-bit decode does not pass through the
  expansion select (section 3.1);
- the fused upper immediate selects a precomputed decrement;
- the live lanes are kept out of the payload select, so the illegal flag
  does not reach the wide selects;
- the adjacency of a pair is checked bitwise, and the register checks of a
  pair are made for every combination of lengths;
- the kill compare of the exception halt is kept off the exception flag;
- a fetch fault clears the fields of its lane after the output register
  (section 3.4), because the 130 or so fields it clears would otherwise lie
  on the path from the fault through the pair check into the payload;
- the compaction picks its lanes one-hot.

The synthesis and layout figures of the unit are given in the Gazipur-IFU
Implementation, sections 5.7 and 6.4. The worst path of ``make
synth-gz_dec`` runs from the encoding of lane 1 to the payload register of
lane 2 (20 cells). The fan-out of about 170 of the payload selects is not
buffered in synthesis, and the slack of these paths moves by some 30 ps
between runs. Adding the lap to every lane moved the worst slack by 72 ps,
more than the seed spread of 24 to 58 ps of this unit, for a cause that is
not known.

5 Verification
==============

The testbench ``tb_gz_dec`` drives random groups and compares each bundle
lane with the reference decode (``gz_ref_decode``) and the reference fusion
(``gz_ref_fuse``). Fetch faults, block membership, adjacency and compaction
are modelled in the testbench. It randomizes valid lane counts, idle cycles,
backpressure, flushes, fetch faults, prediction fields and taint, and a cycle
watchdog fails a run that stops moving. Assertions in every module check the
handshakes, the lanes without gaps, pairs in one block, the micro-op count,
and in every lane the fields read from a halfword against the decode of its
expansion. The testbench drives partial kills only while decode is not
halted, so the end of a halt by a kill is checked only at the top level.

The tests are listed in the following table. Each is run by ``make test-NAME``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - ``dec_rvc_sweep``
     - every 16-bit value once, quadrant 3 values as the low half of a 32-bit
       encoding with a random upper half, no flush and no fault
   * - ``dec_random``
     - 40,000 groups of random encodings biased to each opcode and function
       field, with pairs mixed in, and every operation that decode can
       produce must appear
   * - ``dec_random_stall``
     - 20,000 groups with the queue ready 30 % of cycles and 5 % flushes,
       with the same operation check
   * - ``dec_fusion``
     - 20,000 groups, mostly candidate pairs in 32-bit and compressed forms,
       with register mismatches, x0, split blocks, gaps and group boundaries
   * - ``dec_kill``
     - 40,000 groups with the queue ready 50 % of cycles and a partial kill
       of a block in the group in 10 % of cycles, whose lanes the model
       drops. At least 100 lanes must be dropped by a kill

The testbench was checked by deliberate test bugs, each applied to a copy of
the RTL outside the repository and run with the seed and options of the test
named beside it, against the reference package. They are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Deliberate test bug
     - Test
     - Result
   * - c.srai expanded as a logical shift
     - ``dec_rvc_sweep``
     - failed
   * - fusion ignores the FTQ index
     - ``dec_fusion``
     - failed
   * - rounding mode not checked on fsqrt
     - ``dec_random``
     - failed
   * - flush does not clear the output register
     - ``dec_random_stall``
     - failed
   * - compaction skips the pair in lanes 0 and 1
     - ``dec_fusion``
     - failed
   * - landing-pad label shifted as an upper immediate
     - ``dec_random``
     - failed
   * - fused upper immediate without the sign borrow
     - ``dec_fusion``
     - failed
