HDR block test plan
===================

The HDR block is verified against its transaction-level model
(``dv/tests/hdr/hdrmodel``) and the interface specification. The top-level
tests write curves, global settings and frame registers as firmware would,
push frames, and compare the output rows, the statistics record and the
status registers with what the model returns for the same inputs. The memory
behind the block is an AXI RAM with 120-cycle reads and random stalls on
every channel. The host port, frame control, DMA, merge, statistics and
window units also have testbenches of their own, which drive their
interfaces directly and reach states that are slow or awkward to set up
through the ports. Bound checker modules
(``dv/tests/hdr/checkers/sqb_hdr_<unit>_chk.sv``) assert the invariants in
every test of every bench that contains their unit.

This page lists what the tests must exercise. Each row names a feature, a
corner case or an invariant, the test that exercises it and its cover point.
The cover points are cover properties in
``dv/tests/hdr/checkers/sqb_hdr_<unit>_cov.sv``. Each unit's points are bound
by its own ``sqb_hdr_<unit>_cov_bind.sv``, so a unit testbench counts
towards the plan as well as the top level. A point's name here is the label
of its cover property.

Measuring the plan
------------------

``make coverage BLOCK=hdr`` (or ``python3 dv/coverage.py --block hdr``) runs
every cocotb entry of the block's per-landing suite on Verilator with line,
branch and user coverage, merges the data and checks three things:

* Line and branch coverage of the RTL of both shipped builds is at least
  90 %, with the exclusions of ``dv/tests/hdr/coverage_exclusions.txt``.
* Every cover point in the tables below is hit by at least one test.
* The names match one to one. A point in a table with no cover property in
  the data, or a cover property with no row here, fails the run, and so does
  a point listed under `Points that cannot be hit`_ that a test hits after
  all.

The run prints the figures per file and per unit, and every point with its
hit count, and writes both to ``build/coverage/hdr``. You can repeat the
check on the data of the last run with ``--report-only``. ``make coverage``
with the default ``BLOCK=all`` checks the BNN block and the HDR block one
after the other, each against its own figures and plan.

Tests are named as module and case. A top-level module is named alone (for
example ``test_frames.test_smallest_frame``), and a unit module with its
folder under ``dv/tests/hdr`` (for example
``unit/window/test_window.test_widest_frame``). A point is hit in the cycle
named in its section or row, and the cover modules read the units' ports and
internal signals, such as the state and the pipeline flags, through their
bindings.

Frames and formats
------------------

A frame point is hit in the cycle in which frame control starts the frame.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - One exposure
     - ``test_frames.test_one_exposure``
     - ``c_frame_one_exposure``
   * - Two exposures
     - ``test_frames.test_two_exposures``
     - ``c_frame_two_exposures``
   * - Three exposures
     - ``test_frames.test_three_exposures``
     - ``c_frame_three_exposures``
   * - Reference on (temporal filter)
     - ``test_frames.test_reference_on_off``
     - ``c_frame_reference``
   * - CFA phase RGGB
     - ``test_frames.test_cfa_phases``
     - ``c_frame_cfa_rggb``
   * - CFA phase GRBG
     - ``test_frames.test_cfa_phases``
     - ``c_frame_cfa_grbg``
   * - CFA phase GBRG
     - ``test_frames.test_cfa_phases``
     - ``c_frame_cfa_gbrg``
   * - CFA phase BGGR
     - ``test_frames.test_cfa_phases``
     - ``c_frame_cfa_bggr``
   * - A width that is not a multiple of eight, so every row ends with a
       partial beat
     - ``test_frames.test_width_not_multiple_of_eight``
     - ``c_frame_partial_beat``
   * - The smallest frame, 16 x 8
     - ``test_frames.test_smallest_frame``
     - ``c_frame_smallest``
   * - A frame that names curve bank 1
     - ``test_plan.test_bank_switch``
     - ``c_frame_bank_one``
   * - The widest frame of the build (2,048, and 256 in the narrow build)
     - ``unit/window/test_window.test_widest_frame``
     - ``c_window_widest``
   * - A row's last beat written with the strobes of its live pixels only
     - ``test_frames.test_width_not_multiple_of_eight``
     - ``c_write_partial_beat``

Merge and tone rules
--------------------

