=================================================
gz_tage: TAGE Conditional Predictor and Histories
=================================================

1 Design
========

gz_tage predicts the directions of the first and second conditional branch of
each fetch block and keeps the speculative global and path histories. It is a
TAGE predictor with a bimodal base and four tagged tables whose history
lengths grow roughly geometrically. A tagged entry covers the two conditional
slots of a block, by block start and history, so one lookup answers both
branches of a block. The base (``gz_tage_base``) is indexed by the line and
holds a counter for every halfword of its two 32-byte regions, so a branch
has one base counter whatever block it is met in.

The tables are listed in the following table. The base and the tagged tables
sit in ``gz_ram_1r1w``, whose read port serves prediction and whose write
port serves training and the table's sweep after reset, so training never
blocks a lookup. The usefulness counters are flops in ``gz_tage_useful``, because the
usefulness reset clears one bit of every counter in a single cycle.

.. list-table:: Tables of gz_tage.
   :header-rows: 1
   :widths: 14 12 12 32 30

   * - Table
     - Entries
     - History
     - Entry
     - Storage
   * - base
     - 256 lines
     - none
     - 32 2-bit counters, one for each halfword of the line
     - 4 register-file macros
   * - T1
     - 1,024
     - 8
     - valid, 9-bit tag, two 3-bit counters
     - 4 register-file macros
   * - T2
     - 1,024
     - 20
     - as T1
     - 4 register-file macros
   * - T3
     - 1,024
     - 51
     - as T1
     - 4 register-file macros
   * - T4
     - 1,024
     - 128
     - as T1
     - 4 register-file macros
   * - usefulness
     - 4 x 1,024
     - none
     - 2-bit counter
     - 8,192 flops

The macros are 64x64 register files (Implementation, section 6.3). A
counter predicts taken when its upper bit is set (a 3-bit counter from 4 up,
a 2-bit counter from 2 up). A 3-bit counter of 3 or 4 is weak.

2 Ports
=======

The ports are listed in the following table. All types are those of
``gz_pkg`` and are also module type parameters.

.. list-table:: Ports of gz_tage.
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``req_i``
     - in
     - ``gz_pred_req_t``
     - P0 lookup of the block that starts at ``pc``
   * - ``btb_rsp_i``
     - in
     - ``gz_btb_rsp_t``
     - P2 answer of gz_btb to the same lookup, whose conditional hits pick
       the base counters (section 4)
   * - ``rsp_o``
     - out
     - ``gz_tage_rsp_t``
     - P2 answer: directions, meta and the history before the block
   * - ``hist_update_i``
     - in
     - ``gz_hist_update_t``
     - history update of a block, or a repair from a checkpoint
   * - ``path_hist_o``
     - out
     - logic [15:0]
     - path history for the indirect lookup of ``req_i`` in gz_btb
   * - ``train_i``
     - in
     - ``gz_tage_train_t``
     - commit-time training of one block, sent only while ``train_ready_o``
       is high
   * - ``train_ready_o``
     - out
     - logic
     - a transfer may be sent in this cycle, from a register (section 6)
   * - ``ready_o``
     - out
     - logic
     - always high, kept for the interface (section 6)

3 Histories
===========

The global history has 128 bits with the newest outcome in bit 0, and the
path history has 16 bits. A step (``gz_hist_step_t``) changes them as
follows:

- with ``cond_count`` 1, ``last_taken`` is shifted into the global history;
- with ``cond_count`` 2, a 0 and then ``last_taken`` are shifted in, because
  only the last conditional branch of a block can be taken;
- with ``taken`` set, the path history becomes its value shifted left by two
  bits XOR ``target[16:1]``.

An update with ``restore`` = 0 applies its step to the current histories. An
update with ``restore`` = 1 loads ``hist`` and applies its step to that. The
registers change at the edge that ends the update's cycle.

gz_nextpc presents the update of a block in the cycle after that block's
answer, which is the cycle in which the next block is answered. The history
of an answer (``rsp_o.hist``) therefore includes an update presented in the
same cycle, so it is exactly the history before the answered block. An update
must not be presented in the cycle of its own block's answer.

The lookup at P0 is indexed with the same value, except in the cycle of a
repair. The folded histories are registers that each step moves by the bits
it shifts in and out, which takes a few gates, while folding a checkpoint
takes a full XOR tree that cannot reach the table address in the same cycle.
A lookup in the cycle of a repair is therefore indexed with the history from
before the repair, and the following lookups with the repaired one. In
steady state a block is indexed with a history that lacks the two blocks
still in P1 and P2. The index and tag of every lookup are recorded in the
meta, so training touches exactly the entries that the prediction read.
``path_hist_o`` is the path history of the lookup index, so in the cycle of
a repair it also holds the value from before the repair. It is
combinational from ``hist_update_i``.

