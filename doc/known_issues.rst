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
   * - The scratchpad unit misses hold at the fast corner by 22.4 ps on
       output ports (``vec_cmd`` and the other array-side outputs). Every
       other layout target is met: setup +352.0 ps slow and +845.1 ps fast,
       hold +66.2 ps slow, every net routed, no router DRC violation
       (``make pnr PNR_UNIT=spad``). Its routed netlist proves equal to the
       RTL (``make equiv PNR_UNIT=spad``).
     - Its ports are timed against one clock latency (320 ps) at both
       corners, while its registers' clock tree is about twice as deep at the
       slow corner as at the fast one, and shallower at the fast corner after
       routing than hold repair saw. An earlier run at the same latency met
       fast-corner hold (+10.5 ps) and missed slow-corner setup by 5.7 ps on
       an input path that the RTL has since fixed. A port clock that follows
       the unit's own tree at each corner is expected to clear both. The
       release waits for this.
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
       the scratchpad destination port that read a register file.
     - The register file's simulation model returns x on a read of the row
       written in the same cycle. No queue makes that read, which the
       assertion ``a_queue_rows`` checks, and the warnings go when the model
       returns data instead.
   * - Before layout, flops on paths from input ports miss hold by up to
       15.7 ps in ``make synth`` (-2,701 ps in total).
     - Synthesis does not repair hold. Every unit's layout repairs it and
       meets hold at both corners (``make pnr``).
   * - The gate-level network test runs one small frame (24x16) on one seed,
       with zero-delay cell models.
     - A larger frame on the synthesized netlist takes hours in the
       simulator. The same network runs on the RTL in ``make test``.
