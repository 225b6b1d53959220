=======================================
gz_btb: Main BTB and Indirect Predictor
=======================================

1 Design
========

gz_btb holds 4,096 branches of the code being run and a 512-entry indirect
target predictor. A lookup at P0 covers the whole 64-byte line of the request
PC and is answered at P2 with up to eight branches, one for each way of each
32-byte region. Entries are written only at commit, through a training port.

The BTB is split into two banks selected by VA[5], so each bank holds the
branches of one 32-byte region of a line. A bank has 512 sets indexed by
VA[14:6] and 4 ways. Each way of a bank is one ``gz_ram_sp`` of 512 entries
of 96 bits, built from 2 rows of 3 columns of the 256x32 single-port macro
(6 macros a way, 48 in all). Two 256x256 macros a way would also hold the
entry, at more than twice the area. The valid bits are kept in 4,096 flops,
so a flush clears them in one edge and no sweep is needed after reset or a
flush.

An entry holds the fields in the following table. The length takes two bits
of the tag, so that an entry still fits three macro columns. gz_nextpc forms
a call's link and a conditional's fall-through address from it. A fused
``auipc`` and ``jalr`` pair is trained at its ``jalr``, two halfwords after
the ``auipc``, with the length of the ``jalr`` alone (``CfiLen4``, or
``CfiLen2`` for ``c.jalr``). Its block then ends at the ``jalr``, where the
aligner and the micro-op cache check the predicted slot, and the link is
still the address after the pair.

.. list-table:: BTB entry.
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Contents
   * - ``tag``
     - 18
     - VA[63:15] folded by XOR, bit i into bit i mod 18
   * - ``offset``
     - 4
     - halfword of the branch in its 32-byte region
   * - ``kind``
     - 3
     - ``gz_cfi_e`` of the branch
   * - ``len``
     - 2
     - ``gz_cfi_len_e`` of the branch
   * - ``priv``
     - 2
     - privilege that trained the entry
   * - ``domain``
     - 4
     - domain that trained the entry
   * - ``target``
     - 63
     - target VA[63:1]

2 Ports
=======

The ports are listed in the following table. All types are those of
``gz_pkg`` and are also module type parameters.

.. list-table:: Ports of gz_btb.
   :header-rows: 1
   :widths: 24 8 22 46

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``flush_i``
     - in
     - logic
     - one-cycle pulse that invalidates every BTB and indirect entry
   * - ``req_i``
     - in
     - ``gz_pred_req_t``
     - P0 lookup of the line of ``pc`` under ``priv`` and ``domain``
   * - ``path_hist_i``
     - in
     - logic [15:0]
     - path history that indexes the indirect lookup of ``req_i``
   * - ``rsp_o``
     - out
     - ``gz_btb_rsp_t``
     - P2 answer, from registers
   * - ``train_i``
     - in
     - ``gz_btb_train_t``
     - allocation, update or removal of one branch
   * - ``train_ready_o``
     - out
     - logic
     - ``train_i`` is taken in this cycle when valid
   * - ``ind_train_i``
     - in
     - ``gz_ind_train_t``
     - training of the indirect predictor for one block
   * - ``ind_train_ready_o``
     - out
     - logic
     - always 1

3 Lookup
========

At P0 the set address of ``req_i.pc`` is driven to all eight way macros. At
P1 each way's entry is compared with the request. A way hits when its valid
bit is set, its tag equals the tag of the request and both ``priv`` and
``domain`` equal those of the request. The hits and their fields are
registered and presented at P2, so ``rsp_o`` leaves flops. Slot ``4b + w`` of
``rsp_o.slot`` holds way ``w`` of bank ``b``, its ``offset`` is the halfword in
the line (bank in bit 4), and the fields of a slot without a hit are zero.
``rsp_o.valid`` is set two cycles after every valid request.

Two probe signals are kept for the testbench. ``way_hit`` holds the hits
answered at P2, and ``foreign_match`` the ways whose tag matched but whose
privilege or domain differed. An assertion checks that no answered hit is
foreign.

``rsp_o.meta`` holds the lost-way flags (bits 15:8, slot order, section 5)
and ``way_hit`` (bits 7:0) of the lookup. Training does not use it.

4 Training
==========

A transfer on ``train_i`` is registered when it is accepted and then passes
three stages. In T0 it reads all four ways of its set. In T1 it compares them
with the tag and offset of the branch, whatever privilege or domain they
carry. In T2 it writes the chosen way and sets its valid bit. The way is the
one that matched. Without a match it is the lowest invalid way, and in a full
set it is given by a 2-bit counter that advances on every such replacement. A
removal (``remove`` = 1) ends in T1, where it clears the valid bit of the
matching way.

Because a branch is found by its tag and offset alone, a branch retrained
under another privilege or domain replaces the old owner and never occupies
two ways.

``train_ready_o`` is low while a transfer is in T0 or T1, so one transfer is
taken every three cycles and the write of one transfer lands before the read
of the next. A transfer is never dropped for lack of room, because the
back-pressure holds it at the port.

5 Training and Lookups on One Port
==================================

