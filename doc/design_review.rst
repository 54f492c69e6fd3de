Snoqualmie-BNN design review
============================

The plan was reviewed against the requirements before design work started,
by reviewers who had no part in it. Each finding is a concrete case that
failed under the plan. The plan was then fixed, and the fixes are part of
the interface specification and the design. A second review of the fixed
plan found five more cases (DR-17 to DR-21).

Severity is serious where the case gives wrong results, loses or duplicates
data or hangs the block, and minor where it costs performance, test time or
a check that should have been there. The last column names the tests that
cover the case, by their path under ``dv/tests`` and their test function,
and the assertions by their checker module under ``dv/checkers``. Every
test named here runs in ``make test`` except ``top/test_frame.py``, which
runs in ``make test-all``. Where nothing covers a case, the column says so.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A 3x3 layer on 32 channels has a second chunk with one live word.
       With the masked words zeroed before the XNOR, each of them matched
       every -1 weight bit, so every sum was 448 too high. At a border pixel
       of a 3x3, 256-channel layer the error passed the 2,304 bound.
     - serious
     - The live-word mask gates the XNOR result in the first array stage.
       Plane mode keeps zeroed activations, because it uses AND.
     - ``unit/array/test_array.py`` ``binary_back_to_back``,
       ``top/test_compute.py`` ``conv_bin_shapes`` (3x3 on 32 channels),
       ``top/test_corners.py`` ``k3_on_32_channels``. The accumulator
       bound is asserted in ``sqb_array_chk``.
   * - DR-2
     - The pitch of layer n's output depends on layer n+1's kernel, and the
       bank-fit check of layer n+1 depends on layer n+2's kernel. A 160x101
       map with 64 channels fits with k=1 (pitch 322) and misses with k=3
       (pitch 326). Decoding one layer ahead gave a wrong layout or a wrong
       rejection.
     - serious
     - The sequencer reads entries t and t+1 and the kernel and last flag
       of t+2 before a job's first issue, and entry n+1 with the kernel and
       last flag of n+2 while layer n runs.
     - ``model/test_model_rules.py``
       ``test_bank_fit_depends_on_the_next_kernel``,
       ``unit/seq/test_seq.py`` ``bank_fit_looks_two_ahead``,
       ``top/test_corners.py`` ``bank_fit_reads_next_kernel`` (160x101 on
       the default build and 80x50 on the quarter-depth build, whose pitches
       are 162 with k=1 and 166 with k=3) and
       ``bank_fit_passes_with_next_kernel_1`` (80x50 on the quarter-depth
       build)
   * - DR-3
     - In the 128-bit build a 3x3, 256-channel group has 18 chunks, but a
       weight buffer half had 16 rows. Chunks 16 and 17 overwrote chunks 0
       and 1 and the sums were silently wrong.
     - serious
     - A half has ``4096/VEC_BITS`` rows (32 at 128 bits), and a group with
       more chunks than rows is rejected. The plane-mode target applies to
       the default build only.
     - ``top/test_builds.py`` ``binary_layers`` on the 128-bit build (3x3
       on 256 channels, 18 chunks in a 32-row half). Nothing tests the
       rejection, because the window limit is reached first in every
       supported build.
   * - DR-4
     - Ring of 8 with consumer 3 and producer 4. The prefetch read slot 4,
       which still held the previous lap's descriptor, before firmware had
       written it, and the stale descriptor ran.
     - serious
     - A fetch index kept apart from the consumer index. A descriptor is
       read only while the fetch index differs from the producer index.
     - ``top/test_host.py`` ``stale_slot_not_fetched``,
       ``unit/host/test_host.py`` ``test_job_fetch_ring``
   * - DR-5
     - A SLVERR on a weight burst of group 6 while group 5 runs ended the
       job, but the loading half never became ready or free, a half loaded
       for the next layer kept old weights, and the destination bank stayed
       flagged. The next job hung or ran on stale weights.
     - serious
     - One teardown for every abnormal end. It stops issue, drains, drops
       the look-ahead context, frees both halves and clears the bank flags
       before the event. Every job starts with both halves free and no bank
       flagged.
     - ``top/test_corners.py`` ``weight_slverr_then_abort``,
       ``unit/seq/test_seq.py`` ``error_teardown_and_halt``. The clean
       state at job start is asserted in ``sqb_seq_chk``.
   * - DR-6
     - An abort while job 3's event slot read or descriptor 5's read is
       outstanding. Draining the whole DMA discarded that data, so the
       event writer waited forever or wrote twice and job 5 never started.
       A DECERR on the prefetched descriptor 5 would also have ended job 4.
     - serious
     - The drain is per client. Only the job's luma and weight reads are
       discarded and its candidate writes completed. Descriptor, slot and
       event transfers complete normally, and a prefetched descriptor's
       error is held until that job becomes current.
     - ``unit/dma/test_dma.py`` ``flush_in_flight``,
       ``unit/host/test_host.py`` ``test_held_descriptor_error``,
       ``top/test_corners.py`` ``abort_with_failed_prefetch``
   * - DR-7
     - A SLVERR on an event write stopped the writer while the engine went
       idle. An abort while idle does nothing, so only a reset recovered,
       and rewriting or skipping the entry duplicated or lost it.
     - serious
     - The writer stops with the event kept and the job index in
       ``LAST_ERROR``. Firmware reinitializes the queue and writes
       ``CTRL.EVQ_RESTART``, and the writer resumes at slot 0 with that
       event.
     - ``top/test_host.py`` ``event_write_error_restart``,
       ``slot_read_error_restart``, ``unit/host/test_host.py``
       ``test_event_error_restart``
   * - DR-8
     - Plane mode, k5 s2, width 160. An eight-row luma ring led by one
       output row (80 cycles) while a row fetch takes about 140 cycles, so
       the layer ran at 0.56 pixels per cycle. Every width under about 270
       missed 0.9.
     - serious
     - A 32-row ring in the idle bank, the next group's first rows fetched
       before the current group ends, and a sizing rule for the ring.
     - ``top/test_perf.py`` ``plane_rate_width_160``,
       ``unit/spad/test_spad.py`` ``test_plane_rate``
   * - DR-9
     - Rows padded to eight words put all five window rows on the same
       sub-banks, so the luma fill and the gather fought for the ports. At
       width 640 the rate fell to about 0.89 pixels per cycle.
     - minor
     - Ring row pitch of ``8n+4`` words, one burst of fill buffering and
       gather priority on the ports.
     - ``top/test_perf.py`` ``plane_rate_reference_first_layer`` (width
       640)
   * - DR-10
     - The example network has a CONV_BIN layer with cout 64 followed by
       SCORE with cin 256. Nothing caught it, and SCORE read a two-word map
       with an eight-word stride.
     - minor
     - A layer whose cin differs from the previous layer's cout is
       rejected (CIN_CHAIN).
     - ``model/test_model_rules.py`` ``test_later_layer_rejections``,
       ``unit/seq/test_seq.py`` ``rejections``, ``top/test_corners.py``
       ``layer_rejects`` (``cin_chain``)
   * - DR-11
     - At 32 lanes a SCORE record with 32 channels did not fit 64 bytes, and
       a 48-byte record could cross a 4 KiB boundary.
     - minor
     - Records are 64 bytes with a 64-byte aligned base, and SCORE cout is
       at most 16.
     - ``top/test_builds.py`` ``score_candidates`` on the 32-lane build
       (16 channels), ``top/test_host.py`` ``bad_descriptors``
       (unaligned base), ``unit/seq/test_seq.py`` ``rejections`` (cout
       17), ``model/test_model_rules.py``
       ``test_score_cout_limit_follows_lanes``
   * - DR-12
     - SCORE wrote no bank and candidates stop at 1,024, so the 3,600 score
       sums of an 80x45 map could not be checked.
     - minor
     - SCORE writes its saturated scores to its destination bank, where the
       debug window reads them.
     - ``top/test_compute.py`` ``score_with_candidates``
   * - DR-13
     - The candidate cap was per job, while a frame is several scale jobs
       and the cap is per frame.
     - minor
     - A frame-start flag in the descriptor. Count and write address run
       across the scales of a frame.
     - ``top/test_compute.py`` ``candidate_cap_per_frame``,
       ``model/test_model_rules.py`` ``test_frame_spans_jobs``
   * - DR-14
     - An abort written in the cycle in which a job hands over its
       completion. Both paths posted an event and advanced the consumer
       index.
     - minor
     - The handover wins, and the abort finds no job running.
     - ``top/test_host.py`` ``abort_around_handover`` (job-error
       events), ``top/test_corners.py`` ``abort_around_completion`` (done
       events), ``unit/seq/test_seq.py`` ``abort_on_handover``
   * - DR-15
     - At the smallest pyramid scale the previous layer's last group runs
       for 120 cycles while the next layer's first weight group takes about
       260 cycles to arrive, so the gap is about 141 cycles.
     - minor
     - The specification states the condition under which the 96-cycle gap
       applies, and the gap test meets it.
     - ``top/test_perf.py`` ``layer_gap``, ``unit/seq/test_seq.py``
       ``layer_gap``
   * - DR-16
     - A full pyramid takes minutes to simulate, and five builds with thirty
       mutant rebuilds overran the CI stages on a two-core machine.
     - minor
     - Per-landing CI measures the stated layers. The frame figure comes
       from the per-layer counters of one full-size scale. Mutants run
       against unit tests.
     - No test. The suite runs ``top/test_perf.py``
       ``mac_efficiency_3x3_256`` in ``make test`` and
       ``top/test_frame.py`` ``reference_detector_frame`` in
       ``make test-all``, and ``make mutants`` runs each mutant against a
       unit test.
   * - DR-17
     - A descriptor with frame start fails its checks, and the next scales
       of that frame carry no frame start. They appended their candidates
       to the previous frame's buffer and count.
     - serious
     - The block tracks whether a frame is open. A bad frame-start
       descriptor closes it, and a job without frame start while the frame
       is closed ends with a job-error event and writes nothing.
     - ``top/test_corners.py`` ``bad_frame_start_closes_frame``,
       ``unit/seq/test_seq.py`` ``descriptor_errors``,
       ``unit/post/test_post.py`` ``save_restore_and_frame_close``,
       ``model/test_model_rules.py`` ``test_frame_open_rules``
   * - DR-18
     - A reset of the block alone, with bursts in flight. The interconnect
       still expected W beats and offered R beats and B responses that the
       block no longer tracked.
     - serious
     - ``rst_n`` must also reset the connected AXI interconnect and memory.
       A soft reset stops new requests, completes the bursts already issued
       and only then resets the logic.
     - ``top/test_corners.py`` ``soft_reset_mid_job``,
       ``top/test_host.py`` ``reset_mid_traffic``,
       ``unit/dma/test_dma.py`` ``quiesce_then_reset`` and
       ``reset_mid_burst``, ``unit/host/test_host.py``
       ``test_soft_reset``. The rule that ``rst_n`` also resets the
       interconnect and memory is stated in the interface specification
       (Reset) and cannot be tested at the block's ports.
   * - DR-19
     - An aborted SCORE job had already written some records. Its
       candidates stayed inside the frame's list, counted, and the next
       scale appended after them.
     - serious
     - The candidate count, write address and truncation flag are saved at
       job start and restored by the common teardown.
     - ``top/test_corners.py`` ``aborted_scale_records_overwritten``,
       ``unit/post/test_post.py`` ``save_restore_and_frame_close``,
       ``model/test_model_rules.py``
       ``test_rejection_restores_the_frame``
   * - DR-20
     - An abort written while a job was tearing down after an AXI error.
       The plan allowed both an aborted event with the halt cleared and an
       error event with the halt kept.
     - serious
     - The abort is absorbed. The job posts one job-error event and the
       block halts. Only an abort written while halted clears the halt.
     - ``top/test_corners.py`` ``abort_in_error_teardown``,
       ``unit/seq/test_seq.py`` ``error_teardown_and_halt`` and
       ``abort_on_error_handover``
   * - DR-21
     - An unpooled plane layer with 256 output channels. Every group update
       of a pixel hit the same sub-bank, because an eight-word pixel always
       starts on sub-bank 0, so the read-merge-writes of the odd groups ran
       at half rate.
     - minor
     - When a pixel has eight words, its sub-bank is rotated by the pixel
       column.
     - ``top/test_perf.py`` ``plane_rate_unpooled_256`` (rate),
       ``top/test_compute.py`` ``conv_bin_shapes`` (256 output channels,
       placement)
