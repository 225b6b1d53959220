.. ============================================================================
.. verification.rst: top-level test plan of gz_ifu
.. ============================================================================

==================================
Gazipur-IFU Top-Level Verification
==================================

1 Testbench
===========

The top-level testbench (``tb_gz_ifu``) drives ``gz_ifu`` through every port
of the Gazipur-IFU Interface Specification, section 3. A program image and
the commit trace of the same program on the ISA simulator fix the correct
path. A transaction-level reference model turns the trace into the expected
micro-ops, and a back-end model matches every correct-path micro-op against
them while it resolves branches, commits and sends traps. The L2 and walker
models serve the unit from one byte memory that committed stores update.

The parts are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - File (``dv/``)
     - Contents
   * - ``top/tb_gz_ifu.sv``
     - clock, reset (also in mid-traffic), the unit and the models
   * - ``top/tb_gz_backend.sv``
     - back-end model: matcher, resolution, commit pointer, traps, CSR
       requests, load classification, fence invariant, watchdog, figures
   * - ``top/tb_gz_l2.sv``
     - L2 model: latency, out-of-order beats, backpressure, errors, snoops
   * - ``top/tb_gz_walker.sv``
     - page walker model for Sv39 and Sv48
   * - ``top/tb_gz_ifu_checker.sv``
     - concurrent assertions on the port protocol
   * - ``top/tb_gz_*_probe.sv``
     - probes bound into the design: BTB hits, micro-op cache hits and
       writes, FTQ full, kills, returns on an empty stack and micro-ops
       queued past them, BTB training cycles, FTQ index reuse, decode
       corrections, conditional BTB writes and block fetches of a rewritten
       line. Each probe file sets ``default_nettype none``, so a bind port
       that names no signal of its target stops the build
   * - ``top/gz_tb_pkg.sv``
     - shared memory, page walk, program symbols, cover counts, knobs
   * - ``ref/gz_ref_model_pkg.sv``
     - reference model: trace reader, expected micro-ops, taint and fences
   * - ``ref/gz_ref_decode_pkg.sv``
     - reference decoder and pair fusion, used by the reference model
   * - ``top/tests.mk``
     - the top-level test list

The testbench builds in the simulator of the flow and in Verilator 5.052. It
uses no UVM and draws every random value with ``$urandom`` from the seed
given as ``+seed``.

1.1 Run
-------

A test runs ``tb_gz_ifu`` with ``+prog=DIR``, where ``DIR`` holds
``image.hex`` (bytes from 0x8000_0000, read with ``$readmemh``),
``trace.txt`` and, where present, ``symbols.txt``. Knobs that take an address
accept a hex value, a symbol of the program, or a symbol plus a hex offset
(``chain+1b0``). A run ends when the last
expected micro-op commits. It prints ``TEST PASSED`` when no check failed and
every cover point named in ``+require`` was hit, and ``TEST FAILED``
otherwise. Every cover point hit is printed as ``COVER name count``.

2 Reference Model
=================

2.1 Trace
---------

The trace holds one event a line, with hex values without a prefix. The
events are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Line
     - Event
   * - ``I priv pc instr``
     - a committed instruction (4 hex digits for a compressed one)
   * - ``M addr bytes data``
     - a store committed by the preceding instruction
   * - ``X cause epc tval new_priv handler``
     - a trap at ``epc``, whose instruction did not commit
   * - ``C csr value``
     - a write of ``satp`` (0x180) or of a policy CSR by the preceding
       instruction
   * - ``E``
     - end of the program

A line that is not one of these fails the run.

2.2 Expected micro-ops
----------------------

Every ``I`` line is decoded by the reference decoder. Two consecutive ``I``
lines that start in the same 64-byte line, follow each other in program
order, carry no store or CSR write on the first, and form a pair of the
Interface Specification, section 4.5, become one fused micro-op. An ``X``
line gives a micro-op at ``epc`` as follows:

- cause 1 or 12 gives an exception micro-op with the trace's ``tval``, and
  ``instr``, ``len``, operands and ``imm`` zero;
- cause 2 on an encoding that the decoder calls illegal gives the decoder's
  exception micro-op;
- any other cause gives the decoded instruction read from the memory, after
  which the back end sends the trap.

The matcher compares ``pc``, ``instr``, ``rvc``, ``fused``, ``len``, ``op``,
the four operands, ``imm``, ``rm``, ``aq``, ``rl``, ``taint`` and the three
exception fields. ``rvc`` is not compared on a fetch-fault micro-op, and
``taint`` is not compared on an exception micro-op. ``pred_target`` must be
zero without ``pred_taken``, and the predicted next PC of a micro-op that is
neither a conditional branch nor a jump through a register, and has no trap
after it, must be the next PC of the trace.

Each expected micro-op also carries the physical address of its first byte
and, for one that crosses a line, of the next line. The model translates with
the trace's privilege and ``satp`` and with the memory as the stores before
it left it.

2.3 Taint and fences
--------------------

The model keeps a taint bit for each integer and floating-point register as
the Interface Specification, section 7, gives it. A trap into a higher
privilege taints the registers of ``gztaintarg`` when ``TAINT_TRAP_ARGS`` is
set. The state is kept with every micro-op in the back end and restored at
each redirect.

A replay is found by its position. The redirect of a mistaint opens the FTQ
entry after the load's own, and the first micro-op of that entry, after any
fence placed before it, is the replayed load. It must carry ``taint``
whatever its destination, so a load into x0 is marked while the map keeps x0
clean. Every other instance of the load is expected with the taint of its
sources alone, on either path. A redirect before the replay is delivered is
older than the load, so it removes the replayed block, and the load fetched
later may be reported and replayed again. Before a load whose ``rs1`` is
tainted, or a ``jalr`` through a tainted register, the model expects a fence
micro-op of the kind that the policy gives for the privilege, unless a fence
at least as strong stands earlier in the basic block. With the reset policy
no fence is expected.

3 Models
========

3.1 Back end
------------

The back end accepts bundles under random backpressure and keeps every
accepted micro-op in program order. While it is on the correct path it
matches each micro-op against the next expected one. After a micro-op whose
predicted next PC differs from the trace, after one that will be trapped or
reported as mistainted, and after an exception micro-op, it treats the
following micro-ops as wrong-path until its own redirect. Micro-ops
transferred in the cycle of a redirect are dropped.

Every conditional branch and jump through a register is resolved once, after
a random delay, on a random lane, in any order of age. A correct-path
outcome comes from the trace, and the length code of its report
(Interface Specification, section 5.1) from the reference micro-op, so a
fused ``auipc``/``jalr`` pair reports ``CfiLen8`` (``CfiLen6`` with
``c.jalr``) at the ``auipc`` and the
second half of a split pair reports its own length. A wrong-path outcome is
drawn at random, with the length of the delivered micro-op, so
wrong-path redirects come before older mispredicts. Micro-ops commit in
order after a random delay, a branch only once it is resolved, and the
commit pointer follows the Interface Specification, section 5.4.

By default every delay is drawn from the simulator's one random stream. With
``+keyed_draws`` each micro-op's commit, resolution and mistaint delays and
its wrong-path outcome are drawn from a hash of the seed and the micro-op's
key, and the lane order and the backpressure from a hash of the seed and the
cycle. The key of a correct-path micro-op is its index in the expected
micro-ops (with the half of a split pair), a fence takes the key of the
micro-op it stands before, and a wrong-path micro-op counts from the index
where its path began. A fence that the policy places therefore shifts no
delay of the micro-ops behind it, and two runs that differ only in the
policy see the same timing, micro-op by micro-op. At the head
the back end sends the trap that the trace gives, listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 36 22 42

   * - Head micro-op
     - Trap
     - Target and privilege
   * - ``X`` line in the trace
     - ``TrapException``
     - handler and new privilege of the trace
   * - ``mret``, ``sret``
     - ``TrapXret``
     - next PC and privilege of the trace
   * - ``fence.i``
     - ``TrapFenceI``
     - next PC
   * - ``sfence.vma``
     - ``TrapSfenceVma``
     - next PC, without operands
   * - a write of ``satp`` or of a policy CSR
     - ``TrapRefetch``
     - next PC
   * - access fault of an injected L2 error
     - ``TrapException``
     - its own PC, to retry

The back end also sends interrupts whose handler returns at once. At the
head such an interrupt does not survive and the head is expected again, and
with nothing held it names the youngest committed micro-op and survives.
Random writes of the policy CSRs are placed after a committed micro-op and
followed by a refetch, so that domain switches, flushes and changes of
``DEFERRED_FILL`` meet fills in flight. A random ``gzpolicy`` write clears
the taint sources and leaves every fence kind off or unchanged.

Policy CSR writes of the trace are sent on the CSR port before the refetch,
and reads of 0x5C0 to 0x5C3 are sent and checked against a copy of the
registers. A write of ``satp`` updates ``state_i.satp`` with the refetch.
Stores are written to the memory at commit and their lines are snooped.

A load whose PC lies in ``+untrusted_lo`` to ``+untrusted_hi`` and whose
``taint`` is clear is reported on the load classification port after a
random delay. Wrong-path loads in that range are reported at random as well. The trace carries no load addresses, so the PC stands for the
address.

With ``+replay_redirect`` the back end follows a mistaint, 1 to
``replay_gap`` cycles later, with a second redirect of the kind listed in
the following table, and fails the run unless at least ``replay_min`` of
them come before the replayed load is delivered. A load gets one such
redirect until it commits, because a redirect older than the load drops its
replay and one after every report would keep it from committing.

.. list-table::
   :header-rows: 1
   :widths: 18 26 56

   * - Kind
     - After
     - Second redirect
   * - ``interrupt``
     - a correct-path mistaint
     - an interrupt at the head, or after the last commit when nothing is
       held
   * - ``retry``
     - a correct-path mistaint
     - ``TrapException`` at the head with its own PC as the target
   * - ``refetch``
     - a correct-path mistaint
     - ``TrapRefetch`` after the head, which commits with it
   * - ``mistaint``
     - a correct-path mistaint
     - a mistaint of the youngest older load that is held with a clear
       ``taint``
   * - ``mispredict``
     - a wrong-path mistaint
     - the resolution of the older mispredicted branch, brought forward

With ``+satp_lead`` a ``satp`` write at the head changes ``state_o.satp``
once the walk of the page after the write's own page is outstanding, or
after 150 cycles, and the refetch follows 1 to ``satp_lead`` cycles later.
Blocks fetched in between are younger than the write and are removed by the
refetch, which the Interface Specification, section 8, allows.

3.2 L2 and walker
-----------------

The L2 model answers a request after 20 cycles or more, takes the line from
the memory when it accepts the request, and returns two beats of each ID,
beat 0 first, interleaved at random across IDs. A line outside the memory
fails. Snoops come from committed stores, at a random rate on pending or
recent lines, and around each redirect for the lines of ``+snoop_range``.

With ``+rewrite_site`` the L2 model also stands for a second agent that
changes code without ``fence.i``. At gaps drawn from ``rewrite_gap_min`` to
``rewrite_gap_max`` cycles it writes a new version of the 32-bit instruction
at that address into the memory and queues a snoop of its line, which the
port handshake then delivers. Version 0 is the program's own encoding.
Version k is ``addiw`` for odd k and ``xori`` for even k, with the ``rd``
and ``rs1`` of the original and k as the immediate, so every version has an
encoding of its own and none forms a fused pair. The program writes only a
register there that nothing reads, so the trace holds for every version. A
store of the program itself cannot serve here, because the ISA simulator
runs a changed instruction from its next fetch on, without ``fence.i``,
which the Interface Specification does not ask of the unit.