4 Lookup
========

At P0 the indices and tags are hashed from ``req_i.pc`` (VA) and the lookup
histories (G global, P path). The fold f(H, L, W) XORs bit i of H, for i below
L, into bit i mod W. Table t has history length L(t). The hashes are listed in
the following table.

.. list-table:: Hashes.
   :header-rows: 1
   :widths: 22 78

   * - Value
     - Hash
   * - base line
     - VA[13:6] XOR VA[21:14]
   * - index of table t
     - VA[10:1] XOR VA[20:11] XOR f(G, L(t), 10) XOR f(P, min(L(t), 16), 10)
   * - tag of table t
     - VA[9:1] XOR VA[29:21] XOR f(G, L(t), 9) XOR (f(G, L(t), 8) shifted left
       by one)

At P1 each tagged entry hits when it is valid and its tag equals the lookup
tag, the usefulness counters are read from the registered indices, and the
base row of the line is registered whole. At P2 the provider is the
highest-numbered table that hits and the alternate is the next lower one that
hits, or the base. The base counter of slot 0 is that of the first
conditional hit of ``btb_rsp_i`` at or after the start offset of the block,
and that of slot 1 the counter of the second, the lower hit index first
where two hits share an offset. These are the ranks by which gz_nextpc gives
a slot its direction. A slot without such a hit takes a counter of 1. gz_btb
answers bank b in hits 4b to 4b + 3, each at an offset in region b, and the
ranks rely on it, which an assertion checks. Each slot is predicted by the
provider's counter, or by its base counter when no table hits.
``rsp_o.valid`` is set two cycles after every valid request. The path from
``btb_rsp_i`` to ``rsp_o`` has no register, as both answer the same P2
cycle.

The meta records everything that training needs, as listed in the following
table. Bits above 126 are zero.

.. list-table:: Meta of gz_tage.
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Meaning
   * - 126
     - ``valid``
     - set on every answered lookup
   * - 125:123
     - ``provider``
     - provider table (0 base, 1 to 4 T1 to T4)
   * - 122:120
     - ``alt``
     - alternate table, below the provider
   * - 119:114
     - ``provider_ctr``
     - the provider's counters, slot 1 above slot 0
   * - 113:108
     - ``alt_ctr``
     - the alternate's counters when it is a tagged table
   * - 107:104
     - ``base_ctr``
     - the base counter of each slot
   * - 103:96
     - ``useful``
     - usefulness of the indexed entry of each table, T4 highest
   * - 95:60
     - ``tag``
     - lookup tag of each table, T4 highest
   * - 59:20
     - ``index``
     - index of each table, T4 highest
   * - 19:18
     - ``base_seen``
     - the slot's rank held a conditional hit
   * - 17:8
     - ``base_offset``
     - halfword offset in the line of that hit, 0 without one
   * - 7:0
     - ``base_line``
     - base line

5 Training
==========

A training transfer is registered when it arrives. In the next cycle its
writes are decided and registered, in the cycle after that the tables are
written, and one cycle later the usefulness counters, so a transfer taken in
cycle a is seen by every lookup issued in cycle a + 3 or later. Every table
is written at the index of the meta from counters of the meta, so no table
is read for training. The slots with ``slot_valid`` set are updated as
follows:

- the provider's counter moves toward ``slot_taken`` (saturating), and the
  other slot's counter is kept, except as in section 5.2. A base counter is written alone, at the
  offset ``slot_offset`` of the transfer in the line of the meta, and every
  other counter of the row keeps its latest value (section 5.1);
- when the provider is a tagged table whose usefulness is 0 and whose counter
  for the slot is weak, the alternate's counter moves toward ``slot_taken``
  as well;
- when a slot's provider and alternate directions differ, the provider's
  usefulness rises by one if the provider was right and falls by one if it
  was wrong, and a fall wins over a rise between the two slots;
- when a valid slot has ``slot_mispredict`` set and the provider is not T4,
  the lowest table above the provider whose usefulness is 0 receives a new
  entry with the lookup tag and usefulness 0. A valid slot's counter is 4
  when it was taken and 3 when it was not, and the counter of a slot without
  an outcome is set as in section 5.2;
- when no such table exists, the usefulness of every table above the
  provider that is not 0 falls by one, and the allocation failure is counted.

Every 256th allocation failure clears one bit of every usefulness counter,
the upper bit and the lower bit in turn, starting with the upper bit. The
counter and the turn start from 0 and the upper bit at reset.