Each way macro has one port. A training read takes all four ways of its bank,
because T1 compares them all, and a training write takes only the way it
writes. A lookup in the same cycle is served as listed in the following table
for a transfer accepted in cycle a, and the other bank always answers
normally.

.. list-table:: Effect of a transfer accepted in cycle a.
   :header-rows: 1
   :widths: 26 74

   * - Lookup issued in
     - Answer for the bank of the branch
   * - a + 1
     - no hit in any way (T0 read), unless the lookup is of the set being
       read
   * - a + 2
     - the state before the transfer, or after it for a removal
   * - a + 3
     - for a lookup of the set being written, the state after the transfer;
       for a lookup of another set, no hit in the way being written and the
       normal answer in the other three ways (T2 write)
   * - a + 4 and later
     - the state after the transfer

A lookup in cycle a + 1 of the set that the T0 read is reading shares that
read and answers normally, because both need the same row. Without this, a
loop's closing branch whose training was accepted one cycle before the next
lookup of its own line kept losing that lookup, was mispredicted again and
trained again, on every iteration.

In cycle a + 3 the written way's macro is busy with the write. A lookup of the
set being written takes that way's new entry from the T2 write register,
which holds it until the next transfer reaches T2, and the valid bit it
compares with is already set. The written branch is therefore predicted from
the cycle of its write, which keeps the loop case above from returning at
a + 3. A lookup of another set loses only that way of its own set, and a
branch held there is predicted as absent. A lost way is reported in
``rsp_o.meta`` (bit ``8 + 4b + w``), and a lost bank sets all four bits of
its bank.

The cost is that each trained branch takes at most one bank of one lookup in
T0 and one way of one lookup in T2, and each removal at most one bank of one
lookup. The forwarding needs a 2-to-1 multiplexer on the entry of each way
at P1 and two flags per way. The other choice, a lookup that wins and a
write that waits, would need a queue and could hold training off while
prediction runs every cycle.

6 Flush and Reset
=================

A flush pulse in cycle f clears every valid bit of the BTB and of the
indirect predictor at the edge that ends f, and also clears the P2 registers
of the lookup in P1. Every lookup issued in cycle f - 1 or later therefore
answers no hit until new entries are trained. A transfer accepted in cycle f
or earlier whose write has not landed is dropped, which leaves the same state
as the write followed by the flush. The dropped transfer leaves T0 and T1 at
the flush edge, so ``train_ready_o`` is high in cycle f + 1. A training
transfer that is valid and not yet accepted may be withdrawn in cycle f,
because gz_nextpc withdraws a waiting write of a block whose domain is no
longer current in a flush cycle, and the flush clears whatever that write
would have set. At every other time a transfer is held
until it is accepted (``a_train_stable``). Reset acts as a flush and also
empties the lookup pipeline.

7 Indirect Predictor
====================

The indirect predictor (``gz_btb_ind``) has 512 entries. It is indexed by
VA[9:1] of the block start PC XOR the path history folded into 9 bits (bit i
into bit i mod 9), and tagged by VA[63:10] folded into 10 bits in the same
way. An entry holds the tag, ``priv``, ``domain`` and the target VA[63:1] in a
``gz_ram_1r1w`` of 512 x 79 bits (16 register-file macros), a 2-bit confidence
counter in a second ``gz_ram_1r1w`` of flops, and a valid bit in flops.

The entry is read at P0. The counter and valid bit are read at P1, at an
index hashed again from the registered PC bits and path history, so the late
P0 path history reaches only the macro addresses, which are held at zero
between lookups. Their writes land one cycle
after the training transfer, so a lookup sees exactly the counter and valid
bit of the cycle in which its entry was read. An allocation in the cycle of a
flush sets no valid bit. At P2 ``ind_hit`` is set when the entry is valid and
its tag, privilege and domain equal those of the request, and ``ind_target``
is its target (zero without a hit). gz_nextpc uses the answer for indirect
jumps that are not returns.

``rsp_o.ind_meta`` records the lookup as listed in the following table, and
gz_nextpc returns it in ``ind_train_i.meta``.

.. list-table:: Indirect meta.
   :header-rows: 1
   :widths: 16 20 64

   * - Bits
     - Field
     - Meaning
   * - 14
     - ``indexed``
     - the lookup was answered, so ``index`` names the entry it read
   * - 13
     - ``valid``
     - the lookup was answered and no flush came between
   * - 12
     - ``hit``
     - ``ind_hit`` of the lookup
   * - 11
     - ``occupied``
     - the indexed entry was valid
   * - 10:9
     - ``conf``
     - confidence counter of the indexed entry, 0 when ``occupied`` is 0
   * - 8:0
     - ``index``
     - entry that was read

Training writes the entry named by ``index`` whenever ``indexed`` is set,
also when a flush cleared ``valid``. The path history of a training transfer
is the history after every older block (``rsp_o.hist`` of gz_tage), while the
lookup was indexed with the lookup path history, which lacks the two youngest
blocks, so hashing the training's own history would put the allocation where
no later lookup of the block looks. Only a transfer with ``indexed`` clear,
which had no lookup at all, hashes ``block_pc`` and ``path_hist``. The fetch
unit never sends one, because every block that P0 allocates is looked up and
its answer is written into the FTQ one cycle after P2 with its meta, so the
lookup index of every indirect jump is kept in the FTQ metadata without a
field of its own. The rules are those of the following table. The write
port is free every cycle, so ``ind_train_ready_o`` is always 1, and a write
is seen by lookups issued from the next cycle on.