With ``+rewrite_timed`` a rewrite waits for a cycle in which gz_nextpc
presents a block whose lines include the rewritten line and the fetch ready
is high (``tb_gz_rewrite_probe``). The write and the snoop are then made at
the falling clock edge of that cycle, so that the snoop is accepted at the
same rising edge as the block. With ``+rewrite_decode`` only a block fetched
on the decode path (``uopc_mode`` clear) counts. A snoop of the line that is
accepted at the edge that takes such a block hits ``snoop_at_fetch``, and
``snoop_at_decode_fetch`` as well when the block is on the decode path.

The check of the rewritten code (section 4) follows from the Interface
Specification, sections 9.1 and 9.2. Correct-path micro-ops reach the back
end in the order in which their blocks were looked up. Data that a snoop
removed is never installed and reaches only fetches that were already
waiting for it, and a request accepted after the snoop returns data no older
than the write. A lookup therefore never finds an older version than an
earlier lookup found. Any version written so far is accepted until a newer
one has been delivered, and every lookup after a back-end redirect that
followed the snoop of a version finds that version or a newer one.

The walker model walks Sv39 and Sv48 tables in the memory at response time,
after ``walk_lat_min`` to ``walk_lat_max`` cycles.
It returns the leaf for the unit to check, a page fault for an invalid PTE,
a PTE with W and not R, a set reserved bit, or a walk without a leaf, and an
access fault for a PTE address outside the memory.

3.3 Knobs
---------

The knobs are plusargs, listed in the following table with their defaults.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Knob
     - Default
     - Meaning
   * - ``uop_ready``, ``l2_ready``, ``walk_ready``
     - 80
     - percent of cycles with the ready high
   * - ``l2_rsp``
     - 80
     - percent of cycles with a response beat when one is due
   * - ``l2_lat_min``, ``l2_lat_max``
     - 20, 60
     - L2 latency in cycles
   * - ``walk_lat_min``, ``walk_lat_max``
     - 2, 30
     - walker latency in cycles
   * - ``resolve_max``
     - 30
     - longest delay from acceptance to resolution
   * - ``commit_min``, ``commit_max``
     - 2, 40
     - delay from acceptance to commit
   * - ``keyed_draws``
     - 0
     - 1 draws the delays of each micro-op from its key (section 3.1)
   * - ``l2_err_rate``
     - 0
     - failed L2 responses per thousand
   * - ``l2_err_line``
     - none
     - a line that fails every response until its retry
   * - ``l2_err_first``, ``l2_err_first2``
     - none
     - ranges whose lines fail their first response only
   * - ``l2_err_beats``
     - random
     - beats that carry ``error`` (1 beat 0, 2 beat 1, 3 both)
   * - ``snoop_rate``
     - 0
     - random snoops per thousand cycles
   * - ``snoop_range``
     - none
     - lines snooped around each redirect
   * - ``rewrite_site``
     - none
     - address of a 32-bit instruction that a second agent rewrites,
       section 3.2
   * - ``rewrite_from``, ``rewrite_gap_min``, ``rewrite_gap_max``
     - 2,000, 500, ``rewrite_gap_min``
     - cycle of the first rewrite, and the range of the gap drawn after each
   * - ``rewrite_timed``, ``rewrite_decode``
     - 0, 0
     - 1 holds each rewrite for a block fetch of the line, and 1 counts only
       blocks on the decode path
   * - ``untrusted_lo``, ``untrusted_hi``
     - none
     - PC range of untrusted loads
   * - ``pair_resolve``
     - 0
     - hold a due resolution up to 8 cycles for a second one
   * - ``pair_mistaint``
     - 0
     - send a younger mispredict with every mistaint
   * - ``pair_mistaint_min``
     - 0
     - such pairs that must be sent
   * - ``replay_redirect``
     - none
     - second redirect after a mistaint (section 3.1)
   * - ``replay_gap``, ``replay_min``
     - 6, 1
     - longest delay of that redirect, and how many must come before their
       replayed load
   * - ``satp_lead``
     - 0
     - longest delay from a ``satp`` change to its refetch, 0 for none
   * - ``satp_walk_min``
     - 0
     - ``satp`` changes that must find the next page's walk outstanding
   * - ``stall_at``, ``stall_len``
     - none
     - hold commit for a number of cycles at a PC
   * - ``slow_resolve``, ``slow_len``
     - none, 200
     - resolve mispredicted branches in a PC range that many cycles after
       they are accepted
   * - ``watch_line``
     - none
     - a line whose L2 request hits ``watched_line_requested``
   * - ``interrupt_rate``
     - 0
     - interrupts per thousand cycles, at most one per commit
   * - ``csr_rate``
     - 0
     - random CSR reads per thousand cycles, one of them to an unused
       address
   * - ``switch_rate``
     - 0
     - policy CSR writes per thousand commits, each followed by a refetch
   * - ``switch_keep_taint``
     - 0
     - those writes keep the taint-source bits (9:8) of the policy instead
       of clearing them
   * - ``sfence_addr``, ``sfence_asid``
     - none, 0
     - operands sent with ``sfence.vma`` when its ``rs1`` or ``rs2`` is not
       x0
   * - ``reset_at``
     - none
     - assert reset again at that cycle
   * - ``first_cycle``
     - 0
     - CSR reads and a snoop in the first cycle after reset
   * - ``figure``
     - none
     - the figure to measure and check, section 7
   * - ``uopc_passes_min``
     - 32 with ``+figure=uopc_ipc``, 2 otherwise
     - fewest kernel passes in the throughput window
   * - ``uopc_reach_check``
     - 0
     - 1 holds the kernels of ``+figure=uopc_ipc_figures`` to the cache
       path by pass ceil(24 / L) + 4
   * - ``replay_x0_min``
     - 0
     - replayed loads into x0 that must be delivered
   * - ``uopc_flush_build``
     - 0
     - the program flushes the micro-op cache every pass (section 5.1)
   * - ``uopc_floor``
     - none
     - log of the flushed build whose kernel figures are the floor
   * - ``uopc_reach_extra``, ``uopc_fallback_max``
     - 4, 0
     - passes added to the reach limit of a kernel, and passes that may
       leave the cache path after it was reached (``uopc_reach``)
   * - ``pending_write_min``
     - 0
     - restarts of the checked latency class that must see a micro-op cache
       line written before their first micro-op
   * - ``class_samples_min``
     - 0
     - restarts that each latency class needs (``restart_latency``)
   * - ``link_check``, ``link_warm``, ``link_mispredict_max``
     - 0, 2, 0
     - check returns against the links on the stack, section 5.2
   * - ``link_min_lenN``
     - 0
     - predicted returns after calls of N bytes that must be checked
   * - ``empty_check``, ``empty_warm``, ``empty_min``
     - 0, 4, 1
     - check returns on an empty stack, section 5.2
   * - ``cond_slots``, ``cond_warm``, ``cond_const_max``
     - 0, 8, 0
     - conditional accuracy by place in the line, section 5.2
   * - ``trap_order``, ``trap_order_min``
     - none, 0
     - address range whose exceptions from a lower into a higher privilege
       are taken in two steps, an exception at the next younger micro-op
       and 1 to 7 cycles later a ``TrapInterrupt`` at the excepting one,
       and the number of such pairs below which the run fails
   * - ``removed_jump``, ``removed_target``, ``removed_handler``,
       ``removed_min``
     - none, 0
     - the first instance of the jump at ``removed_jump`` in each pass
       resolves to ``removed_target`` and is removed by an interrupt into
       ``removed_handler``, whose ``mret`` returns to the jump, and the
       number of removals below which the run fails
   * - ``cond_target``, ``cond_target_grace``, ``cond_target_min``
     - 0, 25, 1
     - check the predicted targets of taken conditionals (section 4), the
       blocks exempt after each arming, and the checked deliveries below
       which the run fails
   * - ``cond_corr``
     - none
     - range of next PCs whose decode corrections hit ``cond_corr_in_range``
   * - ``require``
     - none
     - cover points that must be hit, separated by commas
   * - ``watchdog``
     - 20,000
     - cycles without commit progress that fail the run
   * - ``verbose``
     - 0
     - print every redirect that the back end takes

4 Checks
========

The checks are listed in the following table. A failed check prints a line
starting ``ERROR`` with the cycle, and a mismatch also prints the expected and
the seen micro-op and ends the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Correct-path order
     - every correct-path micro-op equals the next expected one, so none is
       lost or duplicated across any sequence of redirects
   * - Prediction fields
     - see section 2.2
   * - Exception stop
     - no micro-op follows an exception micro-op until a redirect
   * - L2 error
     - an access fault the trace does not hold is taken only at an
       instruction of a line that failed, with the ``tval`` of the
       Interface Specification, section 4.6, and no micro-op of a line that
       fails every response is delivered before its retry
   * - Snoop
     - a correct-path micro-op from a line that was snooped before the last
       back-end redirect comes only after a new L2 request for the line
       (every micro-op after a redirect was looked up after it)
   * - Cache maintenance
     - a correct-path micro-op after ``fence.i`` or ``sfence.vma`` comes from
       a line requested from the L2 after that trap
   * - Rewritten code
     - a correct-path micro-op at ``rewrite_site`` carries a version written
       there and equals that version as the reference decoder gives it. Its
       version is not older than that of the correct-path micro-op at that
       address before it, nor older than the newest version whose snoop was
       accepted before the last back-end redirect (section 3.2)
   * - CSR port
     - ``csr_req_ready_o`` is high out of reset, a response follows one
       cycle after each request, reads return the modelled value, other
       addresses give ``error``
   * - Reset
     - every valid and ready output is low in reset
   * - Start
     - no micro-op, L2 request or walk before the first trap
   * - Bundle
     - lanes are filled from lane 0, and a bundle, an L2 request or a walk
       request that waits for its ready does not change without a redirect
   * - L2 IDs
     - no request uses an ID whose last beat has not been sent
   * - Walker
     - one walk at a time, in Sv39 or Sv48
   * - Fence invariant
     - every load with a tainted address under an active policy has a fence
       between it and each older unresolved branch
   * - Replay
     - the first micro-op accepted after a mistaint redirect, fences aside,
       is the load at its PC in the next FTQ entry, delivered with ``taint``
       set, or a fetch fault there. A load reported again is counted, and is
       reachable only after a redirect removed its replay
   * - Trap
     - no micro-op is presented in the cycle after a trap
   * - Past-return probe
     - no micro-op enters gz_uq past a return predicted on an empty stack
       before the next back-end redirect (``tb_gz_ret_past_probe``, in every
       top-level test)
   * - Lap probe
     - every window of the fetch queue and the aligner, every instruction
       handed to decode and every decoded micro-op reads as passed with an
       index other than the head's, or as in flight with its FTQ entry
       allocated at the same lap, so no copy lags the head by a whole lap
       (``tb_gz_lap_probe``, in every top-level test)
   * - Inclusion probe
     - in every cycle, every valid micro-op cache line has its I-cache line,
       and the next one when it ends in a crossing instruction, valid in the
       recorded way and with the physical page the line was built from
       (``tb_gz_inclusion_probe``, in every top-level test). With deferred
       fill on, this is the micro-op cache half of the squashed-path
       invariant, since the I-cache holds no line of a squashed path
   * - Watchdog
     - commit progresses at least every ``watchdog`` cycles
   * - Conditional target
     - with ``+cond_target``, a conditional branch that was resolved taken
       on the correct path and committed is delivered with its taken target
       whenever it is predicted taken, outside the blocks of the grace
       (``gz_tb_cond_pkg``, section 5.8)
   * - Cover points
     - every point in ``require`` is hit

