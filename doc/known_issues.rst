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
   * - ``make synth`` misses the clock by 298.5 ps with wires estimated from
       the area, at the scratchpad's tap table (``tap_off`` of
       ``sqb_gather_taps``, from ``first_entry``), since the ring overfill
       check changed the host port. The BNN block is not released on this
       RTL.
     - The scratchpad's sources did not change, and the RTL before the check
       gives +87.5 ps in the same run. Synthesis of the whole block now builds
       the tap offset, a subtract of the first entry, an add to the tap base
       and a compare in one stage, as a ripple of full adders. The path must
       be split in the RTL. The scratchpad's unit layout was not run again.
   * - The gate-level network test runs one small frame (24x16) on one seed,
       with zero-delay cell models.
     - A larger frame on the synthesized netlist takes hours in the
       simulator. The same network runs on the RTL in ``make test``.
   * - The HDR gate-level run takes one test case, two 16x8 frames on one
       seed, with zero-delay cell models.
     - Sign-off asks for one top-level test on the netlist, and the
       smallest frames keep the run near three minutes. Every frame test runs
       on the RTL in ``make test``.
   * - In the HDR block, before layout, flops on paths from input ports miss
       hold by up to 15.7 ps in ``make synth BLOCK=hdr`` (-2,581 ps in total).
     - Synthesis does not repair hold. Every HDR layout repairs it and meets
       hold at both corners (``make pnr``).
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
   * - The eqy proofs of HDR mutants h20 and h25 take 8 to 16 minutes each
       in ``make mutants``, the longer time on a busy machine.
     - The flow pairs the denoise unit's registers by name and proves each of
       its 3,316 partitions. A miter of the two copies did not finish.
