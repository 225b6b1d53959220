==================================
gz_uq: Micro-op Queue and Policy
==================================

1 Design
========

gz_uq holds up to 48 micro-ops between decode and the back end and presents
them as 8-lane bundles from an output register. It also contains the policy
CSRs (``gz_uq_csr``), whose fields are read by the other units through
``policy_o``.

The queue is built as 8 banks of 6 rows, one bank for each lane. Slot s of the
circular queue sits in bank s mod 8 at row s / 8. Because 48 is a multiple of
8, any 8 consecutive slots fall into 8 different banks. A write of up to 8
micro-ops rotates the input bundle by the write bank, and a read of up to 8
selects one row in each bank and rotates the result by the read bank, so no
48-to-1 multiplexer is needed.

2 Ports
=======

The ports are listed in the following table. All types are those of
``gz_pkg`` and are also module type parameters.

.. list-table:: Ports of gz_uq.
   :header-rows: 1
   :widths: 24 8 20 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``flush_i``
     - in
     - logic
     - back-end redirect acted on in this cycle
   * - ``ftq_head_i``
     - in
     - ``gz_ftq_idx_t``
     - oldest FTQ entry, used by the order assertion only
   * - ``dec_bundle_i``
     - in
     - ``gz_bundle_t``
     - micro-ops from decode, lanes filled from lane 0
   * - ``dec_bundle_ready_o``
     - out
     - logic
     - room for a whole input bundle
   * - ``uop_o``
     - out
     - ``gz_bundle_t``
     - bundle to the back end
   * - ``uop_ready_i``
     - in
     - logic
     - the back end takes the whole bundle
   * - ``trap_hold_i``
     - in
     - logic
     - a registered trap waits in gz_nextpc, nothing is presented
   * - ``csr_req_i``, ``csr_req_ready_o``
     - in, out
     - ``gz_csr_req_t``
     - policy CSR access and its ready
   * - ``csr_rsp_o``
     - out
     - ``gz_csr_rsp_t``
     - response, one cycle after acceptance
   * - ``policy_o``
     - out
     - ``gz_policy_t``
     - current policy
   * - ``flush_req_o``
     - out
     - ``gz_flush_req_t``
     - one-cycle flush pulses

3 Queue Operation
=================

``dec_bundle_ready_o`` is high when at most 40 micro-ops are stored outside
the output register, so a bundle of 8 always fits. It does not depend on the
output side in the same cycle. A bundle is taken when lane 0 is valid and
ready is high, and its valid lanes are written in lane order.

The output register is loaded when it is empty or when the back end takes its
bundle. It is loaded with the oldest min(8, n) micro-ops, where n counts the
stored micro-ops and those of the input bundle taken in the same cycle. An
input micro-op that goes straight to the output register is also written into
its slot, which is freed at once. A micro-op taken from decode on one edge can
therefore be presented to the back end in the next cycle, and an empty queue
adds no cycle beyond the output register. A presented bundle stays unchanged
until it is taken.

In a cycle with ``trap_hold_i`` the output valid bits are forced to zero and
the output register keeps its bundle whatever ``uop_ready_i`` says. The back
end flushed when it sent the trap, so it would take a bundle presented then
as the handler's first micro-ops. The flush of the trap follows in the next
cycle.

In a cycle with ``flush_i`` the output valid bits are forced to zero, any
input transfer in that cycle is dropped, and the queue and the output register
are emptied at the clock edge. The flush does not gate the bank writes. A
bundle offered in a flush cycle may be written into its slots, but the count
and the output register are cleared on the same edge, so those slots are
never read.

3.1 Counts and timing
---------------------

The input valid lanes are a thermometer code, so the input count is taken from
the position of the last valid lane rather than from an adder over the lanes.
The output count is the stored count plus the input count, limited to 8. When
8 or more micro-ops are stored the limit applies at once, and otherwise the
stored count fits 3 bits and a 4-bit sum decides it. The next stored count is
the single sum of the stored count, the input count and the negated output
count. Each bank reads its row through a select over its 6 rows, so a row
index past the last row reads zero and not an undefined value.

The flush is kept out of the input handshake, because with it there the
unit misses the 2,500 ps clock at the ASAP7 slow corner by 60.6 ps in
synthesis. The synthesis and layout figures of the unit are given in the
Gazipur-IFU Implementation, sections 5.7 and 6.4.

4 Policy CSRs
=============

4.1 Access
----------

