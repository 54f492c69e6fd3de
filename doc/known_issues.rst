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
   * - The eqy flow of HDR mutants h20 and h25 takes 8 to 16 minutes each,
       so ``make mutants`` proves them with the same method in one Yosys
       process instead.
     - The flow pairs the denoise unit's registers by name and proves each of
       its 3,316 partitions in a process of its own. A miter of the two
       copies did not finish. ``dv/mutants/equiv/prove.py ID --table
       dv/tests/hdr/mutants.tsv --eqy`` still runs the flow.
   * - The encoder's 640x360 throughput tests, its 2,048-wide frame and its
       read footprint at 640x360 run in the long tier only
       (``make test-all``), although the throughput targets ask for the
       640x360 I and P frames in ``make test``. Their last figures (732.5 and
       727.4 cycles per MB) predate the latest changes to the transform and
       the entropy coder.
     - Each takes the default simulator many minutes per frame, past the
       per-landing time aim.
   * - No encoder test codes a 1920x1080 P frame, so its throughput target
       is not measured.
     - The frame takes hours on the default simulator. A Verilator entry in
       the long tier, as the BNN pyramid has, is still to be written.
   * - The encoder quality targets (P_Skip share of a static scene, inter
       share and bytes of a panned scene, PSNR of a textured scene) are
       measured on the model only, not once on the RTL.
     - The RTL equals the model on every frame that the tests code, but no
       top-level test codes these scenes yet.
   * - The encoder block has no coverage step, no gate-level run and no
       layout yet. ``make coverage`` and ``make gate`` say so and run the
       other blocks; with ``BLOCK=enc`` they fail.
     - The block is not at release. Its coverage exclusions and plan points
       are still to be written.
   * - The encoder block misses 450 MHz before layout (``make synth
       BLOCK=enc``): -181.1 ps worst slack with wires estimated from the
       area, at mode decision's candidate vector bits, with the transform
       unit's dequantizer at -92.0 ps and the reference window at -11.0 ps.
       Without wires every path meets (+284.1 ps).
     - The paths were split twice in the RTL in each of the transform
       unit, the entropy coder and mode decision; the entropy coder now
       meets, and the figures move by up to 100 ps between runs. The vector
       bit count and the dequantizer's multiply need a further stage, or
       carry-save form.
   * - Before layout, flops on paths from the encoder's input ports miss
       hold by up to 15.7 ps in ``make synth BLOCK=enc``.
     - Synthesis does not repair hold; layout will.
   * - Mode decision (``sqb_enc_decide``, about 860 lines of logic) and the
       encoder's register block (``sqb_enc_regs``, about 740) are past the
       house style's split at about 600 lines.
     - Not yet split.
   * - Synthesis of the encoder warns at seven reads that can pass the end
       of an array (in the register block, the reference window and mode
       decision's final choice).
     - The indices stay in range in operation, but the netlist may give any
       value there and the routed-netlist proof refuses such a reference.
       They must be rewritten as full-range selects before layout.
   * - The encoder's bit bound is conservative, so MBs that would fit the
       profile's 3,200 bits are coded as I_PCM: in mild noise at QP 8 and
       below, and in white noise at QP 32 and below.
     - The bound counts each level at the longest code that its suffix
       length can reach. The stream stays within the profile; only the bytes
       grow.
   * - The encoder tests bound ``ERR_MB`` by the MB rows of the failing
       range only, and no test makes the cycle-level requests that meet in
       the specification's table (a push in the cycle of a take, an error on
       a frame's last write response, two error responses in one cycle).
     - These need a memory model and a register master that place an event
       in a given cycle, which the testbench does not have yet.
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
       block take about 14 minutes, over the ten-minute aim, and its six CI
       steps need about 38 minutes, over the half-hour aim.
     - The BNN suite needs 1,509 s of CPU time on the simulator, and its
       longest entry (``top_bankfit``) alone takes 357 s. The six steps need
       4,574 s of CPU time, half of which is about 38 minutes. The
       continuous integration page gives each step.