A merge point is hit in the stage that picks the weight, in either merge
stage. A stage that a frame does not use hits none of them.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - A saturated longer sample takes weight 0
     - ``unit/merge/test_merge.test_highlight_saturated``
     - ``c_merge_saturated``
   * - A saturated longer sample whose difference is past the ghost
       threshold still takes weight 0 (design review HDR-1)
     - ``unit/merge/test_merge.test_highlight_saturated``
     - ``c_merge_saturated_ghost``
   * - An unsaturated difference past the ghost threshold takes weight 256
     - ``unit/merge/test_merge.test_ghost_edges``
     - ``c_merge_ghost``
   * - Otherwise the merge weight curve gives the weight
     - ``unit/merge/test_merge.test_random_frames``
     - ``c_merge_curve_weight``
   * - A raw sample below the black level clamps to 0
     - ``unit/merge/test_merge.test_random_frames``
     - ``c_black_clamp``
   * - An E0 sample at or above ``SAT_LEVEL`` is counted
     - ``unit/merge/test_merge.test_random_frames``
     - ``c_count_saturated``
   * - A sample of the shortest exposure at or below ``DARK_LEVEL`` is
       counted
     - ``unit/merge/test_merge.test_random_frames``
     - ``c_count_dark``
   * - The first tone segment (merged value below 4)
     - ``unit/merge/test_merge.test_tone_edges``
     - ``c_tone_first_segment``
   * - The last tone segment (merged value of 2^19 or more), which the 74
       knots make addressable (design review HDR-6)
     - ``unit/merge/test_merge.test_tone_edges``
     - ``c_tone_last_segment``

Window edges and mirrors
------------------------

A row point is hit where the window picks its top and bottom taps, and a
column point where it picks its left and right taps, for an output pixel at
that edge. Each is reached by every frame, so the smallest frame covers them
all.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - Output row 0: the top taps mirror the row below
     - ``unit/window/test_window.test_smallest_frame``
     - ``c_mirror_row_0``
   * - Output row 1: the top taps mirror the centre row
     - ``unit/window/test_window.test_smallest_frame``
     - ``c_mirror_row_1``
   * - Output row H - 1: the bottom taps mirror the centre row
     - ``unit/window/test_window.test_smallest_frame``
     - ``c_mirror_row_last``
   * - Output row H - 2: the bottom taps mirror the top row
     - ``unit/window/test_window.test_smallest_frame``
     - ``c_mirror_row_next_to_last``
   * - Output column 0: the left taps mirror the right column
     - ``unit/window/test_window.test_smallest_frame``
     - ``c_mirror_column_0``
   * - Output column 1: the left taps mirror the centre column
     - ``unit/window/test_window.test_smallest_frame``
     - ``c_mirror_column_1``
   * - Output column W - 1: the right taps mirror the centre column
     - ``unit/window/test_window.test_smallest_frame``
     - ``c_mirror_column_last``
   * - Output column W - 2: the right taps mirror the left column
     - ``unit/window/test_window.test_smallest_frame``
     - ``c_mirror_column_next_to_last``
   * - A line buffer is written again with a later row, so the four buffers
       wrap (design review HDR-3)
     - ``unit/window/test_window.test_random_sizes``
     - ``c_line_buffer_wrap``

Denoise
-------

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - An outer tap exactly at the unrounded sigma threshold is included
       (design review HDR-4)
     - ``unit/window/test_window.test_threshold_edge``
     - ``c_sigma_at_threshold``
   * - Every tap within the sigma threshold (nine taps averaged)
     - ``unit/window/test_window.test_threshold_edge``
     - ``c_sigma_all_taps``
   * - Only the centre tap within the threshold
     - ``unit/window/test_window.test_threshold_edge``
     - ``c_sigma_centre_only``
   * - The motion level n clamps at 4,095 with the reference on
     - ``unit/window/test_window.test_motion_extremes``
     - ``c_motion_clamped``
   * - Alpha 0 with the reference on: the output is the reference
     - ``unit/window/test_window.test_reference_only``
     - ``c_alpha_zero``
   * - Alpha 64 with the reference on: the output is the filtered value
     - ``test_frames.test_two_exposures``
     - ``c_alpha_one``

