Known issues
============

This list holds every failing test, missed target and feature not yet built,
one line each with its reason. A release has all its features and no known
data corruption or hang.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - ``make pnr`` does not exist, so there is no layout, no routed timing
       at the slow and fast corners, no equivalence check of the routed
       netlist and no gate-level test. Hold is not repaired (-15.7 ps before
       layout on flops that capture input ports directly).
     - The layout flow and its config are not written yet. Hold repair is a
       layout step.
   * - The reference network figure over the 640x360 pyramid is an estimate.
     - ``make test-all`` runs one full-size scale and scales each layer's
       counter to the other 21 scales by its issue count. This scales each
       layer's fixed start cost with its compute, so the smallest scales are
       underestimated, by far less than the margin to the target.
   * - No test covers the WBUF_ROWS layer check.
     - The WINDOW check rejects every layer that would fail it in every
       supported build, so no legal entry reaches it.
   * - Two formal results are bounded only: both slots free and no bank
       flagged at every job start (depth 48), and every handed-over event
       written exactly once and in order (depth 30).
     - Their unbounded proofs did not finish within 30 minutes. The bank rule
       and the event slot rule are proved without a bound.
   * - The sequencer's branch that turns an AXI error arriving during an
       abort or reject teardown into a job error is never reached.
     - The DMA reports no job error while a teardown flushes job traffic, and
       a rejected layer has no transfer outstanding, so the error cannot
       reach the sequencer then. The top-level tests check that such an error
       is discarded and the job ends aborted.
   * - ``PERF_STALL_BANK`` always reads 0.
     - The sequencer starts a layer only after its source bank is free, so
       the bank rule never holds issue. The formal proof of the bank rule
       shows the stall cannot occur.
