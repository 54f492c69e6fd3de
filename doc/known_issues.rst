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
   * - The scratchpad unit does not meet the layout targets (best run:
       setup -94.8 ps at the slow corner, hold -476.1 ps at the slow and
       -329.8 ps at the fast corner, every net routed, no router DRC
       violation).
     - Input ports are timed from the ideal clock, while the scratchpad's
       registers see 390 to 710 ps of clock tree, so hold repair pads every
       input and its buffers spoil setup. The 8,064-flop luma beat FIFO also
       makes the clock tree deep. Fixes: time inputs against a virtual clock
       with the expected latency, move that FIFO into a RAM, and register
       the layer fields that the tap walk reads.
   * - The array unit misses hold at the fast corner by 3.5 ps after layout
       (setup +199.1 ps slow, +780.8 ps fast, every net routed, no router DRC
       violation).
     - A pipeline copy lengthened in detailed routing. A larger hold margin
       in the post-route repair, or the input timing fix above, is expected
       to clear it. An experiment with the input fix met every target.
   * - Layout is taken unit by unit, not as the whole block.
     - The block synthesizes to about 204,000 cells, past the 40,000 at which
       the requirements allow it. The host port, sequencer, DMA, weight
       buffer and post-processing units meet every layout target
       (``make pnr``), and their routed netlists prove equal to their RTL
       (``make equiv``).
   * - Equivalence of the host port, DMA, post-processing and scratchpad
       netlists holds only
       with an unknown value of the RTL taken as any value.
     - Their RTL has case arms with no match and reads past the end of an
       index, and the stricter proof ran out of time.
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