5 Tests
=======

The top-level tests are registered in ``dv/top/tests.mk``, with the
prediction and micro-op cache tests in ``dv/top/tests_predict.mk`` and the
taint, fence, landing-pad, deferred-fill and ITLB tests in
``dv/top/tests_policy.mk``, and run by ``make test``. The throughput tests
of ``dv/top/tests_hot.mk`` and the call-link, empty-stack and
dense-conditional tests of ``dv/top/tests_length.mk`` are described in
sections 5.1 and 5.2. The tests of these files name their cover points in
their ``+require`` lists there and are not repeated below. Each depends on the program build of its program, and every
test keeps the default backpressure on every port unless its knobs say
otherwise. The directed tests are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Test
     - Program
     - Covers (required cover points)
   * - ``top_legacy_ipc``
     - ``straight_line``
     - legacy decode throughput, back end always ready
   * - ``top_mispredict_latency``
     - ``mispredict_decode``
     - decode-path mispredict latency, back end always ready; every restart
       in the loop lands on a fused ``auipc``/``jalr`` block, which the
       micro-op cache never builds, so the decode path is measured
   * - ``top_page_cross_itlb_miss``
     - ``page_cross_itlb``
     - instruction across a page with an ITLB miss on its second half
       (``page_cross_translated``, ``walk_sv39``)
   * - ``top_page_cross_fault``
     - ``page_cross_fault``
     - page fault on the second half (``fetch_exception_12``)
   * - ``top_page_faults``
     - ``page_faults``
     - page and access faults (``fetch_exception_12``,
       ``fetch_exception_1``)
   * - ``top_fence_i_smc``
     - ``fence_i_smc``
     - self-modifying code (``fence_i``, ``snoop_store``)
   * - ``top_sfence_remap``
     - ``sfence_remap``
     - remapped code after ``sfence.vma``, the address operand sent for
       ``window`` (``sfence_vma``, ``sfence_vma_addr``, ``walk_sv39``)
   * - ``top_ecall_roundtrip``
     - ``ecall_roundtrip``
     - traps and returns across privileges
   * - ``top_fusion_pairs``
     - ``fusion_pairs``
     - fused pairs and near misses (``fused``)
   * - ``top_policy_csr``
     - ``policy_csr``
     - policy CSR writes, refetch, trap-argument taint (``csr_write``)
   * - ``top_dr5_l2_error``
     - ``l2_error_lines``
     - first-response errors on wrong-path and prefetched lines, and a
       correct-path line retried (``l2_error_first_request``,
       ``l2_error_fault``, ``l2_error_retry``)
   * - ``top_l2_error_second_beat``
     - ``straight_line``
     - the line at ``body+169e``, whose beat 1 fails (``l2_error_fault``,
       ``l2_error_retry``)
   * - ``top_dr2_full_ftq``
     - ``ftq_full``
     - redirect in the youngest entry of a full FTQ behind a commit stall
       of 1,000 cycles from the start of the chain, whose 40 blocks each end
       in a conditional branch on a random bit and resolve within 10 cycles,
       so the FTQ refills after each mispredict (``redirect_full_ftq``)
   * - ``top_dr11_fills_at_redirect``
     - ``redirect_fills``
     - fills and snoops pending at a redirect, with branches resolved one
       cycle after they are accepted (``redirect_fills_snoops``,
       ``snoop_pending_miss``)
   * - ``top_two_lanes``
     - ``rand_branch_1``
     - two resolutions in one cycle (``two_lanes``,
       ``two_lanes_mispredict``)
   * - ``top_mistaint_mispredict``
     - ``rand_mixed_1``
     - a mistaint and a younger mispredict in one cycle, at least four
       times (``mistaint_with_younger_mispredict``, ``replayed_load``)
   * - ``top_mistaint_interrupt``
     - ``ecall_roundtrip``
     - mistaints of consecutive loads with interrupts at the head (seed 92,
       ``replayed_load``, ``interrupt_at_head``)
   * - ``top_trap_full_bundle``
     - ``rand_hotloop_1``
     - interrupts while hot loops stream from the micro-op cache into a
       back end that is always ready, so traps meet a full bundle
       (``trap_with_full_bundle``, ``interrupt_at_head``)
   * - ``top_reset_mid_traffic``
     - ``rand_mixed_2``
     - reset in mid-traffic, then the program from the start
       (``reset_in_traffic``)
   * - ``top_first_cycle``
     - ``ecall_roundtrip``
     - trap, CSR requests and a snoop in the first cycle after both resets
       (``start_trap_first_cycle``, ``csr_first_cycle``,
       ``snoop_first_cycle``)

The random programs of the program generator run as ``top_rand_PROFILE_SEED``
for the profiles ``branch``, ``mixed``, ``fusion``, ``cross``, ``trap`` and
``illegal`` and the seeds 1 to 3. The knobs by seed are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Seed
     - Knobs
   * - 1
     - default backpressure, ``snoop_rate=10``, ``interrupt_rate=5``,
       ``csr_rate=5``
   * - 2
     - ready 40% on the micro-op, L2 and walker ports, beats 50%,
       ``pair_resolve``
   * - 3
     - ``l2_err_rate=30``, ``snoop_rate=40``, L2 latency up to 100,
       ``switch_rate=10``

The 37 tests take about 7 seconds of wall time on 8 cores.

The deferred-fill tests of ``dv/top/tests_policy.mk`` run the bench of
``dv/top/tb_gz_ifu_fill.f``, which binds a probe to the I-cache install port
of gz_ifetch. While ``DEFERRED_FILL`` is set, every installed line must hold
a micro-op that has already committed. In ``top_fill_wrong_path`` the
always-taken branch at ``gz_wrong_branch`` is predicted not taken and
resolved 300 cycles after it is accepted, and ``wrong_path_over_fill_buffer``
is hit when more than 16 lines, the size of the fill buffer, are requested
from the L2 between its acceptance and its resolution. The wrong path can
hold no more blocks than the FTQ has free entries, so every line requested
before the branch is accepted is lost to that count. The program therefore
commits the branch's line in a warm-up loop first, and the wrong path
starts within a few cycles of the branch reaching the back end.
``top_fill_compare`` runs the same program with and without the late
resolution, and the forced run may install no line that the other does not.