A table is written only where a counter moves or an entry is allocated. A
counter that is saturated toward the outcome does not move, so a transfer
whose counters are all saturated writes no table and no base counter. A
transfer whose meta is not valid is dropped. When two trainings of one entry
are in flight together and both write it, only the later update is kept,
because each rewrites the entry from its own meta.

5.1 Base counters
-----------------

A base counter moves from the value in the meta when the meta recorded a
hit at the same offset for that slot (``base_seen`` set and ``base_offset``
equal to ``slot_offset``). Otherwise the branch was not in the BTB answer of
the lookup (a conditional that the back end found), and the counter moves
from 1. The write sets the register file's bit mask over the two bits of
each trained counter, so a transfer writes at most two counters of its row
and no counter from a copy. Blocks that share a line therefore never undo
each other's training, whatever their order of commit.

Two other ways were weighed. A merge buffer of recently trained rows would
have to hold every row written between a block's lookup and its training,
up to an FTQ of blocks, and compare each transfer with all of them. A read
of the row at training needs a second read port, which the 1R1W register
file does not have, or a second copy of the base. The bit mask costs no
storage and no cycle.

5.2 Slot without an outcome
---------------------------

A block that ends at a taken slot 0 gives slot 1 no outcome. The tagged
counters are kept by rank, so the provider's counter for slot 1 may be only
the placeholder of an earlier allocation, or may belong to another branch
once the BTB has gained a conditional ahead of it. Such a counter is weak
and can point against a branch that always goes one way. The branch that
holds slot 1 is found from the meta as follows:

- when the meta's slot 0 is at the transfer's ``slot_offset`` of slot 0,
  it is the meta's slot 1, known when ``base_seen`` of slot 1 is set;
- when the meta's slot 0 lies after that offset, so that a conditional new
  to the BTB has taken slot 0, it is the meta's slot 0;
- otherwise it is not known.

A new entry takes the provider's direction for slot 1 when the provider is a
tagged table whose counter is strong (0 to 2 or 5 to 7). Otherwise it takes
the direction of the branch's base counter when the branch is known, and
the provider's direction when it is not. An entry that is written anyway
(provider or alternate) turns a weak counter of slot 1 to 4 or 3 as the
branch's base counter points, when that branch is known and its base
counter is saturated (0 or 3). No table is written for this alone. Slot 0
keeps the rules of section 5.

6 Sweep
=======

After reset each table is cleared by a sweep of its own, which walks the
rows of its write port in order, one row a cycle. The base sweep writes
counters of 1 to lines 0 to 255, and each tagged sweep writes invalid
entries to rows 0 to 1,023. Every usefulness counter is cleared on the first
clock edge after reset.

Prediction and training work from the first cycle after reset. A lookup is
compared with the sweep rows of its P0 cycle. A base line at or above the
base sweep row answers counters of 1, and a tagged row at or above the
row of its table's sweep answers no hit. The meta holds these values, and
training then works as in section 5.

A sweep shares its table's write port with training. A sweep steps in
every cycle in which no training write goes to its table, and pauses for a
training write to a row that it has already cleared. A training write to a
row that the sweep has not yet cleared is left out, because the sweep would
erase it, and the sweep steps instead. The writes to the other tables and
the usefulness writes of that transfer still take place. The choice is made
in the write cycle from the registered writes of section 5, so a transfer
with saturated counters never pauses a sweep.

Training is never dropped for a sweep. A sweep that has paused for 32
cycles in a row sets ``train_ready_o`` low for the next cycle, so no
transfer is taken in that cycle, and two cycles later no training write is
made and every sweep steps. ``train_ready_o`` stays high in the two cycles
after a low one, because the free write cycle is already on its way. The
bounds of the sweep and of the wait for ``train_ready_o`` are listed in the
following table.

.. list-table:: Bounds of the sweep.
   :header-rows: 1
   :widths: 60 40

   * - Bound
     - Value
   * - Paused cycles of one sweep in a row
     - at most 34
   * - Cycles to clear one row
     - at most 35
   * - End of the base sweep after reset
     - within 8,960 cycles
   * - End of each tagged sweep after reset
     - within 35,840 cycles
   * - Cycles in a row with ``train_ready_o`` low
     - at most 1
   * - Cycles with ``train_ready_o`` low
     - at most one in any 35 cycles in a row

Assertions check the paused cycles in a row, the end of each sweep within
its bound, and the single low cycle of ``train_ready_o``. The figures hold
with a transfer in every cycle. While ``train_ready_o`` is low, the training
sequencer of gz_nextpc keeps the block at the head of the FTQ, and its
micro-BTB write, waiting. ``train_ready_o`` is high after reset and once
every sweep has ended.

