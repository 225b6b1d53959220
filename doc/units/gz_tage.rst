=================================================
gz_tage: TAGE Conditional Predictor and Histories
=================================================

1 Design
========

gz_tage predicts the directions of the first and second conditional branch of
each fetch block and keeps the speculative global and path histories. It is a
TAGE predictor with a bimodal base table and four tagged tables whose history
lengths grow roughly geometrically. Every entry covers two conditional slots,
so one lookup answers both branches of a block.

The tables are listed in the following table. The bimodal and tagged tables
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
   * - bimodal
     - 2,048
     - none
     - two 2-bit counters
     - 2 register-file macros
   * - T1
     - 1,024
     - 8
     - valid, 9-bit tag, two 3-bit counters
     - 2 register-file macros
   * - T2
     - 1,024
     - 20
     - as T1
     - 2 register-file macros
   * - T3
     - 1,024
     - 51
     - as T1
     - 2 register-file macros
   * - T4
     - 1,024
     - 128
     - as T1
     - 2 register-file macros
   * - usefulness
     - 4 x 1,024
     - none
     - 2-bit counter
     - 8,192 flops

A counter predicts taken when its upper bit is set (a 3-bit counter from 4
up, a 2-bit counter from 2 up). A 3-bit counter of 3 or 4 is weak.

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
   * - bimodal index
     - VA[11:1] XOR VA[22:12]
   * - index of table t
     - VA[10:1] XOR VA[20:11] XOR f(G, L(t), 10) XOR f(P, min(L(t), 16), 10)
   * - tag of table t
     - VA[9:1] XOR VA[29:21] XOR f(G, L(t), 9) XOR (f(G, L(t), 8) shifted left
       by one)

At P1 each tagged entry hits when it is valid and its tag equals the lookup
tag, and the usefulness counters are read from the registered indices. At
P2 the provider is the
highest-numbered table that hits and the alternate is the next lower one that
hits, or the bimodal table. Each slot is predicted by the provider's counter,
or by the bimodal counter when no table hits. ``rsp_o.valid`` is set two
cycles after every valid request.

The meta records everything that training needs, as listed in the following
table. Bits above 117 are zero.

.. list-table:: Meta of gz_tage.
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Meaning
   * - 117
     - ``valid``
     - set on every answered lookup
   * - 116:114
     - ``provider``
     - provider table (0 bimodal, 1 to 4 T1 to T4)
   * - 113:111
     - ``alt``
     - alternate table, below the provider
   * - 110:105
     - ``provider_ctr``
     - the provider's counters, slot 1 above slot 0
   * - 104:99
     - ``alt_ctr``
     - the alternate's counters when it is a tagged table
   * - 98:95
     - ``bim_ctr``
     - the bimodal counters
   * - 94:87
     - ``useful``
     - usefulness of the indexed entry of each table, T4 highest
   * - 86:51
     - ``tag``
     - lookup tag of each table, T4 highest
   * - 50:11
     - ``index``
     - index of each table, T4 highest
   * - 10:0
     - ``bim_index``
     - bimodal index

5 Training
==========

A training transfer is registered when it arrives. In the next cycle the
tables are written, and in the cycle after that the usefulness counters, so
a transfer taken in cycle a is seen by every lookup issued in cycle a + 2 or
later. Every table is written at the index of the meta from counters of the
meta, so no table is read for training. The slots with ``slot_valid`` set are updated as follows:

- the provider's counter moves toward ``slot_taken`` (saturating), and the
  other slot's counter is kept;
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
  an outcome is 4 or 3 as the provider predicted it;
- when no such table exists, the usefulness of every table above the
  provider that is not 0 falls by one, and the allocation failure is counted.

Every 256th allocation failure clears one bit of every usefulness counter,
the upper bit and the lower bit in turn, starting with the upper bit. The
counter and the turn start from 0 and the upper bit at reset.

A transfer whose meta is not valid is dropped. Two trainings of one entry in
flight together keep only the later update, because each rewrites the entry
from its own meta.

6 Sweep
=======

After reset each table is cleared by a sweep of its own, which walks the
rows of its write port in order, one row a cycle. The bimodal sweep writes
counters of 1 to rows 0 to 2,047, and each tagged sweep writes invalid
entries to rows 0 to 1,023. Every usefulness counter is cleared on the first
clock edge after reset.

Prediction and training work from the first cycle after reset. A lookup is
compared with the sweep rows of its P0 cycle. A bimodal row at or above the
bimodal sweep row answers counters of 1, and a tagged row at or above the
row of its table's sweep answers no hit. The meta holds these values, and
training then works as in section 5.

A sweep shares its table's write port with training, which writes in the
cycle after a transfer arrives. A sweep holds for a transfer that may write
its table at an index below the sweep row of the write cycle, and all writes
of that transfer are made. The transfers that may write a table are listed
in the following table. The list is a superset of the writes of section 5,
because the writes themselves are decided in the write cycle, too late to
select the write address.

.. list-table:: Transfers that hold a sweep.
   :header-rows: 1
   :widths: 24 76

   * - Sweep
     - Transfer
   * - bimodal
     - the provider is the bimodal table, or the alternate is the bimodal
       table and the provider's usefulness is 0
   * - tagged table t
     - the provider is t, or the alternate is t and the provider's
       usefulness is 0, or a valid slot was mispredicted, t is above the
       provider and the usefulness of t is 0

