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
       15.7 ps in ``make synth`` (-2,814 ps in total).
     - Synthesis does not repair hold. Every unit's layout repairs it and
       meets hold at both corners (``make pnr``).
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
       hold by up to 15.7 ps in ``make synth BLOCK=hdr`` (-2,582 ps in total).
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
   * - The eqy flow of HDR mutants h20 and h25 takes 8 to 16 minutes each,
       so ``make mutants`` proves them with the same method in one Yosys
       process instead.
     - The flow pairs the denoise unit's registers by name and proves each of
       its 3,316 partitions in a process of its own. A miter of the two
       copies did not finish. ``dv/mutants/equiv/prove.py ID --table
       dv/tests/hdr/mutants.tsv --eqy`` still runs the flow.
   * - The encoder's gate-level run takes one test case, a 48x16 I frame and P
       frame on one seed, with zero-delay cell models, and takes 16 to 45
       minutes (``make gate BLOCK=enc``).
     - The netlist of about 219,000 cells runs at two to five cycles a second
       in the simulator, so larger frames would take hours. Every frame test
       runs on the RTL in ``make test``.
   * - The encoder's long-tier frame tests (the 2,048-wide frame and the read
       footprint at 640x360, ``make test-all``, ``enc_top_frames_long``)
       were not run on the final RTL.
     - They take the default simulator many minutes per frame. The
       1920x1080 P frame of the long tier ran on the final RTL, and every
       per-landing frame test runs in ``make test``.
   * - Before layout, flops on paths from the encoder's input ports miss
       hold by up to 15.7 ps in ``make synth BLOCK=enc`` (-517 ps in total).
     - Synthesis does not repair hold. Every encoder layout repairs it and
       meets hold at both corners (``make pnr``).
   * - The held weight read error of ``top_flush_delayed`` meets a
       destination write that the scratchpad holds off at one of its 24
       points (78 cycles into the last channel group).
     - The case checks the event, the halt and the next job, but not that
       it meets the stall. A timing change could move the stall out of the
       sweep, and ``make coverage`` would not notice, because the abort and
       soft reset sweeps also hit ``c_flush_dst_stalled``.
   * - ``test_drain`` finds the soft reset pulse by watching the host's
       internal ``soft_reset`` signal, to tell whether a write completed
       before the pulse.
     - The ports show the pulse only as four cycles with every ready low,
       which a write that waits for the pulse cannot tell from the drain.
       The test checks at the ports that no handshake falls in those
       cycles and that the pulse lasts four cycles.
   * - Only ``test_extent`` checks that a job leaves the scratchpad words
       outside its maps unchanged, and that no candidate record is written
       past the count in the event.
     - The other top-level tests compare only the words of each bank's last
       map and the records that the model expects.
   * - An earlier map of a chained network is checked only through the
       layer that reads it.
     - After each job the tests read back the last map written to each
       bank, because the debug window takes about 2 ms of CPU a word.
   * - No CI test is known to write a map up to the top of a bank in the
       default build (``top_extent`` reaches linear word 9,200 of 32,768).
     - The bank-fit cases fill a bank of the quarter-depth build
       (``top_bankfit``), because a map at the default build's limit takes
       about four times as long.
   * - The paths between two units are timed only in ``make synth``, flat
       and without a clock tree, and not in any layout.
     - Each unit's layout gives each side of such a path 70 % of the period
       against its own registers, so the two budgets do not add up. The
       blocks are laid out unit by unit, and no layout of a whole block
       has been run.
   * - A unit's ports are timed against one register at the median clock
       insertion delay of the unit, while a neighbour's register at
       integration can sit anywhere on its tree (314 to 634 ps at the slow
       corner in the scratchpad, 165 to 515 ps in the encoder window).
     - A path between units can then see up to about half its tree's spread
       more or less skew than its layout gave it. Only a layout of the whole
       block would time these paths with their real clock arrivals.
   * - Each encoder reference window bank (108 x 128 bits) takes a whole
       256x256 macro, 33,500 um2 for the 12 banks.
     - The one-port RAM wrapper maps every RAM of 65 to 256 words and more
       than 39 bits to that macro. Two 128x64 macros a bank would take about
       a quarter of the area, but need a wrapper change checked against the
       HDR block's line buffers.
   * - Lines 145 to 172 and 179 of ``sqb_enc_decide_cost.sv`` (the lambda table
       and the positive arm of the vector code number) show no hits in
       ``make coverage BLOCK=enc``.
     - The tests code QP 26 and positive vector differences, and the
       streams equal the model's, so the lines run. Why Verilator counts no
       hit in these functions was not traced. They count as uncovered.
   * - A unit's setup slack in ``make synth`` moves by up to about 200 ps when
       logic elsewhere in the same block changes.
     - Each block is synthesized flat, so a change anywhere moves the
       placement estimate of every unit. The synthesis run itself is
       reproducible (same netlist for the same sources), and its figures
       hold for the commit they were measured on.
   * - The encoder's bit bound is conservative, so MBs that would fit the
       profile's 3,200 bits are coded as I_PCM: in mild noise at QP 8 and
       below, and in white noise at QP 32 and below.
     - The bound counts each level at the longest code that its suffix
       length can reach. The stream stays within the profile; only the bytes
       grow.
   * - The encoder write DMA burst properties are checked to depth 17 only,
       the frame order properties to depth 20, and the entropy coder's MB
       order to depth 16 (``make formal BLOCK=enc``; that each MB is taken
       exactly once is proved without a bound).
     - An unbounded run of the write DMA did not finish in 10 minutes, and the
       bounded check slows sharply past depth 17. Within 17 cycles fewer than
       nine bursts can be outstanding, so the limit of 16 is checked only by
       the assertions in simulation. A frame that completes normally takes
       more than 48 cycles, because the write DMA issues its 24 row bursts at
       most one every two cycles, so the order check reaches aborted and
       failed frames only. The MB order check slows sharply past depth 16;
       the same order is asserted in every simulation.
   * - With two jobs, ``make lint``, ``make test`` and ``make elab`` of the BNN
       block need about 14 minutes, over the ten-minute aim, and its six CI
       steps about 38 minutes, over the half-hour aim.
     - They took 1,705 s and about 4,570 s of CPU time in the last full run.
       The longest BNN entries in ``make test`` are ``top_flush`` (266 s),
       ``top_extent`` (238 s), ``top_plan`` (138 s), ``top_firmware``
       (128 s) and ``top_mac`` (125 s). ``top_bankfit`` runs at the limit of
       the quarter-depth build (85 s instead of 409 s), and the mutant step
       takes its baselines from the regression, but the suite itself is
       large.
   * - With two jobs, ``make lint``, ``make test`` and ``make elab`` of the
       encoder block need at least 10 minutes, at the ten-minute aim, and
       may pass it.
     - They took 1,170 s of CPU time in the last full run (about 2,960 s for
       its six steps, so at least 25 minutes). The 640x360 throughput frames
       (``enc_top_perf_frames``) take 503 s of it, and 420 s again in
       ``make coverage``.
   * - The CPU time of the whole ``.ci/run`` moves with the machine and its
       load: 176 and 197 minutes in two runs on a loaded machine, 116
       minutes on an idle one, and 171 minutes in the last run, on an idle
       machine of the same size, against the budget of 180 minutes.
     - In the last run the proofs, which had not changed, took 59 % more CPU
       time than in the 116-minute run, and the other steps rose alike. The
       continuous integration page gives the last run by step.