Statistics
----------

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - Two pixels in a row fall in one bin, so the second takes the
       forwarded count
     - ``unit/stats/test_stats.test_single_bin``
     - ``c_hist_forward``
   * - A pixel in bin 0
     - ``unit/stats/test_stats.test_frames``
     - ``c_hist_bin_first``
   * - A pixel in bin 63
     - ``unit/stats/test_stats.test_frames``
     - ``c_hist_bin_last``
   * - The record waits because the OUT buffer is full
     - ``unit/dma/test_dma.write_backpressure``
     - ``c_record_held``
   * - The record is written in its own bursts after the last row
     - ``test_frames.test_one_exposure``
     - ``c_record_burst``

Queue and push checks
---------------------

A push point is hit in the cycle in which the push takes effect.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - Accepted push
     - ``unit/host/test_host.test_queue_full_and_take``
     - ``c_push_accepted``
   * - Refused, ``FULL``
     - ``unit/host/test_host.test_queue_full_and_take``
     - ``c_push_full``
   * - Refused, ``WIDTH``
     - ``unit/host/test_host.test_push_reasons``
     - ``c_push_width``
   * - Refused, ``HEIGHT``
     - ``unit/host/test_host.test_push_reasons``
     - ``c_push_height``
   * - Refused, ``EXPOSURES``
     - ``unit/host/test_host.test_push_reasons``
     - ``c_push_exposures``
   * - Refused, ``RATIO``
     - ``unit/host/test_host.test_push_reasons``
     - ``c_push_ratio``
   * - Refused, ``ALIGN``
     - ``unit/host/test_host.test_push_reasons``
     - ``c_push_align``
   * - Refused, ``STRIDE``
     - ``unit/host/test_host.test_push_reasons``
     - ``c_push_stride``
   * - A push in the cycle in which frame control takes the head of a full
       queue is refused with ``FULL``
     - ``unit/host/test_host.test_queue_full_and_take``
     - ``c_push_at_take``
   * - A push accepted while ``ABORTING`` is set
     - ``test_plan.test_push_while_aborting``
     - ``c_push_while_aborting``
   * - Global settings written while a frame waits in the queue leave its
       copy unchanged (design review HDR-7)
     - ``unit/host/test_host.test_globals_copied_at_push``
     - ``c_globals_while_queued``

Curve banks
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - A write into the running frame's bank is refused
     - ``unit/host/test_host.test_bank_guard``
     - ``c_bank_refused_running``
   * - A write into a queued frame's bank is refused
     - ``unit/host/test_host.test_bank_guard``
     - ``c_bank_refused_queued``
   * - A write into a queued frame's bank in the cycle in which that frame
       starts is refused
     - ``unit/host/test_host.test_bank_guard``
     - ``c_bank_refused_at_start``
   * - A write into the other bank while a frame runs is taken, and the
       next frame uses it
     - ``test_plan.test_bank_switch``
     - ``c_bank_write_while_running``

Errors
------

A frame error point is hit when the teardown ends and ``FRAME_ERROR`` is
raised, from the first error that frame control captured.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - Error on an E0 read
     - ``test_plan.test_error_on_each_stream``
     - ``c_error_e0``
   * - Error on an E1 read
     - ``test_plan.test_error_on_each_stream``
     - ``c_error_e1``
   * - Error on an E2 read
     - ``test_plan.test_error_on_each_stream``
     - ``c_error_e2``
   * - Error on a REF read
     - ``test_plan.test_error_on_each_stream``
     - ``c_error_ref``
   * - Error on an OUT write
     - ``test_plan.test_error_on_each_stream``
     - ``c_error_out``
   * - Error on the statistics record write
     - ``test_plan.test_error_on_each_stream``
     - ``c_error_stats``
   * - The captured response is SLVERR
     - ``test_plan.test_error_on_each_stream``
     - ``c_error_slverr``
   * - The captured response is DECERR
     - ``test_plan.test_error_on_each_stream``
     - ``c_error_decerr``
   * - A read error and a write error arrive in one cycle as the frame's
       first, and the read stream is captured (SLVERR on R with DECERR on B,
       and DECERR on R with SLVERR on B)
     - ``test_errors.test_read_slverr_meets_write_decerr``,
       ``test_errors.test_read_decerr_meets_write_slverr``
     - ``c_error_read_meets_write``
   * - Read beats after a stop or an error are dropped
     - ``unit/dma/test_dma.read_errors``
     - ``c_read_drop``
   * - A second error response in the same frame is dropped unreported
     - ``unit/dma/test_dma.read_errors``
     - ``c_read_error_after_error``
   * - Beats left in a stream buffer by a stopped frame are dropped at the
       next start
     - ``unit/dma/test_dma.stop_mid_frame``
     - ``c_stream_discard``
   * - OUT beats that no burst took are dropped from a stopped frame's
       buffer
     - ``unit/dma/test_dma.write_errors``
     - ``c_write_drain``
   * - Register write to an unmapped address or an unlisted curve offset
     - ``unit/host/test_host.test_unmapped``
     - ``c_axil_write_slverr``
   * - Register read from an unmapped address
     - ``unit/host/test_host.test_unmapped``
     - ``c_axil_read_slverr``