The indices and tables are compared as the transfer arrives, against the row
that each sweep will have in the write cycle. A transfer that does not hold
a sweep writes only rows of that table that the sweep has not yet cleared,
so its writes to that table are left out, because the sweep would erase
them. Its writes to the other tables and its usefulness writes still take
place.

Training is never dropped for a sweep. It waits instead, as follows. After
the first cycle in which any sweep holds, ``train_ready_o`` is low for one
cycle, so no transfer is taken in that cycle and the write ports are free of
training in the cycle after it, in which that sweep clears its row. The
transfer already taken is written in the cycle in which ``train_ready_o`` is
low, and may hold the sweep once more. A sweep therefore waits at most two
cycles in a row, and the bimodal sweep, the longest, ends within 6,144
cycles of reset even when training arrives in every cycle.
``train_ready_o`` is high after reset and once every sweep has ended. While
it is low, the training sequencer of gz_nextpc keeps the block at the head of
the FTQ, and its micro-BTB write, waiting.

The tagged sweeps are short and are held only by the transfers that may
write their own table, so a reset in traffic leaves the tagged tables
without history for little more than 1,024 cycles. In ``tage_corr_reset_5``
(``make test-tage_corr_reset_5``) four of twelve sweeps end before the next
reset and the longest takes 3,667 cycles. With one sweep for every table,
held by any index of a transfer below its row, one sweep of sixteen ended,
after 5,611 cycles.

``ready_o`` is high in every cycle and only remains as a port for the units
that still read it. The histories work during the sweep.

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
fails often, and the test must see at least two usefulness resets.

The learning and noise tests also keep a model of the tables written from
sections 4 to 6, with its own hashes, provider choice and training rules,
fed with its own record of each lookup. Every answer after the reset must
equal the model's in its directions and in every field of its meta,
including the answers made during the sweep. The model plans the writes of
each training when the transfer is taken, walks its own row for each
table's sweep, and applies the holds and the left-out writes of section 6.
The model also predicts ``train_ready_o`` in every cycle, fails a sweep
that would need a third paused cycle, and sends a transfer only while
``train_ready_o`` is high. A transfer that the unit dropped would leave the
tables different from the model's, which every later answer is compared
with. Lookups start in the first cycle after reset. After a reset in traffic,
the trainings of blocks answered before it follow one a cycle from the first
cycle on, with the meta of their lookups. In the loop test, every taken
iteration of the loop branch issued from cycle 256 to cycle 2,047 after the
first reset is scored, and at least 90 % must be predicted taken. A unit
that predicted not taken during the sweep fails this check. Every learning
run must see the sweep pause for training at least once, and no sweep may
take longer than section 6 allows. The busy test issues a lookup in every
cycle, so a training is due in every cycle, and must see the sweep end and
hold at least one transfer back. While more transfers wait than the FTQ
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
     - loops of 2 to 9 iterations at 32 addresses between random branches
   * - ``tage_noise_reset_7``
     - the same with resets in traffic
   * - ``tage_useful_8``
     - eight blocks competing for one entry of each table, at least two
       usefulness resets
   * - ``tage_sweep_busy_9``
     - the blocks of ``tage_useful_8`` with a training due in every cycle;
       transfers are held back by ``train_ready_o`` and none is dropped

8 Synthesis
===========

The unit alone was synthesized at the slow corner by ``make synth-gz_tage``,
with the results of the following table. Area is in um2 and
includes the macros, and slack is in ps.

.. list-table:: Synthesis of gz_tage.
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Cells
     - 38,473
   * - Registers
     - 9,207
   * - Macros
     - 10 register file
   * - Area
     - 8,454 (macros 2,752)
   * - Worst slack at 400 MHz
     - +25.9
   * - Layout estimate of the spare time
     - +4

The figures were taken with a sweep for each table. With one sweep for all
tables the same target gave 38,038 cells and slacks of +93.0 and +9 ps on
the same path, whose logic the sweeps do not touch, so the loss is the draw
of the gates that any edit moves. The worst path runs from ``hist_update_i`` to ``rsp_o.hist``,
which passes through the unit without a register, and the layout estimate
is set by the same path, through the buffers of the heavily loaded ``valid`` and
``restore`` inputs. To keep that load down, the history registers load
``rsp_o.hist`` and the lookup folds instead of a second multiplexer of their
own, and ``path_hist_o`` is formed without the checkpoint. Earlier versions missed the clock by
2,740 ps on the write decode of the usefulness counters and by 520 ps on a
full fold of the history on the way to the table address, which led to the
registered training, the split write decode and the folded history
registers. A version whose sweep hold waited for the decision of which
tables a transfer writes missed by 194.7 ps, from the registered meta through
that decision and the write address select to the write mask of the tagged
tables, and one that compared the indices in the write cycle met the clock
by 8.3 ps only, so the compares are now registered with the transfer.

9 Limitations
=============

The lookup history lacks the two youngest blocks, so a branch that depends
on a branch of one of the two preceding blocks is predicted only through its
block's start address and path history. The path from ``hist_update_i``
to ``rsp_o.hist`` and ``path_hist_o`` has no register and has only been
timed with the unit's port budgets. The usefulness counters are
8,192 flops with a 1,024-to-1 read multiplexer for each table. While
training arrives in most cycles during the sweeps, commits can be held for
one cycle in three.