.. list-table:: Indirect training.
   :header-rows: 1
   :widths: 30 16 54

   * - Lookup
     - Mispredict
     - Action
   * - hit
     - 0
     - confidence + 1, saturating at 3
   * - hit, confidence above 0
     - 1
     - confidence - 1
   * - hit, confidence 0
     - 1
     - replace target, owner and tag, confidence 1
   * - miss, entry free or confidence 0
     - 1
     - allocate, confidence 1
   * - miss, entry confident
     - 1
     - confidence - 1
   * - miss
     - 0
     - none
   * - no lookup record (``valid`` clear)
     - 1
     - allocate, confidence 1

The counters are updated from the values in the meta. Two trainings of one
entry in flight together therefore keep only the later update. A flush in P1
clears ``valid``, ``hit``, ``occupied`` and ``conf`` of the lookup's meta,
and the counter of a free entry is answered as 0, because it may never have
been written.

8 Verification
==============

The testbench ``dv/btb/tb_gz_btb.sv`` drives random lookups and training
against a reference map from branch address to kind, length, target,
privilege and domain, from which every lookup's expected hits and foreign matches are
derived. The lines are chosen so that a tag is exact, and several lines share
each set. In the exact runs no set holds more than four branches and the
answer must equal the map. With ``+overflow`` a set can hold six, and for a
set that has overflowed since the last flush every hit must still be in the
map and unique. The bench also keeps the way that each branch takes, from the way choice
of section 4 with its own replacement counter, so the port collisions of
section 5 are applied way by way: the shared T0 read, the way lost to a
write and the written entry answered to a lookup of its set. The flush rule
of section 6 is applied to the expected answers, and a flush also cancels
the reads and writes of the transfers it drops. Every answer's
``rsp_o.meta`` must hold the expected lost ways and the answered hits. ``train_ready_o`` is checked in every cycle against sections
4 and 6.
The indirect runs keep a reference table built from the rules of section 7
and check ``ind_hit``, ``ind_target`` and every field of ``ind_meta`` on
every answer, and check the allocation and the written index of every
indirect training against the reference. The training carries a path
history that differs from the lookup path, as in the fetch unit. Every run issues a lookup and a transfer in the first cycle
after each reset, and in the indirect runs that transfer is an indirect
training without a lookup record.

The tests are listed in the following table. Each one passes with ``make
BUILD=build/NAME test-TEST``.

.. list-table:: Tests of gz_btb.
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Contents
   * - ``btb_random_1``
     - 20,000 cycles, exact sets, back-pressure and port collisions
   * - ``btb_overflow_flush_2``
     - overflowing sets and flushes
   * - ``btb_overflow_reset_3``
     - overflowing sets, flushes and resets in traffic
   * - ``btb_ind_4``
     - indirect training with moving targets and flushes
   * - ``btb_ind_reset_5``
     - indirect training, flushes and resets in traffic

Each BTB run fails unless it saw hits, foreign matches, lookups that lost
their port, a hit in a bank that lost one way to a write, a hit on the entry
being written and training held off by ``train_ready_o``. Each indirect run
fails unless it saw 100 indirect hits, and with flushes unless it saw an
allocation after a lookup that a flush cut short. With the matching options a run must also
see overflowed sets, flushes and resets.

9 Synthesis
===========

The unit alone was synthesized at the slow corner by ``make synth-gz_btb``
once the RAM wrapper built deep tables from 64-deep register files, with the
results of the following table. Area is in um2 and includes the macros, and
slack is in ps.

.. list-table:: Synthesis of gz_btb.
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Cells
     - 43,914
   * - Registers
     - 6,737
   * - Macros
     - 64 (48 SRAM, 16 register file)
   * - Area
     - 26,200 (macros 20,180)
   * - Worst slack at 400 MHz
     - +14.0
   * - Layout estimate of the spare time
     - +25

The 16 register files of the indirect targets stand in eight rows of two,
and the write data of one column reaches the same pins of all eight rows.
The worst path runs from ``ind_train_i`` through two cells, the second of
which drives those eight macro pins unbuffered, to the write data of a
target macro. With eight 128-deep macros the worst path ran from ``path_hist_i``
through the indirect index to the confidence read register, at +214.3 ps
and an estimate of +63 ps, before the write forwarding of section 5 was
merged, which gave +156.2 and +33 on its own. A first version, which drove every way's address
from one multiplexer per bank, missed by 88 ps on the unbuffered address
nets, so each way now has its own address multiplexer with its own select
registers.

10 Limitations
==============

The 18-bit tag aliases lines whose upper address bits differ in a folded
pattern, and such a line can take another line's branches. A lookup that
loses its bank to a training read predicts that region as if it held no
branch, and one that loses a way to a write misses the branch in that way.
Training runs at one branch every three cycles.