``csr_req_ready_o`` is high in every cycle out of reset, from the first cycle
after reset on. Each accepted access is answered in the next cycle. A read
returns the register value after every earlier write. A write also returns
the value the register held before it. An address outside 0x5C0 to 0x5C3
returns ``error`` set and ``rdata`` zero and changes nothing.

4.2 Registers
-------------

The registers are listed in the following table. Bits not listed read 0 and
ignore writes.

.. list-table:: Policy CSRs.
   :header-rows: 1
   :widths: 12 14 10 14 50

   * - Address
     - Name
     - Bits
     - Reset
     - Field
   * - 0x5C0
     - gzpolicy
     - 1:0
     - 0
     - FENCE_U: 0 off, 1 no-allocate, 2 serializing
   * -
     -
     - 3:2
     - 0
     - FENCE_S, coded as FENCE_U
   * -
     -
     - 5:4
     - 0
     - FENCE_M, coded as FENCE_U
   * -
     -
     - 8
     - 0
     - TAINT_TRAP_ARGS
   * -
     -
     - 9
     - 0
     - TAINT_UNTRUSTED_LOAD
   * -
     -
     - 16
     - 1
     - DEFERRED_FILL
   * -
     -
     - 24
     - 0
     - FLUSH_PRED_ON_SWITCH
   * -
     -
     - 25
     - 0
     - FLUSH_UOPC_ON_SWITCH
   * - 0x5C1
     - gzdomain
     - 3:0
     - 0
     - DOMAIN
   * - 0x5C2
     - gztaintarg
     - 31:1
     - 0x0003_FC00
     - bit n set taints xn, for n from 1 to 31, bit 0 reads 0
   * - 0x5C3
     - gzflush
     - 2:0
     - 0
     - write-one UOPC (0), PRED (1), ITLB (2), read as 0

A write of 3 to a fence field leaves that field unchanged, while the other
fields of the same write take effect.

4.3 Flush pulses
----------------

``flush_req_o`` bits are asserted for exactly one cycle, in the cycle in which
the response of the write that causes them is presented. ``domain_switch``
is set by a gzdomain write whose value differs from the current domain, and
``uopc``, ``pred`` and ``itlb`` by a gzflush write with the matching bit set.

5 Assertions
============

The concurrent assertions of the unit are listed in the following table.

.. list-table:: Assertions of gz_uq.
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - ``a_no_overflow``
     - stored and written micro-ops never exceed 48
   * - ``a_no_underflow``
     - the output never takes more micro-ops than exist
   * - ``a_output_held``
     - a presented bundle is unchanged until taken unless flushed
   * - ``a_output_lanes_packed``, ``a_input_lanes_packed``
     - valid lanes are filled from lane 0 without gaps
   * - ``a_input_count``
     - the input count equals the number of valid input lanes
   * - ``a_rows_in_range``
     - the read and write rows never pass row 5
   * - ``a_program_order``
     - positions within the output bundle are in program order
   * - ``a_response_follows_request``, ``a_no_unrequested_response``
     - one CSR response for each accepted request, one cycle later
   * - ``a_fence_not_reserved``
     - no fence field ever holds 3

6 Verification
==============

The testbench ``dv/uq`` drives gz_uq with random input bundles of 1 to 4 or 1
to 8 lanes, random back-end readiness, random flushes, random trap holds and random CSR
accesses
(every field, the reserved fence value 3, unchanged and changed domains,
neighbouring and random unknown addresses). Its queue model checks every
presented lane, the number of valid lanes after each load of the output
register, and the input ready. Its CSR model checks each response, the policy
output in every cycle and the flush pulses. All four registers are read after
reset to check their reset values.

The tests are listed in the following table and run with ``make test``.

.. list-table:: Tests of gz_uq.
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``uq_random_seed1``
     - random traffic with 4-lane input
   * - ``uq_random_seed2``
     - random traffic with 8-lane input
   * - ``uq_stream_4``, ``uq_stream_8``
     - both sides always ready, every input micro-op must leave at the input
       rate
   * - ``uq_backpressure``
     - back end ready 20% of cycles, so the queue fills and input ready drops
   * - ``uq_reset``
     - reset under traffic, then a CSR access and a bundle in the first cycle
       after reset and a read of every register
   * - ``uq_trap_hold``
     - full input bundles and the back end always ready, with ``trap_hold_i``
       high in 15% of cycles: nothing is presented and nothing is taken
       while it is high, checked on at least 100 held full bundles
