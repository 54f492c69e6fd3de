Known issues
============

This list holds every failing test, missed target and feature not yet built,
one line each with its reason, and the weaknesses that are known but not
failures. A release has all its features and no known data corruption or
hang.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - No test covers the WBUF_ROWS layer check (plan point
       ``c_reject_wbuf_rows``).
     - The WINDOW check rejects every layer that would fail it in every
       supported build, so no legal entry reaches it.
   * - Two formal results are bounded only: both slots free and no bank
       flagged at every job start (depth 48), and every handed-over event
       written exactly once and in order (depth 30).
     - Their unbounded proofs did not finish within 30 minutes. The bank rule
       and the event slot rule are proved without a bound (``make formal``).
   * - In the HDR block, the statistics bins are checked to add up to the
       pixels counted only to depth 7 (``make formal``).
     - Induction on the 64-bin sum did not finish in 10 minutes, and the
       bounded check slows sharply past depth 7. Each bin's own count is proved
       without a bound, and since every pixel falls in exactly one bin, the
       sum follows. The sum is also asserted in every simulation.
   * - The frame pyramid test runs on Verilator, not on the default
       simulator.
     - The default simulator was more than three times slower on the first
       full-size scale and cannot finish the 22 scales within the test's
       two-hour limit. ``make test-all`` names Verilator for that entry.
   * - ``make elab`` warns (SV-217) at lines of the post-processing packer and
       the scratchpad destination port that read a register file, and at
       three lines of the post-processing threshold stage that read thresholds
       loaded from the threshold table.
     - The register file's simulation model returns x on a read of the row
       written in the same cycle. No ``sqb_ram_fifo`` makes that read, which
       the assertion ``a_ram_rows`` of its bound checker checks, and the
       warnings go when the model returns data instead. A threshold entry has
       no reset value and reads as x until you write it, so a layer must only
       use thresholds that you have written.
   * - Before layout, flops on paths from input ports miss hold by up to
       15.7 ps in ``make synth`` (-2,893 ps in total).
     - Synthesis does not repair hold. Every unit's layout repairs it and
       meets hold at both corners (``make pnr``).
   * - The gate-level network test runs one small frame (24x16) on one seed,
       with zero-delay cell models.
     - A larger frame on the synthesized netlist takes hours in the
       simulator. The same network runs on the RTL in ``make test``.
   * - No test drives the cycle-level outcomes of the refused register
       writes that the specification gives in its table of requests that
       meet (for example a ``WT_BASE`` write in the cycle a job is
       accepted).
     - The refused writes themselves are tested at the top level
       (``test_guards``), and the outcomes in the table follow from the
       registered guard conditions, read in the RTL only.
   * - A ``JOB_PROD`` write that moves the producer index onto or past
       ``JOB_CONS`` is not refused, so jobs posted beyond a full ring are
       lost.
     - The ring indices wrap, so the hardware cannot tell a full ring from
       an empty one by the indices alone. The specification gives firmware
       the rule of at most ``JOB_SIZE - 1`` jobs posted.
   * - The HDR block has no layout, no proof of a routed netlist and no
       gate-level run yet. ``make pnr``, ``make equiv`` and ``make gate``
       take the BNN block's units only.
     - These are release steps, and the HDR block is not released. Its
       default build is synthesized and timed (``make synth BLOCK=hdr``).
   * - In the HDR block, before layout, flops on paths from input ports miss
       hold by up to 26.1 ps in ``make synth BLOCK=hdr`` (-2,596 ps in total).
     - Synthesis does not repair hold, and the block has not been laid out.
   * - HDR frames narrower than 128 pixels are read below one pixel a cycle
       (about 0.95 at 64 pixels and 0.53 at 32, in the DMA unit test
       ``read_throughput``).
     - Read bursts end at each row end and eight are outstanding, so a short
       row cannot keep the read latency covered. The throughput targets
       apply to 640 and 1,920 pixel rows, where the block gives 0.990 and
       0.997 pixels a cycle.
   * - In the HDR block, that read requests stay inside their frame is
       checked in simulation only (``a_reads_in_frame``).
     - The port ordering proof leaves the pixel pipeline out, so a frame can
       complete there with rows still unread. Read ordering against the
       previous frame's writes is proved without a bound (``make formal``).
   * - No HDR test wraps ``DONE_STATUS.COUNT`` past 65,535.
     - A wrap needs 65,536 frames. It is written in the specification only.
   * - The eqy flow of HDR mutants h20 and h25 takes 8 to 12 minutes each,
       so ``make mutants`` proves them with the same method in one Yosys
       process instead.
     - The flow pairs the denoise unit's registers by name and proves each of
       its 3,316 partitions in a process of its own. A miter of the two
       copies did not finish. ``dv/mutants/equiv/prove.py ID --table
       dv/tests/hdr/mutants.tsv --eqy`` still runs the flow.
   * - With two jobs, ``make lint``, ``make test`` and ``make elab`` of the BNN
       block take about 14 minutes, over the ten-minute aim, and its six CI
       steps need about 38 minutes, over the half-hour aim.
     - The BNN suite needs 1,509 s of CPU time on the simulator, and its
       longest entry (``top_bankfit``) alone takes 357 s. The six steps need
       4,574 s of CPU time, half of which is about 38 minutes. The README's
       section on continuous integration gives each step.