Abort, resume and reset
-----------------------

An abort point is hit in the cycle in which frame control sees the abort
request.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - Abort while idle
     - ``unit/ctrl/test_ctrl.test_abort``
     - ``c_abort_idle``
   * - Abort while halted (clears the halt)
     - ``unit/ctrl/test_ctrl.test_abort``
     - ``c_abort_halted``
   * - Abort while a frame runs
     - ``unit/ctrl/test_ctrl.test_abort``
     - ``c_abort_running``
   * - Abort in the cycle in which the frame completes
     - ``unit/ctrl/test_ctrl.test_abort``
     - ``c_abort_at_complete``
   * - Abort during an error teardown
     - ``unit/ctrl/test_ctrl.test_abort``
     - ``c_abort_error_teardown``
   * - A second abort during an abort teardown
     - ``test_plan.test_abort_twice``
     - ``c_abort_abort_teardown``
   * - ``ABORT`` and ``RESUME`` in one write (the abort wins)
     - ``unit/host/test_host.test_ctrl_and_status``
     - ``c_abort_with_resume``
   * - ``RESUME`` while halted starts the queued frame
     - ``unit/ctrl/test_ctrl.test_error_halt_resume``
     - ``c_resume_halted``
   * - ``RESUME`` while not halted is ignored
     - ``unit/host/test_host.test_ctrl_and_status``
     - ``c_resume_ignored``
   * - A frame completes after ``ENABLE`` was cleared while it ran
     - ``unit/ctrl/test_ctrl.test_enable``
     - ``c_complete_disabled``
   * - ``rst_n`` falls with read and write bursts in flight (design review
       HDR-5)
     - ``test_frames.test_reset_mid_frame``
     - ``c_reset_mid_traffic``
   * - A register access is offered in the first cycle after ``rst_n``
       rises
     - ``unit/host/test_host.test_first_cycle_after_reset``
     - ``c_axil_after_reset``

Flow control and credits
------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - The next slot waits for an E0 pixel
     - ``test_frames.test_one_exposure``
     - ``c_wait_e0``
   * - The next slot waits for an E1 pixel
     - ``test_frames.test_two_exposures``
     - ``c_wait_e1``
   * - The next slot waits for an E2 pixel
     - ``test_frames.test_three_exposures``
     - ``c_wait_e2``
   * - The next slot waits for a REF pixel
     - ``test_frames.test_reference_on_off``
     - ``c_wait_ref``
   * - The next slot waits for an output credit in a pixel row
     - ``unit/ctrl/test_ctrl.test_credit_gating``
     - ``c_credit_wait``
   * - The next slot waits for an output credit in a flush row (design
       review HDR-2)
     - ``unit/ctrl/test_ctrl.test_credit_gating``
     - ``c_credit_wait_flush_row``
   * - Row 1 of a frame wider than the OUT buffer is issued past column
       512 with every credit still free, because no slot before row 2 takes
       one (design review HDR-2)
     - ``test_frames.test_wide_frame``
     - ``c_credit_wide_row``
   * - Eight read bursts outstanding
     - ``unit/dma/test_dma.read_throughput``
     - ``c_reads_outstanding_8``
   * - Eight write bursts waiting for their responses, with the write
       responses held back
     - ``test_plan.test_write_responses_held``
     - ``c_writes_outstanding_8``
   * - A 16-beat read burst
     - ``test_frames.test_wide_frame``
     - ``c_read_burst_16``
   * - A 16-beat write burst
     - ``test_frames.test_wide_frame``
     - ``c_write_burst_16``
   * - A read burst cut at a 4 KiB boundary inside a row
     - ``unit/dma/test_dma.read_frames``
     - ``c_read_split_4k``
   * - A write burst cut at a 4 KiB boundary inside a row
     - ``unit/dma/test_dma.write_frames``
     - ``c_write_split_4k``

