=========================
Gazipur-IFU Known Issues
=========================

1 List
======

Failing tests, missed targets, features not yet built and weaknesses found by
review are listed in the following table, a line and a reason each. A test
listed here still runs in ``make test`` and is reported as a known issue.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Item
     - Kind
     - Reason
   * - Micro-BTB, main BTB, TAGE, indirect predictor, return stacks
     - not built
     - every block is predicted sequential to its line end, and every taken
       branch other than a direct jump costs a mispredict
   * - P2 override
     - not built
     - needs the predictors; the kill of a block and its younger blocks is
       wired and honoured by fetch and align
   * - Micro-op cache and merge stage
     - not built
     - every micro-op comes from legacy decode, so the 7.2 micro-ops a cycle
       target and the 8-cycle micro-op cache latency are not measured
   * - Taint map and guard
     - not built
     - only the replay of a mistainted load sets ``taint``; no fence is
       injected and the fence invariant check is vacuous
   * - Deferred fill buffer
     - not built
     - ``DEFERRED_FILL`` is stored but lines are installed as they return,
       so the squashed-path invariant does not hold yet
   * - Taint-on throughput target
     - not measured
     - needs the taint map and guard
   * - Coverage, formal and mutant targets of the full flow
     - not run
     - they join CI once every unit runs at the top level
   * - Synthesis and layout (``make synth``, ``make pnr``)
     - not run
     - outside the per-landing CI; no timing figure is claimed
