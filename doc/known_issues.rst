=========================
Gazipur-IFU Known Issues
=========================

1 List
======

Failing tests, missed targets, features not yet built and weaknesses found by
review, by probes or by reasoning are listed in the following tables, a line
and a reason each. A test listed here still runs in ``make test`` and is
reported as a known issue.

1.1 Failing tests
-----------------

The tests below fail and stay in the suite.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_policy_csr``
     - the taint map is not built, so registers tainted by a trap from a
       lower privilege do not taint the micro-ops that read them
   * - ``top_mistaint_mispredict``
     - the taint map is not built, so the result of a replayed load does not
       taint the micro-ops that read it
   * - ``top_mistaint_interrupt``
     - as ``top_mistaint_mispredict``; an earlier run of this test (seed 92)
       also showed the replayed load itself with ``taint`` clear after an
       interrupt at the head, which the present runs stop before reaching, so
       that case stays open until the taint map is built

1.2 Features not built
----------------------

The features below are specified but not built.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Effect
   * - Micro-BTB, main BTB, TAGE, indirect predictor, return stacks
     - every block is predicted sequential to its line end, so every taken
       branch other than a direct jump costs a mispredict
   * - P2 override
     - needs the predictors; fetch and align already honour the kill of a
       block and its younger blocks
   * - Micro-op cache and merge stage
     - every micro-op comes from legacy decode, so neither the 7.2 micro-ops
       a cycle target nor the 8-cycle micro-op cache latency is measured
   * - Taint map and guard
     - only the replay of a mistainted load sets ``taint``, no fence is
       placed, the landing-pad hold does not exist, and the fence invariant
       check of the testbench has nothing to check
   * - Deferred fill buffer
     - ``DEFERRED_FILL`` is stored but lines are installed as they return, so
       a squashed path can leave an I-cache allocation, and protocol-model
       cases 4, 6, 8 and 9 have no test
   * - Taint-on throughput figure
     - needs the taint map and the guard
   * - Line and branch coverage
     - the ``coverage`` target is not written; it joins CI once every unit
       runs at the top level
   * - Equivalence of synthesized and routed netlists
     - ``make pnr`` runs the layout of one unit but no equivalence check yet

1.3 Targets and checks
----------------------

The items below are measured or run, and miss or are only partly done.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status
   * - 400 MHz at the slow corner, whole design
     - missed after two rounds of timing work: ``make synth-gz_ifu`` has one
       failing endpoint at -68.5 ps (best figure), from the fill-install
       register to the probe-hit register of the miss entries; every unit
       alone meets the clock in ``make synth``, gz_align with 11 ps to spare
   * - Layout of the reworked RTL
     - not run; only gz_dec and gz_uq were laid out, before the rework
   * - Design review DR-1
     - no test, because no block is predicted taken before the BTB exists
   * - Sv48 and walker access faults at the top level
     - covered by the fetch unit bench only; no test program reaches them
   * - Landing pads
     - the top-level tests keep every landing-pad enable low

1.4 Weaknesses
--------------

The weaknesses below were found by probes or by reasoning and are not
mended.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Mutant on the tag-read valid bits
     - the row on ``gz_icache_tags`` that updates the read valid bits in the
       wrong cycle is caught only by an assertion on an unknown SRAM request,
       not by a functional check
   * - Overlapping ITLB entries
     - two matching entries (a global and a non-global mapping of one
       address) give a wrong translation; an assertion fires in simulation,
       but there is no priority select
   * - Next-line prefetch
     - never crosses a 4 KiB page, because the physical next line is unknown
       there
   * - Fusion split by a decode correction
     - the reference model fuses any pair in one line; a correction at the
       first instruction of a pair (possible only with a stale BTB entry)
       would split it, so the model must learn block ends before the
       predictors land
   * - Thin timing margins
     - the worst paths of gz_dec and gz_align have 11 to 21 ps of slack in
       synthesis, the layout estimate of gz_ifetch leaves 5 ps, and results
       move by tens of ps between runs
   * - Size of the decode lane
     - ``gz_dec_lane.sv`` holds about 640 lines of logic, past the house limit
       of about 600, because the op decode is called on both encodings