Performance
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - The next frame is taken less than 32 cycles after the previous one
       completes
     - ``test_frames.test_chained_queue``
     - ``c_frame_gap``
   * - 64 slots issued in 64 consecutive cycles
     - ``test_frames.test_wide_frame``
     - ``c_issue_streak``

Quality targets
---------------

``make test`` measures the two quality targets. The static noisy scene runs
on the model in ``model/test_hdr_quality.test_temporal_noise_gain`` and on
the RTL in ``test_frames.test_static_scene_gain``, whose output frames must
also equal the model's. The 18-bit scene runs on the model in
``model/test_hdr_quality.test_linear_reconstruction_18_bits``, because the
merged value is not seen at the ports. Both scenes use the black levels 64,
60, 58 and 66 (R, Gr, Gb, B), ``SAT_LEVEL`` 4,000, ``DARK_LEVEL`` 72 and
``SIGMA_K`` 0x20 (2.0). A raw sample is the scene's value in E0 codes,
divided by the exposure ratio, with noise where given, rounded, plus the
black level and clipped to 0 to 4,095.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - 
     - Static noisy scene
     - 18-bit scene as three exposures
   * - Scene
     - The model's natural scene (smooth shading, four flat patches, a
       bright disc and a 5 % fine texture) with floor 60 and peak 2,500 E0
       codes and seed 3. 48 x 24 on the RTL and 96 x 48 on the model, one
       exposure, CFA RGGB.
     - A radiance that rises log-evenly from 2 to 2^19 E0 codes along each
       row, with the rows offset, 256 x 32, CFA GBRG. Three exposures with
       ``E1_RATIO`` 0x1000 (16) and ``E2_RATIO`` 0x8000 (128). Some pixels
       lie beyond the range of E1 (above 62,976) and some saturate in all
       three exposures.
   * - Noise
     - A new exposure in every frame, with Poisson shot noise at 2
       electrons per code and Gaussian read noise of 3 codes rms.
     - None.
   * - Frames
     - Eight frames of the same scene, pushed back to back. Frame 0 has
       ``REF_ENABLE`` clear. Frames 1 to 7 have it set, with REF at the
       previous frame's OUT.
     - One frame.
   * - Curves
     - Merge weight 256 up to 2,400, falling on a raised cosine to 0 at
       3,700. Ghost threshold ``96 + 6 * sqrt(v_l)``. Tone ``4095 * ln(1 +
       x / 16) / ln(1 + 2^20 / 16)``. Sigma equal to the tone curve's slope
       times the noise ``sqrt(3^2 + x / 2)`` at the linear value x that maps
       to c, at least 0.5 codes, with inverse sigma its reciprocal. Alpha 10
       up to n = 384, rising linearly to 64 at n = 1,280.
     - The same, except that the sigma curve is built for a read noise of 2
       codes and 4 electrons per code. Neither it nor the tone curve
       affects the measure.
   * - Measure
     - The clean frame is the model's ``cur`` of the scene exposed without
       noise. With PSNR taken as ``10 * log10(4095^2 / e)``, where e is the
       mean squared difference from the clean frame over every pixel, the
       gain is the PSNR of the eighth frame's output minus that of its own
       ``cur``. It must be at least 6 dB.
     - The error of a pixel is ``|M - radiance| / radiance``, with M the
       model's merged 20-bit value. Over every pixel in which at least one
       exposure is below ``SAT_LEVEL``, the largest error must be at most
       1 %.

Points that cannot be hit
-------------------------

These points have cover properties and stay in the data, but no legal
stimulus reaches them. ``make coverage`` fails if one is hit, so that this
list is corrected.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Reason
   * - ``c_blend_clamp_low``
     - The output clamp on a valid pixel at 0. Alpha is at most 64, so the
       blend lies between the reference and the filtered value, both within
       0 to 4,095.
   * - ``c_blend_clamp_high``
     - The output clamp on a valid pixel at 4,095, for the same reason.