The tests of ``dv/top/tests_weak.mk`` check weaknesses shown by
reasoning. They run the bench of ``dv/top/tb_gz_ifu_weak.f``, which adds a
probe on the correction ports of gz_nextpc, and their checks live in
``dv/top/gz_tb_weak_pkg.sv``. A return check runs one return stack per
privilege over the reference trace and requires every return predicted taken,
whose stack holds its real target, to be predicted to that link (``pc`` plus
the call's length). A split check requires a fused pair inside one line, at
which no branch was ever seen, to arrive as one micro-op. The tests are
listed in the following table. Those that fail are listed in
``dv/known_failing.list``.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Test
     - Program
     - Check
   * - ``top_weak_rvc_return``
     - ``weak_rvc_call``
     - returns after ``c.jalr`` calls go to ``pc`` plus 2
   * - ``top_weak_ras_repair``
     - ``weak_ras_repair``
     - returns after a wrong path that pops twice and pushes once
   * - ``top_weak_fused_link``
     - ``weak_fused_link``
     - returns after mispredicted fused calls go to ``pc`` plus 8
   * - ``top_weak_fused_uopc``
     - ``weak_fused_call``
     - fused pairs stay whole, and warm fused jumps are not mispredicted
   * - ``top_weak_fused_uopc_rand``
     - generated, ``uopc`` profile
     - fused pairs stay whole in hot code
   * - ``top_weak_corr_pair_1``
     - generated, ``stale`` profile
     - every direct jump reaches the back end with its target when a decode
       correction follows a younger micro-op cache correction by one cycle;
       the program does not yet produce that pair

5.1 Micro-op cache throughput
-----------------------------

The throughput tests are registered in ``dv/top/tests_hot.mk`` and in
``dv/top/tests_predict.mk``. They run the hot-loop programs of the program
generator, each with 16 kernels, one at each 4-byte alignment of a line. The
profiles are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Profile
     - Seeds
     - Kernel bodies
   * - ``hotloop``
     - 1, 3
     - 24 to 256 micro-ops of compressed, 32-bit and fused code
   * - ``hotloop``
     - 2
     - 8 to 23 micro-ops of the same code, printed only
   * - ``hotwide``
     - 1, 2
     - 24 to 256 unfused 32-bit micro-ops
   * - ``hotrvc``
     - 1, 2
     - 24 to 256 compressed micro-ops, none fusible
   * - ``hotfused``
     - 1, 2
     - 24 to 256 micro-ops, about three in four of them fused pairs

Seed 1 pairs sizes and alignments at random, and seed 2 of the last three
profiles puts the smallest bodies at the latest alignments. A kernel of
those profiles runs at least 40 passes, and every kernel runs at least
ceil(24 / L) + 36 passes. The generator takes L from the kernel's bytes at
2 bytes an instruction (4 for unfused 32-bit code), which gives the fewest
lines and the most passes, because the assembler may compress an instruction
written in full.

The bound of a kernel is the budget of the architecture, min(8, N/L)
micro-ops a cycle. The testbench takes N, the micro-ops of one pass, from
the reference model, and L from the program's addresses: the 64-byte lines
that the bytes from ``gz_khead_NAME`` to ``gz_ktail_NAME`` touch, plus every
further block that a line of the pass needs because a block ends at its
second conditional branch or at a taken branch. The design plays no part in
the bound.

Before the first pass of a kernel commits, fetch has already looked up the
blocks of a full FTQ, about ceil(24 / L) passes, and those blocks can only
come from decode, because no line of the kernel is written before its block
commits. The figure is therefore taken from pass ceil(24 / L) + 4 on, over
at least 32 passes, as section 7 says. The 4 further passes leave room for
the line writes and the return to the cache path. With ``+figure=uopc_ipc``
the following rules hold for every kernel, and a kernel that breaks one fails
the test:

- a kernel whose bound is at least 7.2 must reach 7.2;
- a kernel whose bound is below 7.2 must reach 95 per cent of its bound;
- a kernel must run a whole pass from the micro-op cache by pass
  ceil(24 / L) + 4, and no later pass but the last may leave the cache path;
- the window must hold at least 32 passes (``+uopc_passes_min``).

The target of 7.2 is that of the requirements and is not eased for any
kernel. The small kernels carry no throughput target.
``top_uopc_ipc_small_reach`` holds them to the pass rule and the window
length (``+uopc_reach_check``, ``+uopc_passes_min=32``),
``top_uopc_ipc_small`` to the window length and the floor of the flushed
build, and ``top_uopc_ipc_small_flushed`` to the window length alone, as its
cache is flushed in every pass.

A block spends 9 cycles from P0 to its acceptance from the queue's output
register, so the FTQ sustains one block a cycle only while 9 + D + 1 <= 24,
where D is the back end's commit delay after acceptance and the last cycle
is the training read. The fast runs (``HOT_FAST``) therefore commit each
micro-op within 14 cycles of accepting it (``+commit_max=14``), and draw
their delays with ``+keyed_draws`` (section 3.1).

A pass is on the cache path when gz_merge took every one of its micro-ops
from a micro-op cache packet, which the probe of ``pkt_o`` shows. Every
kernel program runs again as ``top_uopc_slow_NAME`` with a back end that
commits each micro-op 40 cycles after it accepts it. There, with
``+figure=uopc_reach``, a kernel of L blocks a pass must run its first whole
pass from the micro-op cache by pass ceil(24 / L) + 4, and no later pass but
the last may leave the cache path. The 24 FTQ entries let at most
ceil(24 / L) passes be fetched before the first one commits, and the 4
further passes leave room for the writes and the return to the cache path.
The throughput, the pass reached and the misses of each kernel are printed
as figures. A miss is a block that leaves F2 of the micro-op cache without
sending a packet (``uopc_hit_block``), counted once when it leaves, over the
passes of the throughput window. A read repeated after a write conflict
counts only on its second pass through F2, and a tag hit that sends no packet
counts as a miss.

The cycle account (``tb_gz_account_probe``) gives every cycle of a kernel's
window one cause, and the causes must add up to the cycles with none
unexplained. A cycle at the back end takes the cause of the merge-stage
output it follows. The causes of a merge-stage output short of 8 micro-ops
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cause
     - Condition, and its detail
   * - FTQ empty
     - no block was at the merge stage, and three cycles earlier the FTQ held
       no unfetched block. The detail is the last P0 event of the four cycles
       before: an override whose P0 lookup missed the micro-BTB
       (micro-BTB miss), any other override, a redirect, or a full FTQ. With
       no such event P0 supplied a block a cycle and the blocks ran out at
       their ends (block-end rule).
   * - F0 stalled
     - as above, but F0 held a block it could not take: by fetch, by a cache
       replay after a write conflict, or by the cache lookup
   * - packet still in the queue
     - the block was taken by F0 but its packet has not reached the merge
       stage (in the lookup), or the packet is presented and not taken
   * - short packet at a block end
     - the merge stage took a packet, and the block behind it was not there
       to fill the output. The detail says whether a micro-op of the packet
       is a predicted-taken branch (after a taken branch) or not (at a line
       end).
   * - cache miss
     - the head block is served by decode, with the miss reason
   * - path switch, mispredict or correction, prediction override
     - the recovery after a rewind, a flush or kill, until the merge stage
       takes a micro-op of the restart block
   * - merge-stage hold, held after the merge stage, back end not ready
     - the merge stage or the stages behind it held the micro-ops

The tests are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Test
     - Program
     - Check
   * - ``top_uopc_ipc_hot_1``, ``top_uopc_ipc_hot_3``
     - ``rand_hotloop_1``, ``_3``
     - every kernel at 7.2 where its bound allows
   * - ``top_uopc_ipc_small``
     - ``rand_hotloop_2``
     - every kernel at least at its figure from ``flush_hotloop_2``
   * - ``top_uopc_ipc_small_reach``
     - ``rand_hotloop_2``
     - every kernel on the cache path by pass ceil(24 / L) + 4
   * - ``top_uopc_ipc_small_flushed``
     - ``flush_hotloop_2``
     - figures of the kernels with the micro-op cache flushed every pass,
       none of whose micro-ops may come from the cache
   * - ``top_uopc_ipc_KIND_SEED``
     - ``rand_hotKIND_SEED``
     - as ``top_uopc_ipc_hot_1``, for ``wide``, ``rvc`` and ``fused`` and
       seeds 1 and 2, with commits within 14 cycles
   * - ``top_taint_ratio_PROGRAM``
     - every program above but ``rand_hotloop_2``
     - every kernel with the taint policy on within 3% of its figure with
       the policy off
   * - ``top_uopc_slow_PROGRAM``
     - every program above but ``rand_hotloop_2``
     - reach limit and no fall back, commits 40 cycles late
   * - ``top_uopc_r3_1_second_build``
     - ``r3_1_second_build``
     - two loops with commits 40 cycles late, whose later builds are written
       while the loop runs from the cache; reach limit and no fall back
   * - ``top_uopc_r3_4_inner_flip``
     - ``r3_4_inner_flip``
     - a loop whose inner branch turns in pass 13 of 48 must return to the
       cache path, with at most 8 passes off it after it was first reached
   * - ``top_uopc_r3_2_pending_writes``
     - ``r3_2_pending_writes``
     - restarts from the micro-op cache within 8 cycles while committed
       lines of a walk through one overflowing set wait to be written; 16 of
       them must see a line written before their first micro-op

Each ``top_taint_ratio_PROGRAM`` test runs a kernel program twice with
``+keyed_draws`` and the back-end knobs of its throughput test, without and
with the taint policy (``gzpolicy`` 0x1_0000, its reset value, and
0x1_032A). Both runs write ``gzpolicy`` before the start trap, so the program
starts in the same cycle and the cycle-keyed draws of the back end and the
per-cycle draws of the L2 model fall alike. ``dv/top/taint_ratio.sh``
compares every kernel figure of the second run with the same kernel of the
first. Each ratio must lie within 3% of 1, and the smallest is printed as
``taint_ratio_PROGRAM_min``. The tests of a measured region
(``top_taint_ratio_straight_line``, ``_taint_loop``) run the same way and
compare the instructions a cycle of the region, within 3% of 1.

A second build of a kernel program (``flush_PROFILE_SEED``, made by
``gen_prog.py --flush-every-pass``) branches from each loop's end to a stub
that writes ``gzflush`` bit 0 twice and jumps back, so every pass is fetched
with the micro-op cache empty. With ``+uopc_flush_build`` its figure is taken
from each pass's first micro-op to its last, leaving out the refetches in
between. ``top_uopc_ipc_small`` reads these figures from the log of the
passing run of ``top_uopc_ipc_small_flushed`` and fails every kernel that
does worse from the cache.

5.2 Call links, empty stacks and dense conditionals
---------------------------------------------------

These tests are registered in ``dv/top/tests_length.mk`` and run on the
bench of ``dv/top/tb_gz_ifu.f``. Their checks run a return stack for each
privilege over the reference trace in program order, 32 links deep, emptied
by every write of ``gzdomain``.

With ``+link_check`` a return that is delivered with ``pred_taken`` set while
the stack holds its real target, and that has run twice before, must not be
reported as a mispredict. The back end counts these mispredicts at
resolution, by the length of the call that pushed the link, so a link of
``pc`` plus 4 fails every test whose calls are 2 or 8 bytes long. Returns
delivered without ``pred_taken`` are counted apart, and the minimum counts
make sure that calls of each length were reached.

With ``+empty_check`` a return that the stack model reaches with an empty
stack, and that has run ``empty_warm`` times before, must be delivered with
``pred_taken`` set and its own ``pc`` as ``pred_target``, and no wrong-path
micro-op may be accepted between it and the next correct-path micro-op. The
checked returns are counted by the kind of restart before them, which the
program marks with the symbols ``gz_empty_KIND_start`` and
``gz_empty_KIND_end``.

With ``+cond_slots`` the conditional mispredict rate is printed by the
branch's place among the conditionals of its line that the trace runs, and a
conditional that the trace always takes, or never takes, must not be
mispredicted after 8 runs. Every block ends at its second conditional, so
every conditional gets a direction of its own.

The tests are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Test
     - Program
     - Check
   * - ``top_len_rvc_calls``
     - ``len_rvc_calls``
     - ``c.jalr`` calls at both halfword alignments, at a line end and two
       deep, returns through ``c.jr`` and ``ret``
   * - ``top_len_fused_calls``
     - ``len_fused_calls``
     - fused ``auipc``/``jalr`` calls, and a pair split by the line end
   * - ``top_len_backend_calls``
     - ``len_backend_calls``
     - 48 cold call sites each of ``c.jalr``, ``jalr`` and fused pairs, which
       the back end reports
   * - ``top_len_fused6_call``
     - ``len_fused6_call``
     - an ``auipc ra`` and a ``c.jalr ra``, which fuse into a 6-byte call
       whose link is ``pc`` plus 6
   * - ``top_len_corr_calls``
     - ``len_corr_calls``
     - 96 cold ``jal`` calls, which decode corrects
   * - ``top_empty_ret_restarts``
     - ``empty_stack_restarts``
     - returns on an empty stack in the first block after mispredicts,
       traps, decode corrections and P2 overrides, the last two with more
       blocks than the micro-BTB holds
   * - ``top_empty_ret_uopc_line``
     - ``uopc_empty_ret``
     - a line built below a call holds a return that falls through, and is
       hit on an empty stack after a predictor flush and two domain writes.
       Every return on the empty stack is checked, and the cover point
       ``uopc_empty_ret_line`` counts the hits corrected at the return
   * - ``top_cut_stale_ret_short``
     - ``stale_ret_short``
     - 40 compressed returns in the last halfword of their lines, learned
       by the BTB with a length of 2, are rewritten as 4-byte returns that
       cross into the next line. The run must end, with every return on
       the empty stack checked
   * - ``top_cond_dense``
     - ``cond_dense``
     - lines of three, four and five conditionals, the constant ones behind
       two patterned ones
   * - ``top_pred_r3_5_empty_switch``
     - ``r3_5_empty_switch``
     - restarts into returns on the stacks emptied by a domain switch, held
       to 12 cycles on decode and 8 from the micro-op cache with 16 restarts
       of each (``+figure=restart_latency``), and the empty-stack check
   * - ``top_pred_r3_5_empty_switch_8``
     - ``r3_5_empty_switch_8``
     - as ``top_pred_r3_5_empty_switch``, with the domain switched on every
       eighth pass, so that restarts into the chain are also served from the
       micro-op cache

5.3 Replay, translation and kills
---------------------------------

The tests of ``dv/top/tests_replay.mk``, ``dv/top/tests_xlate.mk`` and
``dv/top/tests_kill.mk`` are listed in the following table, and their cover
points are named in their ``+require`` lists there. The replay tests run
with serializing fences in M-mode, and the word that ``replay_redirect``
loads at ``gz_replay_load`` is the only untrusted data. The kill tests and
``top_weak_corr_pair_2`` run the bench of ``dv/top/tb_gz_ifu_weak.f``, whose
probe also counts every kill of one block by gz_nextpc that no rewind of the
cycle before explains as an override kill (``p2_override_kill``).

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Test
     - Program
     - Covers
   * - ``top_replay_interrupt``
     - ``replay_redirect``
     - an interrupt 1 to 6 cycles after the mistaint of a correct-path
       load; a replay removed before delivery is not expected tainted again,
       and the load may be reported again
   * - ``top_replay_retry``
     - ``replay_redirect``
     - as ``top_replay_interrupt``, with an exception that retries the head
   * - ``top_replay_refetch``
     - ``replay_redirect``
     - as ``top_replay_interrupt``, with a refetch after the head
   * - ``top_replay_mistaint``
     - ``replay_redirect``
     - as ``top_replay_interrupt``, with a mistaint of an older held load
       and commits 20 to 60 cycles after delivery
   * - ``top_replay_mispredict``
     - ``replay_redirect``
     - the late branch whose taken path held a reported load resolves 1 to
       6 cycles after the mistaint, and the correct path fetches the load
       into the same position again
   * - ``top_mistaint_x0``, ``_interrupt``
     - ``mistaint_x0``
     - mistaints of loads into x0, at least 8 of whose replays must be
       delivered marked (``replay_x0_min``), the second with interrupts at
       the head
   * - ``top_sv48_fetch``
     - ``sv48_fetch``
     - four-level walks to 4 KiB leaves and to a 512 GiB leaf, code at
       0x80_8000_0000 and above, and a page fault on an address that is not
       canonical in Sv48
   * - ``top_walk_access_fault``
     - ``walk_access_fault``
     - two walks that read a second-level entry outside memory, each an
       instruction access fault
   * - ``top_satp_held_1``, ``top_satp_held_2``
     - ``satp_held``
     - ``satp`` changed 1 to 4 (1 to 40) cycles ahead of its refetch while
       the walk of the next page is outstanding, four times with the next
       block waiting in F0 and four times with a crossing window
   * - ``top_kill_stress_1`` to ``top_kill_stress_4``
     - ``kill_stress``
     - decode corrections of jumps without BTB entries after predictor
       flushes, overrides in a loop on a random branch
       (``p2_override_kill``), and landing-pad holds, with every load
       address and jump register tainted; seed 2 under heavy backpressure,
       seed 3 with fast resolution and commit, seed 4 with commits 150 to
       200 cycles after delivery
   * - ``top_weak_corr_pair_2``
     - ``corr_pair``
     - as ``top_weak_corr_pair_1``, with the unpredicted jump of block C
       after 0 to 15 instructions of its line; the ladder lines are built
       again on most calls, and the micro-op cache corrects one block in the
       whole run, outside the chunks, so the pair is not reached
   * - ``top_weak_align_carry_1``, ``_2``
     - ``carry_mix``
     - a loop of 24 lines that end in crossing or plain instructions, each
       line snooped in turn every 97 cycles (every 151 with a back end that
       is always ready). The probe of ``dv/top/tb_gz_ifu_carry.f`` counts
       partial kills of a block with no window at the aligner
       (``align_kill_unrecorded``), those that also remove a younger block
       with windows there (``align_kill_unrecorded_over_record``) and those
       that remove the block that owns the carry
       (``align_kill_unrecorded_carry``, Design Review, CR-33). Only the
       first is reached

5.4 Review cases
----------------

The tests of ``dv/top/tests_review.mk`` are listed in the following table.
The probes they need are bound in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Test
     - Program
     - Check
   * - ``top_xpage_hot_loop``
     - ``xpage_loop``
     - a kernel with a 32-bit instruction across a page, held to 7.2
       (``uopc_ipc_xpage``, bound 8)
   * - ``top_xpage_remap``, ``_fast``
     - ``xpage_loop``
     - the same loop under a second ASID that maps the second page to other
       code, without ``sfence.vma``; the delivered bytes must be the new
       page's
   * - ``top_xpage_restart_latency``
     - ``xpage_restart``
     - mispredicts into a block that ends in an instruction across a page,
       8 cycles from the micro-op cache (``mispredict_latency_uopc``)
   * - ``top_empty_ret_btb_train``, ``_2``
     - ``btb_train_empty``
     - returns on an empty stack among branch-dense blocks, whose training
       meets P0 lookups (``ret_empty_beside_training``); nothing queued past
       such a return
   * - ``top_empty_ret_cross_restart``, ``_fast``
     - ``ret_cross_restart``
     - restarts into a block whose 4-byte return on an empty stack crosses
       the line end; the run must end
   * - ``top_reuse_passed_copy``
     - ``reuse_chain``
     - a mispredict into one-micro-op blocks that hit in the micro-op cache,
       commits one cycle after acceptance, and FTQ indices allocated again
       within 12 cycles of the fetch of their cached block
       (``ftq_index_reused_in_flight``)

``ftq_index_reused_in_flight`` is counted from the fetch handshake of
gz_nextpc and the packets of gz_uopc, and no probe shows when the decode
path drops its copy of a block, so the count is an estimate of the case.

5.5 Replay and cut review cases
-------------------------------

The tests of ``dv/top/tests_release.mk`` are listed in the following table.
Their checks live in ``gz_tb_review_pkg.sv`` and the probes of
``tb_gz_review_probe.sv``, which read the ports of gz_nextpc, gz_align and
gz_merge and the L2 port of gz_ifu, and are bound in every top-level test.
Every test names its cover points in ``+require``, so it fails where its
case is not reached.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Test
     - Program
     - Check
   * - ``top_ras_clear_repair``, ``_2``
     - ``domain_clear_repair``
     - with ``+switch_mispredict`` the oldest open branch behind each
       ``gzdomain`` write resolves as a mispredict in the cycle after the
       unit takes the write, one cycle before the refetch
       (``switch_mispredict_before_refetch``), and no correct-path return after
       a switch may be predicted to a link that a call pushed before it and
       no call pushed since, taken from the trace
       (``ret_after_switch_checked``, ``ret_after_switch_empty``)
   * - ``top_lap_held_copy``
     - ``lap_hold``
     - a 40-line loop whose lines are snooped one every 613 cycles, with an
       L2 latency of 400, so fetch returns to the decode path and then to
       the micro-op cache, and the decode path must sit on a copy of a block
       that the cache delivered while more than 24 blocks commit
       (``decode_idle_over_lap``), and no micro-op of a passed copy may
       reach the build port
   * - ``top_lap_cross_hold``
     - ``lap_cross``
     - the same loop with line 20 ending in a 32-bit instruction across the
       line end and line 19 snooped, so the copy of line 20 waits for a
       window of line 21 that the cache path never fetches
       (``decode_idle_over_lap``, ``line_cross``)
   * - ``top_lap_passed_correction``
     - ``lap_cross_corr``
     - the loop of ``top_lap_cross_hold`` with a jump as the crossing
       instruction and the predictors flushed every fourth pass, so that the
       aligner corrects a copy of a block that the head has passed
       (``correction_names_passed_block``), which must not act
   * - ``top_lap_extra_window``, ``_2``
     - ``lap_extra``
     - a block whose BTB slot, written before stores and ``fence.i``
       replaced the code, still gives a 4-byte jump in its last halfword
       over a ``c.j``, so fetch reads the first window of the next line,
       which the micro-op cache hit does not check. That line is snooped
       every 257 cycles and the L2 answers in 150 to 200 cycles, so the
       block is delivered from the cache while that window waits at the
       head of the fetch queue and the FTQ head is held for it
       (``ftq_head_held_for_copy``, ``uopc_hit_block``,
       ``periodic_snoop``). Nothing may be lost or duplicated. The second
       run has a slow back end and interrupts (``interrupt_at_head``)
   * - ``top_lap_fused_corrections``
     - ``lap_fused_corr``
     - 24 lines of 15 fused pairs and a ``c.j`` each, 16 micro-ops in 31
       instructions, with the predictors flushed every fourth pass, so the
       aligner corrects slowly decoded blocks while they are the FTQ head
       or the entry after it, the nearest that a program has come to a
       correction of a passed block (``fused``, ``csr_write``,
       ``decode_idle_over_lap``). Nothing may be lost or duplicated
   * - ``top_cut_stale_ret_len``
     - ``stale_ret_len``
     - a 4-byte return rewritten as ``c.jr ra`` and ``c.addi`` behind
       ``fence.i``, so the BTB gives the compressed return a length of 4
       (``ret_slot_len_stale``), and the ``c.addi`` must not be queued or built
   * - ``top_cut_correction``
     - ``stale_ret_len``
     - the same program with seed 2, where a decode correction meets the
       cut of the stale return block (``cut_with_correction``), and at
       least one cut is published (``cut_published``)
   * - ``top_cut_rewind``
     - ``cut_lines``
     - 16 sites in a loop, each a line with a xorshift conditional, 0 to 20
       further lines and a line with a return on the empty stack. Each line
       ends in a jump to the next, except the one before the return line,
       which falls through. The return block is therefore never the first
       after a redirect or override, so P2 cuts it in every pass
       (``cut_published``), and a rewind acts in the cycle of a cut
       (``cut_with_rewind``)
   * - ``top_cut_redirect``
     - ``cut_lines``
     - a back-end redirect at the ports of gz_nextpc in the cycle in which
       P2 cuts (``cut_with_redirect``, ``cut_published``)
   * - ``top_cut_build_port``
     - ``cut_corners``
     - decoded micro-ops of cut blocks at the build port of gz_merge
       (``cut_block_built``), none past the return
   * - ``top_kill_stress_5``, ``_9``
     - ``kill_stress``
     - the kill program at two more seeds, with the covers of the other kill
       tests
   * - ``top_kill_held_1``, ``_10``, ``_12``
     - ``kill_stress``
     - the kill program with commits 150 to 200 cycles late, where the
       micro-op cache corrects the youngest entry of a full FTQ and gz_nextpc
       holds that kill until commit frees the head (``held_kill_set``), then
       sends it (``held_kill_sent``)
   * - ``top_tage_region_pair``, ``_fast``
     - ``region_pair``
     - two blocks entered in one 32-byte region, a never-taken and an
       always-taken conditional, neither mispredicted after 8 runs by the
       back end's count (``region_pair_learned``, ``+learn``)
   * - ``top_uopcb_fill_strand``
     - ``fill_strand``
     - a cold 20-line kernel with commits 40 cycles late, a full FTQ
       (``ftq_full``), more uncommitted lines requested than the fill buffer
       holds (``fill_lines_over_buffer``) and stores into two code lines in
       the first two passes, and the kernel must run from the micro-op cache
       within ceil(24 / L) + 4 passes and stay there (``uopc_reach``)
   * - ``top_uopcb_fill_cross``
     - ``fill_cross``
     - a cold kernel whose second line ends in a 32-bit instruction across
       the line end, held to the same reach limit

Several of the cover points are estimates, because no probe shows the state
behind them. ``fill_lines_over_buffer`` counts lines requested since the
last back-end redirect that no committed micro-op has used, not the fill
buffer itself. ``decode_idle_over_lap`` is hit when the aligner takes a
window more than 24 commits after its previous one, and that previous
window's block has since come from the micro-op cache. It shows that the
decode path held nothing newer for a lap, not where the copy was dropped.
``correction_from_passed_copy`` is hit by an aligner correction of an
entry whose last window belongs to a block that the micro-op cache
delivered more than 24 commits earlier. gz_ftq holds its head while the
oldest window at the fetch unit is passed and lags by 16 entries or more,
and a passed copy below the fetch unit leaves within the 8 head moves that
remain (Gazipur-IFU Microarchitecture, section 4.1). No copy therefore lags
by a lap, and that cover cannot be hit. A copy that the aligner picks in
the cycle in which the head passes its block can still raise a correction,
and ``correction_names_passed_block`` counts it: the lap of the entry's last
window read as passed against ``ftq_head`` and ``ftq_head_lap`` when the
correction leaves the aligner. ``ftq_head_held_for_copy`` counts the cycles
in which gz_ftq holds its head for a passed window. Both are reported in
every top-level test. ``top_lap_extra_window`` and
``top_lap_extra_window_2`` require ``ftq_head_held_for_copy``, and no
top-level test reaches ``correction_names_passed_block`` or
``correction_from_passed_copy`` (section 11).
The covers ``cut_with_rewind``, ``cut_with_correction`` and
``cut_with_redirect`` also count a block that P2 finds ending at a return
on an empty stack, because a cut beaten by a redirect is never published.
Such a block may be overridden rather than cut, so the cut tests require
``cut_published``, a cycle with ``cut_o`` valid, as well. Copies are named
by FTQ index and PC against the last blocks that fetch took at that index,
since the lap bit of a window has no meaning at the ports.

5.6 Stale code and landing-pad alignment
----------------------------------------

The tests of ``dv/top/tests_stale_code.mk`` are listed in the following
table. They check block ends that a stale BTB entry names (Gazipur-IFU
Microarchitecture, section 7) and landing pads off a 4-byte boundary.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Test
     - Program
     - Check
   * - ``top_lpad_misaligned_1``, ``_2``
     - ``lpad_misaligned``
     - every pass jumps through x12 to an ``lpad`` two bytes past a 4-byte
       boundary, which the ISA simulator faults as a software check. Once
       the jump is predicted taken, the block must be held until the jump
       resolves and released as the exception micro-op with ``exc_tval`` 2
       (``lpad_fault_matched``, ``lpad_missing_released``,
       ``lpad_present``). The second run resolves within 3 cycles and
       commits 150 to 200 cycles after delivery
   * - ``top_stale_end_smc_1``, ``_2``
     - ``stale_end_smc``
     - the BTB keeps a taken ``c.j`` at offset 0 of a line from the old
       code, and after stores and ``fence.i`` the new code's ``addiw``
       crosses into that line, so the stale slot lies inside a 32-bit
       instruction and must be corrected (``fence_i``, ``snoop_store``,
       ``btb_hit``, ``line_cross``). The ``addiw`` is the only crossing
       instruction of the program, so ``line_cross`` shows that the new
       code ran. No cover point shows the correction itself, and these runs
       use the bench of ``dv/top/tb_gz_ifu_weak.f``, whose correction probe
       prints the corrections it counted. The second run keeps the back
       end always ready and commits within 8 cycles
   * - ``top_stale_end_hit``
     - ``stale_end_hit``
     - the stale ``c.j`` of ``top_stale_end_smc_1`` lies behind a block of
       16 micro-ops from 30 instructions that the micro-op cache delivers
       in every pass, with a back end that is always ready and commits in
       one cycle, so the aligner corrects the crossing ``addiw`` of a
       delivered block close to its commit (``fence_i``, ``btb_hit``,
       ``line_cross``, ``uopc_hit_block``, ``fused``). Nothing may be lost
       or duplicated. The run does not reach a commit of that block before
       the correction, nor a correction of a passed block
   * - ``top_stale_end_spaces_1``, ``_2``
     - ``stale_end_spaces``
     - two address spaces under Sv39 (ASIDs 1 and 2) map one line to
       different code. The BTB learns a 4-byte conditional at halfword 26
       in the first space, where the second holds a ``c.bnez`` that is never
       taken. After a ``satp`` switch without ``sfence.vma`` a block of the
       second space therefore ends not taken at the ``c.bnez`` with a length
       of 4, and must be corrected so that the ``c.addi`` behind it is still
       delivered. The runs use the bench of ``dv/top/tb_gz_ifu_pred.f``,
       whose block probe must see at least one block of the second space
       that ends there with its next block at the stale fall-through
       (``block_end_checked``, ``satp_write``, ``walk_sv39``,
       ``btb_hit``). The micro-op cache write check is off, as both spaces
       use one virtual address. The second run keeps the back end always
       ready

5.7 Trap order and removed jumps
--------------------------------

The tests of ``dv/top/tests_trap_order.mk`` are listed in the following
table. They run the back-end modes ``+trap_order`` and ``+removed_jump``.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Test
     - Program
     - Check
   * - ``top_trap_order_taint_1``, ``_2``
     - ``trap_order_taint``
     - each of 16 U-mode ``ecall`` instructions is taken first as an
       exception at the younger micro-op behind it and, 1 to 7 cycles
       later, as an interrupt at the ``ecall``, both into the M handler.
       The older interrupt decides the path, so the handler must start with
       the taint map at the ``ecall`` plus the registers of ``gztaintarg``,
       and its fences must match the reference model
       (``trap_older_after_younger``, ``trap_order_handler_checked``,
       ``trap_arg_taint_m``, ``fence_noalloc_m``). Every round must reach
       the case. The second run keeps the back end always ready and
       commits and resolves within 4 cycles
   * - ``top_trap_order_fence_1``, ``_2``
     - ``trap_order_fence``
     - the same order into a handler whose first micro-op is the
       serializing fence of M before a load through ``a0``
       (``fence_serial_m``), the first with a slow back end, the second
       with commits and resolutions within 2 cycles
   * - ``top_removed_jump_1`` to ``_3``
     - ``removed_jump``
     - the first instance of an indirect jump in each of 48 passes is
       resolved as a mispredict to a target that no commit reaches, kept
       uncommitted, and removed by an interrupt (``survive`` 0) 0 to 15
       cycles after it is the oldest micro-op held. The handler is one
       ``mret``, which returns to the jump. Only committed jumps train, so
       no later instance may be predicted to that target
       (``jump_removed_by_trap``, ``removal_handler_matched``,
       ``jump_after_removal_checked``). The second run uses a fast back end
       and the third slow resolutions

The reference trace of the ISA simulator holds no interrupt, so in the
trap-order tests the older trap is the U-mode ``ecall`` itself, presented
as a ``TrapInterrupt`` at the ``ecall``. A real interrupt at an older
position after a younger trap is run only in the next-PC bench
(``nextpc_older_after_trap``).

5.8 Conditional targets after code changes
------------------------------------------

The predictors train at commit, and a micro-op delivered with ``pred_taken``
set is predicted to ``pred_target`` (Interface Specification, section 4.7).
Once a conditional branch has been resolved taken and has committed, the
target it is predicted to must therefore be its own, also where a stale
prediction made decode correct its block (Interface Specification,
section 4.5). With ``+cond_target`` the back end checks the target of every
correct-path conditional branch that is delivered with ``pred_taken`` set.
The check lives in ``dv/top/gz_tb_cond_pkg.sv``. A branch is named by its PC
and its encoding as the trace gives it, and its taken target is the PC plus
the B-type or CB-type immediate decoded from those bits, so no expected value
comes from the unit.

A branch is armed when its first taken resolution on the correct path
commits. From then on every delivery of it that is predicted taken must carry
that target, and each one seen is counted as checked. Blocks predicted before
the training write may still carry the old target, so the deliveries within
the next 25 blocks on the micro-op port after the arming are exempt. A block
is a run of micro-ops with one FTQ index. The bound is the 23 younger blocks
that can share the FTQ with the branch's own when its BTB write is taken,
and the two lookups after that write that can still answer from the state
before it (gz_btb, section 5).

A ``fence.i``, an ``sfence.vma`` or a ``satp`` write that commits disarms
every branch, and a committed store disarms the branches whose bytes it
writes. A page-table store without ``sfence.vma`` disarms nothing, so code
reached through a mapping that changes without a fence is outside the check.
Only correct-path deliveries are checked.

The check is off by default, because a BTB tag alias (gz_btb, section 10)
predicts a branch to the target of the branch it aliases. Of 18 other
top-level tests run with ``+cond_target=1`` added to their knobs, every one
held except ``top_uopc_dr7_fold_alias``, whose two branches at aliasing
addresses are predicted to each other's targets.

The probe ``tb_gz_cond_probe``, bound to the ports of gz_nextpc, counts the
decode corrections whose next PC lies in ``+cond_corr`` and the conditional
BTB writes, and prints how many of those writes name the fall-through of
the branch. The tests of ``dv/top/tests_cond_target.mk`` are listed in the
following table. Each runs twice, the second time with the back end always
ready, resolutions within 4 cycles and commits within 8.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Test
     - Program
     - Check
   * - ``top_btb_cond_target_remap_1``, ``_2``
     - ``btb_cond_remap``
     - S-mode under Sv39. The old code of the page at ``window`` closes a
       loop with a ``c.bnez`` at halfword 29 of the line at ``window +
       0xc0``, taken on 31 passes of 32. After ``sfence.vma`` the page maps
       to new code whose loop closes with a ``bne`` at halfword 28 of that
       line, taken on 31 passes of 32 to ``window + 0x78``, with a ``jal``
       behind it. The stale slot lies in the second half of the ``bne``, and
       the correction at the ``bne`` must hit ``cond_corr_in_range``. At
       least 100 deliveries must be checked in 384 passes (``sfence_vma``,
       ``walk_sv39``, ``btb_hit``)
   * - ``top_btb_cond_target_smc_1``, ``_2``
     - ``btb_cond_smc``
     - M-mode. A 4-byte ``bne`` at the first halfword of a line closes a hot
       loop. Stores and ``fence.i`` replace it with a ``c.bnez`` to another
       target at the same address, and then with a ``bne`` to a third
       target. A second function then has a ``c.bnez`` at halfword 29
       replaced by a ``bne`` at halfword 28, as in the remap test, and
       its correction must hit ``cond_corr_in_range``. At least 100
       deliveries must be checked, and a stale target must be seen before
       arming (``cond_target_stale_before``, ``fence_i``, ``snoop_store``,
       ``btb_hit``)

Every test also requires ``cond_target_armed`` and ``cond_target_checked``.

5.9 Code rewritten by another agent
-----------------------------------

The tests of ``dv/top/tests_snoop.mk`` run ``snoop_accept``, a loop of 3,600
passes over three lines in M-mode without translation. Its first line holds
the rewritten ``add t5`` at byte 26 (``gz_rewrite_site``). Two bits of a
xorshift pick one of two ways back to the loop head, a conditional branch
taken in a quarter of the passes or a jump, so many passes end in a
mispredict that restarts fetch on the decode path, and the loop runs from
the micro-op cache in between. The back end is always ready and commits and
resolves within 4 cycles. Every test requires ``rewrite``,
``rewrite_new_delivered``, ``rewrite_checked_cache`` and
``snoop_at_decode_fetch``, so it fails where none of its snoops meets a
block fetch on the decode path. The tests are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Test
     - Seed
     - Rewrites
   * - ``top_snoop_accept_timed``
     - 1
     - 300 to 900 cycles apart, each snooped at the edge at which fetch
       takes a block of the line on the decode path (``+rewrite_timed``,
       ``+rewrite_decode``)
   * - ``top_snoop_accept_sweep_1`` to ``_3``
     - 1 to 3
     - 150 to 900 cycles apart and untimed, so their snoops fall at any
       phase of the loop

The sweeps meet a decode-path fetch of the line only by chance, on a few of
their 121 to 130 rewrites, so the timed test is the one that holds the case.

6 Cover Points
==============

The cover points are counted by the models and printed at the end of every
run. The following table lists those that tests require.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Event
   * - ``page_cross_translated``
     - a correct-path instruction across a page boundary under translation
   * - ``walk_sv39``, ``walk_sv48``
     - a walk in that mode
   * - ``fetch_exception_1``, ``fetch_exception_12``
     - a trap at an expected fetch-fault micro-op
   * - ``fence_i``, ``sfence_vma``, ``csr_write``
     - the trap or request was sent
   * - ``snoop_store``
     - a snoop of a line written by a committed store
   * - ``fused``
     - a fused micro-op matched
   * - ``l2_error_first_request``
     - a first response failed in an ``l2_err_first`` range
   * - ``l2_error_fault``, ``l2_error_retry``
     - an access fault of an injected error, and its retry
   * - ``redirect_full_ftq``
     - a mispredict in the youngest entry while the held micro-ops span all
       24 FTQ entries
   * - ``redirect_fills_snoops``
     - a redirect with L2 requests pending and a snoop waiting
   * - ``snoop_pending_miss``
     - a snoop of a line with a pending request
   * - ``two_lanes``, ``two_lanes_mispredict``
     - both lanes valid in one cycle, and both mispredicting
   * - ``mistaint_with_younger_mispredict``
     - a mistaint that wins over a younger mispredict in the same cycle
   * - ``replayed_load``
     - a replayed load matched with ``taint`` set
   * - ``reset_in_traffic``
     - a reset after the first trap
   * - ``start_trap_first_cycle``, ``csr_first_cycle``, ``snoop_first_cycle``
     - a transfer on that port in the first cycle after reset
   * - ``cond_target_armed``
     - a conditional resolved taken on the correct path committed, and its
       target is checked from then on
   * - ``cond_target_checked``
     - an armed conditional delivered predicted taken after its grace
   * - ``cond_target_stale_before``
     - a conditional delivered predicted taken to another target before it
       was armed
   * - ``cond_corr_in_range``
     - a decode correction whose next PC lies in the ``cond_corr`` range
   * - ``rewrite``, ``rewrite_new_delivered``
     - a rewrite of the code at ``rewrite_site``, and a correct-path
       micro-op there of a newer version than the one before it
   * - ``rewrite_checked_cache``
     - a checked micro-op at ``rewrite_site`` that gz_merge took from a
       micro-op cache packet
   * - ``snoop_at_decode_fetch``
     - a snoop of the rewritten line accepted at the edge at which fetch
       takes a block of the line on the decode path

7 Figures
=========

The figures are printed as ``FIGURE`` lines and fail their test when they
miss the target of the Interface Specification, section 11. The legacy
figure counts instructions (a fused pair as two) from the first to the last
micro-op between the start and stop marks of ``straight_line``, which bracket
its second pass. Each correct-path restart after the first 8 is filed by
what served its first correct-path micro-op: the micro-op cache (the merge
stage took that micro-op from a cache packet after the restart began), decode
from a line present in the L1 or the fill buffer, or decode after an L1 miss
(an L2 request for its line was sent after the restart began or was still
unanswered then). The latency figure of each class is its largest value, and
a class's histogram is printed as well. ``top_mispredict_latency`` holds the
decode class to 12 and ``top_uopc_mispredict_latency`` the micro-op cache
class to 8, each with at least 16 samples. The L1-miss class is printed
without a limit, as the Interface Specification, section 11, states, and
every restart over its limit prints a ``LATENCY_CASE`` line. With
``+figure=restart_latency`` both the decode and the micro-op cache class are
held to their limits. Each class also prints how many of its restarts saw a
micro-op cache line written between the redirect and their first micro-op
(``_with_cache_writes``).

The micro-op cache figure of a kernel of L blocks a pass counts its
micro-ops from the start of pass ceil(24 / L) + 4 to the end of its
next-to-last pass, whose successor holds the exit mispredict, over the
cycles between the first and the last of them.
Each kernel is printed with its bound (section 5.1), ``uopc_ipc_min`` is the
smallest figure of a program, and ``uopc_ipc_min_held`` the smallest of the
kernels whose bound reaches 7.2. The figures and their targets are listed
in the following table. The measured values are given in the README,
section Measured results, and every kernel that misses its target is listed
in the Known Issues, section 1.3.

.. list-table::
   :header-rows: 1
   :widths: 40 16 44

   * - Figure
     - Target
     - Test
   * - ``legacy_ipc``
     - 3.5
     - ``top_legacy_ipc``
   * - ``mispredict_latency_decode``
     - 12
     - ``top_mispredict_latency``
   * - ``mispredict_latency_uopc``
     - 8
     - ``top_uopc_mispredict_latency``
   * - ``uopc_ipc_min_held``
     - 7.2
     - ``top_uopc_ipc_hot_1``, ``_hot_3``
   * - ``uopc_ipc_min_held``
     - 7.2
     - ``top_uopc_ipc_wide_1``, ``_wide_2``, ``_rvc_1``, ``_rvc_2``
   * - ``uopc_ipc_min_held``
     - 7.2
     - ``top_uopc_ipc_fused_1``, ``_fused_2``
   * - ``uopc_ipc_NAME`` of a kernel with a bound below 7.2
     - 95% of the bound
     - ``top_uopc_ipc_fused_1`` (s024_a56), ``_fused_2`` (s024_a60,
       s032_a56)
   * - ``uopc_reach_NAME``
     - ceil(24 / L) + 4
     - ``top_uopc_slow_*`` (each program)
   * - ``mispredict_latency_uopc``
     - 8
     - ``top_uopc_r3_2_pending_writes``
   * - ``mispredict_latency_decode``, ``_uopc``
     - 12, 8
     - ``top_pred_r3_5_empty_switch``
   * - ``mispredict_latency_decode``, ``_uopc``
     - 12, 8
     - ``top_pred_r3_5_empty_switch_8``
   * - ``link_ret_mispredicts``
     - 0
     - ``top_len_rvc_calls``, ``_fused_calls``, ``_backend_calls``,
       ``_fused6_call``, ``_corr_calls``
   * - ``empty_ret_checked`` less the failed ones
     - all
     - ``top_empty_ret_restarts``
   * - ``cond_constant_mispredicts``
     - 0
     - ``top_cond_dense``
   * - ``taint_ratio_straight_line``
     - within 3%
     - ``top_taint_ratio_straight_line``
   * - ``taint_ratio_taint_loop``
     - within 3%
     - ``top_taint_ratio_taint_loop``
   * - ``taint_ratio_PROGRAM_min``, ``_max``
     - within 3%
     - ``top_taint_ratio_hotloop_1`` and the seven other
       ``top_taint_ratio_*`` tests of the throughput programs

The kernels of ``top_uopc_ipc_fused_1`` (``s024_a56``, 6.50) and
``top_uopc_ipc_fused_2`` (``s024_a60``, 6.75, and ``s032_a56``, 6.40) have
bounds below 7.2 and are held to 95 per cent of them. The prediction
accuracy of the branch-dense kernels (``top_pred_rand_*``,
``cond_mispredict_rate``, ``ind_mispredict_rate``, ``ret_mispredict_rate``)
and the FTQ-full stall cycles (``top_uopc_ftq_full_stall``) are printed as
figures without a target, as is the conditional accuracy of ``top_cond_dense``
by place in the line (``cond_mispredict_rate_slotN``).

8 Open Failures
===============

The failures found by these tests, and the tests that show them, are listed
in the Known Issues document, section 1.1, and in ``dv/known_failing.list``.

9 Formal Proofs
===============

The FTQ is proved with SymbiYosys on gz_ftq built with 4 entries and 2 resolution lanes, against a
reference model that keeps an allocated and a fetched bit per entry and numbers every allocation.
The inputs are free apart from the port contract. Allocation comes only while ``full_o`` is low,
fetch takes only an unfetched entry or the bypassed block, and the first trap precedes any
allocation. The commit index and redirect positions lie in the fetched range, and the commit
index moves only towards younger entries and is never younger than a redirect. Reset may come in
any cycle. The properties are listed in the following table.

.. csv-table::
   :header: Property, Statement
   :widths: 45, 55

   "``p_head``, ``p_tail``, ``p_fetch``, ``p_bypass``, ``p_order``", "head, fetch and tail equal the model's, so head <= fetch <= tail in age"
   "``p_count``, ``p_full``, ``p_alloc_free_entry``", "the count equals the allocated entries and is at most 4, and allocation writes a free entry"
   "``p_restart_tail``, ``p_restart_fetch``, ``p_restart_full``, ``p_train_cut``", "a redirect frees exactly the younger entries, the new block goes into the next entry, and the cut flag follows ``survive``"
   "``p_free_rule``, ``p_free_when_allowed``, ``p_train_entry``", "an entry is freed in the cycle its training read is taken with the commit index past it, and never otherwise"
   "``p_fetch_next``, ``p_fetch_block``, ``p_bypass_entry``, ``p_stored_block``", "fetch takes blocks in allocation order, each once, and after a redirect the first block allocated after it"
   "``p_drain``", "with ``train_ready_i`` held and the commit index on the youngest entry, a full FTQ is down to one entry within 3 cycles"

The jobs of ``make formal`` are listed in the following table.

.. csv-table::
   :header: Job, Engine, Result
   :widths: 22, 28, 50

   "``ftq_prove``", "abc pdr", "all properties proved, unbounded"
   "``ftq_cover``", "smtbmc yices, depth 20", "all 7 reach points hit"
   "``ftq_restart_wide``", "smtbmc yices, depth 16", "counterexample on ``p_fetch``, as required"
   "``ftq_commit_wide``", "smtbmc yices, depth 16", "counterexample on ``p_free_rule``, as required"
   "``nextpc_prove``", "abc pdr", "gz_nextpc allocates only while not full and takes only an existing block"

The wide jobs stretch one contract to the whole allocated range and must fail. A redirect at an
unfetched entry moves fetch past it, and a commit index past an unfetched head frees that head
unfetched. Redirects and the commit index name fetched instructions (interface sections 5.4 and
5.5), so the fetched range is the contract. The same properties run as concurrent assertions at 4
and 24 entries in the ``formal_sim_ftq_*`` tests of ``make test``, which also fail when a reach
point of ``ftq_cover`` is never hit. Bounded checks with smtbmc slow steeply with depth and did not
reach depth 20, so the pdr result stands alone. Outcome records and predictor metadata are not
checked.

The taint checkpoint restore is proved on gz_taint built with 4 FTQ entries
and 2 lanes against ``formal/gz_taint_model.sv``, which keeps the whole map
before and after every position. Redirects name only delivered micro-ops that
are still live. ``p_restore`` states that the map equals the model's from the
second cycle after every redirect, and ``p_valid``, ``p_pos_*`` and
``p_taint_*`` that every delivered micro-op carries the model's taint. The
jobs are listed in the following table.

.. csv-table::
   :header: Job, Engine, Result
   :widths: 22, 28, 50

   "``taint_bmc``", "abc bmc3, depth 8", "4 registers, 4 offsets, pass"
   "``taint_bmc_small``", "abc bmc3, depth 12", "2 registers, 2 offsets, pass"
   "``taint_prove_small``", "abc pdr", "2 registers, 2 offsets, proved unbounded"
   "``taint_cover``", "smtbmc yices, depth 12", "all covers reached"

A full-size unbounded run stopped at its time limit without a result and is
not a job. The same properties run as concurrent assertions in the
``taint_props_*`` tests of ``make test``. The handshake properties of
``nextpc_prove`` have no simulation counterpart.

``make formal`` runs in ``make ci`` and fails it on any job that does not end
as its table says, which includes a time-out and an undecided proof. The jobs
run ``JOBS`` at a time (the number of cores unless set), and every result
line names the mode and, for a bounded job, its depth. The wall times of
``make formal`` on a shared 8-core machine under a load of 15 to 35 are
listed in the following table. They follow the load, and the run takes as
long as ``taint_prove_small``.

.. csv-table::
   :header: Job, One at a time (s), Two at a time (s)
   :widths: 40, 30, 30

   "``ftq_prove``", "16", "50"
   "``ftq_cover``", "3", "9"
   "``ftq_restart_wide``", "2", "7"
   "``ftq_commit_wide``", "1", "9"
   "``nextpc_prove``", "14", "35"
   "``taint_bmc``", "116", "155"
   "``taint_bmc_small``", "36", "67"
   "``taint_prove_small``", "494", "915"
   "``taint_cover``", "3", "5"
   "whole target", "693", "1042"

10 Review Cases
===============

Every case of the Design Review has a covering test, named in its table.

11 Not Covered
==============

The following are not checked by the top-level tests:

- selective ``sfence.vma`` by ASID, because the trace holds no register
  values, so operands are sent only where a knob names them;
- interrupts at positions other than the head or the youngest committed
  micro-op, which the back end never picks;
- the contents of the micro-BTB after a squashed override (second review,
  case 6), which no probe shows; the test checks the delivered micro-ops;
- that the access fault of a failed line is at the first instruction fetched
  from it, except for the line of ``l2_err_line``;
- micro-op cache corrections, of which the correction probe counted none
  in ``dr7_btb_alias``, ``uopc_mispredict``, ``rand_stale_1`` and
  ``kill_stress``, and one in ``corr_pair``, so neither a correction pair
  nor a kill after a cache-path correction is reached;
- a block that needs a landing pad and starts with a fetch fault
  (``lpad_fetch_fault``), which no program reaches;
- wrong-path load addresses, which the trace does not hold, so a wrong-path
  load with clear taint is treated as untrusted while a range is set;
- a rewind held back by a cut and followed by a new rewind, which no port
  shows. ``top_cut_rewind`` reaches 117 rewinds in the cycle of a published
  cut, and no rewind follows in the next cycle (``cut_rewind_then_rewind``);
- a decode correction from a passed copy, which ``top_lap_passed_correction``
  requires and does not reach (``correction_names_passed_block``,
  ``correction_from_passed_copy``);
- a partial kill that names a block the micro-op cache delivered while the
  aligner holds a carry, which no top-level test reaches. The aligner bench
  covers it (gz_align, section 5).

12 Coverage
===========

Line and branch coverage is measured by ``make coverage`` in Verilator,
because the simulator counts none. The target copies ``rtl/`` and ``dv/``
once, builds the top-level testbench and the 12 unit testbenches of
``dv/coverage/benches.list`` from the copy, runs the tests of
``dv/coverage/tests.list`` on these builds with their registered seeds and
plusargs, and merges the data of the tests that pass. Branch coverage counts
the arms of if, case and conditional operators. ``make coverage`` runs in
``make ci`` and fails it in the following cases:

- fewer than 90% of the line points or of the branch arms are hit;
- a cover point of section 12.1 is never hit and is not waived;
- a listed test fails and is not named in ``dv/known_failing.list``.

A listed test that fails as a known issue does not fail the target, but its
coverage data and cover counts are left out, so the figures can drop while
such a test fails. ``JOBS`` (the number of cores unless set) is the number of
tests run at once, and ``COV_JOBS`` (``JOBS`` unless set) the number of
builds run at once and of compile jobs in each build. Verilator 5.052 formats
a conditional between two string literals with a leading space for the
shorter one, so the testbench casts such literals to ``string``.

12.1 Cover points
-----------------

The cover points of the plan are the names that the sources of the coverage
benches pass to ``cover_hit``, so a new point joins the plan when it is
written. A name formatted at run time (``fetch_exception_%0d``,
``walk_level_%0d``, ``fence_%s_%s``, ``replayed_load_%s``,
``trap_arg_taint_%s``) is one point, hit when any of its names is, and the
names seen are printed beside it. ``dv/coverage/cover_points.py`` reads the
``COVER`` lines of the passing tests and prints every point as
``COVERPOINT name count``. A ``COVER`` name that no bench defines, or a call
whose name it cannot read, fails the target. Points that no listed test can
reach are waived in ``dv/coverage/cover_waivers.txt``, one line and a reason
each. A waived point is still printed with its count.

The waived points other than those of the cases that no program reaches
(Known Issues, section 1.4) are listed in the following table.

.. csv-table::
   :header: Cover point, Reason
   :widths: 34, 66

   "``lpad_fetch_fault``", "no program reaches it (section 11)"
   "``watched_line_requested``", "only ``top_fill_wrong_path`` sets ``watch_line``, and its testbench is not built for coverage"
   "``ret_after_rvc_call``, ``ret_after_repair_checked``", "need ``ret_check``, which only the known-issue tests ``top_weak_rvc_return`` and ``top_weak_ras_repair`` set, on a testbench not built for coverage"
   "``wrong_path_over_fill_buffer``", "reached in the simulator by ``top_gadget_serial`` and ``top_fill_wrong_path``; the Verilator runs of the gadget tests draw other random timing and miss it, and the fill testbench is not built for coverage"
   "``block_end_checked``", "checked by ``top_pred_dr6_second_not_taken`` and the stale-end tests of section 5.6 on the prediction probe bench, which is not built for coverage"
   "``ret_empty_cold``", "every return on an empty stack is held and delivered predicted taken to its own address, so no program delivers one cold"

The probes of ``dv/top/tb_gz_ifu_weak.f`` and ``dv/top/tb_gz_ifu_fill.f``
are not built for coverage, so ``icache_install``,
``deferred_install_checked`` and ``btb_train_checked`` are outside the set.

12.2 Exclusions
---------------

The points left out of the figures are listed in
``dv/coverage/exclusions.txt``, a rule and a reason each. A rule names a file
glob, optionally the kind of point (``point=if``, ``point=case`` ..), and a
regular expression on the source text, never a line number, so it follows its
line when the file changes. A rule that matches no point is reported, and a
rule that leaves out a point that was hit fails the target, so only points
that cannot count are left out.

Two kinds of points cannot count. The functions that size the macros from
parameters are evaluated at elaboration only. Verilator 5.052 places the
counter of an arm that ends in ``return`` after the return and drops it as
dead code, so such an arm reads zero even when it runs, and so does the body
of a function that is a single ``return``. The points of this kind are those
that no model of the 13 coverage benches built by Verilator 5.052
increments, and each is named by its own rule: 22 rules over 30 points of gz_align_pick, gz_align_pkg, gz_dec_fuse, gz_guard,
gz_nextpc_pkg, gz_pkg, gz_ras, gz_tage, gz_tage_hist, gz_uopc_build and
gz_uopc_pkg. None of the rules matches a point that any of these models
increments. The other arm of each such test and every other line that holds
a ``return`` still count. Two more points are never incremented in any
model and are counted as missed: a ``case`` arm of gz_dec_pkg and the
``default`` of a state machine in gz_fill_buffer.

12.3 Results
------------

The figures of ``make coverage``, with the named exclusions of section 12.2,
are listed in the following table. They were taken by a whole ``.ci/run``
on a clean clone of commit 1e63f28 with an empty home folder.

.. csv-table::
   :header: Figure, Target, Measured
   :widths: 40, 30, 30

   "``coverage_line``", "90%", "98.7% (1,464 of 1,483)"
   "``coverage_branch``", "90%", "97.5% (2,148 of 2,201)"
   "``cover_points_hit``", "every point not waived", "129 of 129, 11 waived"

That run passed all 97 listed tests, ``top_pred_domain_switch`` among
them. The points of the cases that no program reaches (Known Issues,
section 1.4) and of benches not built for coverage are waived with their
reasons in ``dv/coverage/cover_waivers.txt``. Verilator draws other random values than the simulator from
the same seed, so a Verilator run can find a fault that the simulator run
misses, and can miss a point that the simulator reaches: the held kill of
a full FTQ's youngest entry is reached at seed 1 in both, which is why
``top_kill_held_1`` is the listed test for it.

12.4 Run time
-------------

``make ci`` first builds the test programs, which coverage and the tests
both read. It then runs coverage in a first lane and lint with elaboration, the
mutants, ``make formal`` and the tests one after another in a second lane,
both under the jobs of the calling make. Each part writes its output to
``build/ci/PART.log``, and the logs are printed once both lanes are done,
each with its wall time and exit code, the tests last, so that their count
closes the output. Every part runs even if another one fails, and any
failing part fails the target. No test, proof or cover point is left out.

The wall times of ``.ci/run`` on a clean clone with an empty home folder,
on commit 1e63f28, are listed in the following table. The whole run took
19 min 24 s.

.. csv-table::
   :header: Part, Lane, Wall time (s)
   :widths: 40, 30, 30

   "test programs", "before both lanes", "8"
   "lint and elaboration", "second", "22"
   "mutants", "second", "36"
   "``make formal``", "second", "250"
   "tests", "second", "733"
   "``make coverage``", "first", "1,143"

The back-end model calls its report once, at the end of the cycle that
finished the run, and not from each of the nine callers of its finish
function. A report called from every caller is copied into each of them,
and the top-level coverage build then holds one C++ function of 18 MB that
compiles for more than 50 min. With the single call the largest generated
file is 3.3 MB.

The top-level coverage build is one Verilator model whose C++ is compiled in
``COV_JOBS`` groups. Under a load of 60 to 110 on an 8-core machine its two
largest groups ran 22 min of wall time for about 3 min of CPU time each, so
the wall time of that build follows the load and not the compile itself.
``--output-split-cfuncs`` is not used, because it does not split the
longest function, the back end's clocked block with its tasks inlined
(74,594 lines).

13 Gate-Level Run
=================

``make gatesim`` runs one top-level test on the gate netlist of
``make synth-gz_ifu`` (or on ``GATESIM_NETLIST``, such as a routed netlist)
with the ASAP7 cell models of the PDK and the macro models of
``rtl/macros``, outside CI. The cells run without their timing blocks, and
every flop and every macro word starts unknown. The testbench of section 1
is used as it is, with the netlist in place of the RTL, so the micro-ops
are checked against the reference model. The probes bound into RTL modules
find no target in the flat netlist, so tests that need them are not run
this way.

``dv/gates/tb_gz_ifu_xcheck.sv`` adds the checks of the following table.
Each failure is an error of the testbench, so the run fails.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Outputs
   * - From the first clock edge in reset on, every cycle
     - ``uop_o.valid``, ``csr_req_ready_o``, ``csr_rsp_o.valid``,
       ``l2_req_o.valid``, ``snoop_ready_o`` and ``walk_req_o.valid`` are
       known
   * - While valid
     - every bit of the micro-op of each valid lane, of ``csr_rsp_o``, of
       ``l2_req_o`` and of ``walk_req_o`` is known

The results are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``make gatesim`` on the netlist of ``make synth-gz_ifu`` of the
       final RTL, program ``ecall_roundtrip``, seed 1
     - passed, with the figures of Implementation, section 8
   * - The same run on a copy of the netlist of an earlier build (1,074,273
       cells) whose flops have their reset pins tied inactive (a deliberate
       test fault)
     - failed as it should: ``uop_o.valid``, ``csr_rsp_o.valid``,
       ``l2_req_o.valid`` and ``walk_req_o.valid`` unknown at the first
       edge in reset