In a steady loop whose counters have saturated, training writes no table,
so the sweeps step in every cycle and ``train_ready_o`` stays high. In
``tage_sweep_steady_12`` (``make test-tage_sweep_steady_12``) the sweeps end
1,050 cycles after reset with a transfer in every cycle, and no transfer
waits. Only a stream that moves a counter of one table in nearly every
transfer reaches the bounds. In ``tage_sweep_churn_13`` (``make
test-tage_sweep_churn_13``), where one entry is trained with a random
outcome in every cycle, the sweeps take 13,854 cycles and ``train_ready_o``
is low in 139 cycles. In ``tage_corr_reset_5`` (``make
test-tage_corr_reset_5``) eight of the sweeps end before the next reset and
the longest takes 1,228 cycles.

``ready_o`` is high in every cycle and is kept as a port for the units that
read it. The histories work during the sweep.

7 Verification
==============

The testbench ``dv/tage/tb_gz_tage.sv`` keeps a model of the histories written
from section 3, which holds the global history as a list of outcomes. It
checks ``rsp_o.hist`` and ``path_hist_o`` in every cycle. The history tests
mix updates, lookups and restores of six kinds of restart (a mispredicted
first or second branch, a jump target, an exception, a decode correction and
a return), with checkpoints taken from earlier answers. The learning tests
run a front end that follows the true path, presents each update in the
cycle after the answer, repairs the history after a wrong direction and
trains eight cycles later. The loop test repeats a loop of eight iterations
closed by a block with a never-taken and an alternating branch. The
correlated test repeats a random branch, two jumps and two branches that
repeat its outcome. Both must reach 90 % over the predictable branches of the
second half. The noise test mixes loops of 2 to 9 iterations at 32 addresses
with blocks of random branches and has no accuracy target. The usefulness
test runs eight blocks that differ only in VA[25:23], under a history that
never moves, so they compete for one entry of each table. Allocation then
fails often, and the test must see at least two usefulness resets. The
region test runs three blocks of one line, two of them entered in its first
region (at halfwords 0 and 6) and one in its second (at 18), with constant
conditionals at halfwords 3, 9, 13 and 20, and then a block elsewhere with a
random branch. From the middle of the run on, and 500 cycles after any
reset, the base counter in the meta of every valid slot of the three blocks
must point the way its branch goes. The rank test runs a block with a random
conditional at halfword 2 and a constant one at halfword 7, on eight lines in
turn for 4,000 cycles each, with the constant one turned on every round, and
drops the random one from 20 % of the answers, where its taken outcome ends
the block as a mispredict. The model must see new entries set from a base
counter, with the branch in the meta's slot 0 among them, and weak counters
turned (section 5.2), and the second half of the run must hold one
prediction of the constant conditional for every 32 cycles of the run, 2,000
in ``tage_rank_14``.

Each lookup gets a BTB answer at P2 that holds the conditionals of its line,
each in a way of the bank of its region, and branches of other kinds in the
ways left, so a block also sees conditionals before its start and after its
slots. In the noise tests the first conditional of a block is left out of 5
% of the answers, as after a BTB eviction, so a slot trains a counter that
its lookup did not read. The BTB answers and the resets in traffic draw from
random streams of their own, so the resets of a seed fall in the same cycles
whatever the unit predicts.

The learning and noise tests also keep a model of the tables written from
sections 4 to 6, with its own hashes, provider choice and training rules,
fed with its own record of each lookup, and ranks the conditional hits of
each BTB answer itself. Every answer after the reset must
equal the model's in its directions and in every field of its meta,
including the answers made during the sweep. The model plans the writes of
each training when the transfer is taken, walks its own row for each
table's sweep, and applies the holds and the left-out writes of section 6.
The model also predicts ``train_ready_o`` in every cycle, fails a sweep
that pauses more than 34 cycles in a row and a transfer that waits more than
one cycle at the head, and sends a transfer only while ``train_ready_o`` is
high. A transfer that the unit dropped would leave the
tables different from the model's, which every later answer is compared
with. Lookups start in the first cycle after reset. After a reset in traffic,
the trainings of blocks answered before it follow one a cycle from the first
cycle on, with the meta of their lookups. In the loop test, every taken
iteration of the loop branch issued from cycle 256 to cycle 1,023 after the
first reset is scored, and at least 90 % must be predicted taken. A unit
that predicted not taken during the sweep fails this check. Every learning
run must see the sweep pause for training at least once, and no sweep may
take longer than section 6 allows. The busy tests issue a lookup in every
cycle, so a training is due in every cycle, and must see the sweep end. The
steady test runs a loop of three blocks with constant conditionals, and from
cycle 256 to the end of the sweep no transfer may be held back and a
transfer must be taken in at least 95 % of the cycles. The churn test trains
one block with a random outcome under a history that never moves, and must
see ``train_ready_o`` low at least once. While more transfers wait than the FTQ
holds, the learning tests issue no lookup, as the front end would stall.

The tests are listed in the following table.

.. list-table:: Tests of gz_tage.
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Contents
   * - ``tage_hist_1``
     - 20,000 cycles of updates, restores and lookups
   * - ``tage_hist_reset_2``
     - the same with resets in traffic
   * - ``tage_loop_3``
     - loop learning check, also during the sweep
   * - ``tage_corr_4``
     - correlated learning check
   * - ``tage_corr_reset_5``
     - correlated learning check with resets in traffic
   * - ``tage_noise_6``
     - loops of 2 to 9 iterations at 32 addresses between random branches,
       with conditionals missing from 5 % of the BTB answers
   * - ``tage_noise_reset_7``
     - the same with resets in traffic
   * - ``tage_useful_8``
     - eight blocks competing for one entry of each table, at least two
       usefulness resets
   * - ``tage_sweep_busy_9``
     - the blocks of ``tage_useful_8`` with a training due in every cycle,
       the sweep ends and no transfer is dropped
   * - ``tage_region_10``
     - region test, three blocks of one line whose constant conditionals
       must all be learned in the base
   * - ``tage_region_reset_11``
     - the same with resets in traffic
   * - ``tage_sweep_steady_12``
     - a steady loop of three blocks with a transfer in every cycle, none
       held back during the sweep
   * - ``tage_sweep_churn_13``
     - one block with a random outcome trained in every cycle, the sweep
       takes the training port and ends within its bound
   * - ``tage_rank_14``
     - a random and a constant conditional on lines learned in turn, with
       slot 1 left without an outcome (section 5.2)

8 Synthesis
===========

The synthesis and layout figures of the unit are given in the Gazipur-IFU
Implementation, sections 5.7 and 6.4. The worst path of ``make
synth-gz_tage`` runs from the offset of a BTB hit at ``btb_rsp_i`` through
the ranks of the base to ``rsp_o``, in the 500 ps that the port budgets
leave to a path through the unit. The layout estimate of the same path, to a
direction of ``rsp_o``, misses by 25 ps, because it adds port buffers and
wires to a path that has no register in the unit. The hits of one bank are
ranked among themselves only, and each hit picks its counter from the 16 of
its region beside the rank compares. The base uses one register file row
for both regions of a line, so its write mask is one net a bit, and the RAM
wrapper gives each macro row of a folded table a mask of its own
(Implementation, section 6.3).

The path from ``hist_update_i`` to ``rsp_o.hist`` also passes through the
unit without a register. To keep the load of the ``valid`` and ``restore``
inputs down, the history registers load ``rsp_o.hist`` and the lookup folds
instead of a second multiplexer of their own, and ``path_hist_o`` is formed
without the checkpoint. The step of ``hist_update_i`` is applied after the
choice between the checkpoint and the registers, because applied before it
the path from the step to ``rsp_o.hist`` misses by 16.3 ps at the default
seed.

The training is registered, the write decode of the usefulness counters is
split and the history folds are kept in registers, because the write decode
misses the clock by 2,740 ps and a full fold of the history on the way to
the table address by 520 ps otherwise. The writes of a transfer are decided
in one cycle and registered, and the write port picks between them and the
sweep from flops in the next. A sweep hold that waits for the decision of
which tables a transfer writes misses by 194.7 ps, from the registered meta
through that decision and the write address select to the write mask of the
tagged tables.

9 Limitations
=============

The lookup history lacks the two youngest blocks, so a branch that depends
on a branch of one of the two preceding blocks is predicted only through its
block's start address and path history. The tagged tables keep their
directions by block start and history, so a conditional that depends on the
history is learned anew in every block that it is met in, and only the base
is shared. Lines whose hashes agree share a base row. The paths from
``hist_update_i`` to ``rsp_o.hist`` and ``path_hist_o``, and from
``btb_rsp_i`` to ``rsp_o``, have no register and have only been timed with
the unit's port budgets. The usefulness counters are
8,192 flops with a 1,024-to-1 read multiplexer for each table. While
training moves counters of one table in most cycles during the sweeps,
commits can be held for one cycle in 35, and the sweep of that table takes
up to 35 cycles a row.
