Encoder block test plan
=======================

The encoder block is verified at its ports against the transaction-level
model (``dv/tests/enc/encmodel``) and the interface specification. The
top-level tests write the frame registers as firmware would, push frames,
and compare what the block leaves in memory with what the model returns for
the same inputs: the stream bytes, the REC planes and the done record. The
streams are also decoded by FFmpeg's H.264 decoder (through PyAV), and the
decoded pictures must equal the model's reconstruction. Expected values come
from the model or the decoder only.

Testbench
---------

The testbench is in ``dv/tests/enc/enctb`` and reuses the shared library in
``dv/tb/sqbtb``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - What it does
   * - ``regs.py``
     - Reads the register offsets, constants and field macros from
       ``sw/sqb_enc_regs.h``, so that the tests use the header's names and
       never retype an offset.
   * - ``bench.py``
     - Clock, reset, the AXI4-Lite master and an AXI RAM on the memory port
       with 120-cycle read latency and random stalls on every channel (30 %
       on R and B, 20 % on AR, AW and W by default). The memory and the
       register master are reset with the block. A monitor records each read
       request, read burst end and write response by cycle, and a watchdog
       fails a test that hangs. A test can also have every handshake output
       and ``irq`` checked for x on each cycle out of reset, with the
       request and response fields checked while their valid is asserted.
   * - ``frames.py``
     - Places each frame's NV12 source, side records, REC planes and output
       buffer at 64-byte bases off 4 KiB boundaries with padded strides, runs
       the model, and checks a completed frame. It also checks that every
       write lands in a REC plane or a stream, that every REC byte is written
       exactly once, and that every read stays in the bytes that the
       specification lets a frame read.
   * - ``steps.py``
     - Pushes frames (retrying while the queue is full), reads each frame's
       done record on its interrupt, and runs the checks.
   * - ``scenes.py``
     - Textures, colour bars and noise from the model's scene helpers, whole
       sample motion, and frames that given vectors predict exactly.
   * - ``timing.py``
     - Samples ``irq`` and the memory responses by cycle, drives a register
       access from a chosen cycle, holds a chosen write response (or the R
       channel while its next beat is an error) until a chosen cycle, and
       can send an R and a B error response in one cycle.

A P frame is expected to predict from the model's reconstruction of the
frame before it. Where a test needs a reference that the block did not
write, it loads the reference planes itself.

Running the tests
-----------------

``make test`` runs the per-landing entries. On the default simulator these
are ``enc_top_frames``, ``enc_top_host``, ``enc_top_errors``,
``enc_top_perf``, ``enc_top_narrow`` and ``enc_top_cover``, whose frames are
at most 128x64 and mostly 64x48 or smaller. On Verilator, ``enc_top_perf_frames`` runs the
640x360 throughput frames, ``enc_top_quality`` the quality scenes and
``enc_top_meet`` the requests that meet. The three entries share one
Verilator model. ``make test-all`` adds the long tier, which sets
``ENC_LONG=1`` and runs the 2,048-wide frame and the read footprint at
640x360 on the default simulator, and the 1920x1080 P frame on Verilator
(``enc_top_perf_1080p``). Tests that fail and are listed in
``dv/tests/known_failures.txt`` are reported but do not fail the run, and
each has a line in ``doc/known_issues.rst``.

Frames
------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Feature
     - Test
   * - A 32x32 IDR frame (the smoke test)
     - ``test_frames.test_idr_32x32``
   * - IDR, P, I and P frames in a row, each P frame on the REC planes of
       the frame before (design review ENC-2)
     - ``test_frames.test_idr_p_i_p``
   * - The smallest frame, 16x16
     - ``test_frames.test_smallest_frame``
   * - A 48x16 I frame with I16x16 and I4x4 MBs, then a P frame with
       P_Skip, P_L0_16x16 and I4x4 MBs, with the control outputs checked
       for x (the gate-level case)
     - ``test_frames.test_i_then_p_48x16``
   * - Every I16x16 and chroma intra mode, and I4x4, with
       ``MODE_ENABLE`` intra settings
     - ``test_frames.test_intra_modes``
   * - The last MB column with an intra neighbour D (design review ENC-3)
     - ``test_frames.test_last_column_intra_d``
   * - External vectors at all 16 quarter phases, at the reach, and beyond
       it, with ``PERF_DROPPED``
     - ``test_frames.test_vector_phases_and_reach``
   * - A width that is not a multiple of 64 and a height that is not a
       multiple of 16
     - ``test_frames.test_odd_sizes``
   * - A 256-wide frame, and 2,048 in the long tier
     - ``test_frames.test_wide_frame``, ``test_frames.test_long_wide_frame``
   * - Two rows of 64 MBs, whose REC rows are written in 16 groups a row
     - ``test_frames.test_sixteen_write_groups``
   * - Slices of one and of two MB rows
     - ``test_frames.test_slices``
   * - MB QPs 0 and 51 side by side, and chroma QP offsets -12 and 12
     - ``test_frames.test_qp_offsets_at_extremes``
   * - Every ``MODE_ENABLE`` value with an intra penalty
     - ``test_frames.test_mode_enable``
   * - Forced intra MBs in a P frame
     - ``test_frames.test_forced_intra``
   * - Skip runs at a slice end and at the frame end
     - ``test_frames.test_skip_runs_at_slice_and_frame_end``
   * - Colour bars and noise at QP 0, with I_PCM (design review ENC-1)
     - ``test_frames.test_colour_bars_qp0``, ``test_frames.test_noise_qp0``
   * - Four frames queued back to back
     - ``test_frames.test_back_to_back``
   * - Random sizes, QPs, slices, modes and side records on fixed seeds
     - ``test_frames.test_random_sequences``
   * - Reads only inside the planes, with a memory that answers DECERR
       elsewhere (design review ENC-8), at 64x40 and at 640x360
     - ``test_frames.test_reads_inside_planes``,
       ``test_frames.test_long_reads_inside_planes``

Register port and queue
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Feature
     - Test
   * - ``ID`` and ``CONFIG``
     - ``test_host.test_id_and_config``
   * - Reset values, and a read of ``PUSH``
     - ``test_host.test_reset_values``
   * - Named bits of every read-write register, and 0 elsewhere
     - ``test_host.test_read_write_registers``
   * - SLVERR on writes to read-only registers, with no change
     - ``test_host.test_read_only_refused``
   * - SLVERR and read data 0 at unmapped addresses
     - ``test_host.test_unmapped_addresses``
   * - Every push refusal reason, their order, and pushes at the edge of
       each check
     - ``test_host.test_push_checks``
   * - Two frames held while ``ENABLE`` is clear, a third refused ``FULL``,
       and a push right after a take
     - ``test_host.test_full_queue``
   * - ``INT_STATUS`` write-1-to-clear and ``irq`` for every ``INT_ENABLE``
     - ``test_host.test_interrupts``
   * - A stream write error leaves the done record of the frame before
     - ``test_host.test_done_record_kept_on_error``
   * - A register read in the first cycle after reset
     - ``test_host.test_reset_first_cycle``
   * - ``CONFIG`` and the widest frame of the 256-wide build
     - ``test_narrow.test_widest_frame``

Errors, abort and reset
-----------------------

Each burst error test runs a P frame with side information, with an error
range over MB row 1 of one stream and an I frame queued behind it. It checks
``ERR_STATUS``, the bounds that the range gives on ``ERR_MB``, ``HALTED``,
the kept queue entry, the unchanged done record and that no burst is
outstanding or issued while halted. Then it either resumes, and the queued
frame must match the model, or aborts, and a new IDR frame must match.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Feature
     - Test
   * - SLVERR and DECERR on SIDE, SRC, REF, REC and OUT, each followed by
       a resume or an abort
     - ``test_errors.test_<stream>_<resp>_<resume or abort>`` (ten tests)
   * - Stream overflow at four offsets, then abort and the frame again
     - ``test_errors.test_overflow_offsets``
   * - Overflow with the next frame queued, abort, and both pushed again
       (design review ENC-7)
     - ``test_errors.test_overflow_abort_push_again``
   * - Abort in mid-frame with a frame queued
     - ``test_errors.test_abort_mid_frame``
   * - Abort while idle with two frames queued
     - ``test_errors.test_abort_idle``
   * - Reset of a 128x64 P frame with a write burst open or unanswered and
       two reads outstanding, an access in the first cycle after it, then a
       frame
     - ``test_errors.test_reset_mid_frame``
   * - Overflow, an OUT SLVERR and an abort while the stream buffer is full
       (design review ENC-6)
     - ``test_errors.test_overflow_buffer_full``,
       ``test_errors.test_out_slverr_buffer_full``,
       ``test_errors.test_abort_buffer_full``

Performance
-----------

The throughput tests code a scene with texture and motion at QP 26, with
120-cycle read latency and random stalls on 30 % of the R channel's cycles,
and count the cycles from the frame's first read request to its last write
response. The P frame gives each MB a candidate vector near the motion, and
its stream is decoded after the model's IDR stream.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Test
   * - Cycles per MB of a 640x360 I frame
     - 1,000
     - ``test_perf.test_throughput_i_frame`` (``enc_top_perf_frames``)
   * - Cycles per MB of a 640x360 P frame
     - 1,000
     - ``test_perf.test_throughput_p_frame`` (``enc_top_perf_frames``)
   * - Cycles per MB of a 1920x1080 P frame
     - 1,000
     - ``test_perf.test_throughput_p_frame_1080p`` (long tier,
       ``enc_top_perf_1080p``)
   * - Last write response to the next queued frame's first read request
     - 64 cycles
     - ``test_perf.test_frame_gap``
   * - ``PERF_CYCLES`` against the span from the first read request to the
       last write response, ``PERF_DROPPED`` against the model, and counters
       held while idle
     - ``PERF_CYCLES`` from the span to the span plus 72 cycles (the
       completion bound and the frame gap); the others exact
     - ``test_perf.test_counters``

Every frame of these tests must match the model and the decoder. The README
gives the figures that they measure.

Quality
-------

The quality tests code the scenes of the model's quality checks through the
block at 160x96 (60 MBs) and QP 26, and check every frame against the model
and the decoder before they compare the figure with its target.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Test
   * - Static scene, P_Skip MBs of the P frame
     - at least 95 %
     - ``test_quality.test_static_scene_skip``
   * - Scene panned by (1.25, -0.75) samples with the candidate (5, -3):
       inter MBs of the P frame, and its bytes against the I frame's
     - at least 90 %, at most 30 %
     - ``test_quality.test_pan_with_candidate``
   * - Textured I frame, luma PSNR of the REC planes against the source
     - at least 34 dB
     - ``test_quality.test_textured_scene_psnr``

Requests that meet
------------------

These tests run without random stalls, so that a run repeats cycle for
cycle. Each one first calibrates the bench: it holds a frame's last write
response and releases it in a chosen cycle, which fixes the cycle of the
frame's completion (``FRAME_DONE`` on ``irq``), and it measures how many
cycles after its handshake a write to ``INT_STATUS``, ``PUSH`` and ``CTRL``
takes effect, from the ``irq`` edge that the write causes. A request is then
placed a few cycles before, in and after the cycle of the event, and the
outcome in each cycle is compared with the table of the specification. The
take of a frame is placed by the taken frame's ``PERF_CYCLES``. The effect
cycle of a ``CTRL`` write is measured with an abort while idle, so it
assumes that ``ABORT_DONE`` is set in the cycle in which that abort takes
effect.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Row of the table
     - Test
   * - A push in the cycle of a take
     - ``test_meet.test_push_meets_take``
   * - A push while ``HALTED`` is set
     - ``test_meet.test_push_while_halted``
   * - A push while ``ABORTING`` is set, up to the cycle the abort completes
     - ``test_meet.test_push_meets_abort_done``
   * - A write that clears ``ENABLE`` in the cycle of a take
     - ``test_meet.test_enable_clear_meets_take``
   * - ``ABORT`` in the cycle a frame completes
     - ``test_meet.test_abort_meets_completion``
   * - ``ABORT`` in the cycle of a burst error, or during its teardown
     - ``test_meet.test_abort_meets_error``
   * - ``ABORT`` and ``RESUME`` in one write, and ``ABORT`` while
       ``ABORTING``
     - ``test_meet.test_abort_with_resume_and_abort_while_aborting``
   * - ``RESUME`` in the cycle ``HALTED`` is set
     - ``test_meet.test_resume_meets_halt``
   * - An error response on the last write response of a frame
     - ``test_meet.test_error_on_last_write_response``
   * - A write of 1 to an ``INT_STATUS`` bit in the cycle it is set again
     - ``test_meet.test_clear_meets_set``
   * - An R and a B error response in one cycle
     - ``test_meet.test_read_and_write_errors_in_one_cycle``
   * - A read of the done record in the cycle it is written, a live
       ``PERF_CYCLES``, and a push right after a frame register write
     - ``test_meet.test_reads_meet_writes``
   * - ``ERR_MB`` when a read error, or a write error, arrives while mode
       decision waits for the source of MB row 2 of a 48x64 frame, with MB
       row 1 written to REC (it must be 6)
     - ``test_meet.test_err_mb_on_read_error``,
       ``test_meet.test_err_mb_on_write_error``

Two rows have no test. A read error response in the cycle of a frame's last
write response cannot be made, as the specification says. An error response
in the cycle of an overflow needs the overflow's cycle, which no port shows.

Coverage
--------

``make coverage BLOCK=enc`` (or ``python3 dv/coverage.py --block enc``)
runs every cocotb entry of the block's per-landing suite on Verilator with
line, branch and user coverage, merges the data and checks three things:

* Line and branch coverage of the RTL of both shipped builds is at least
  90 %, with the exclusions of ``dv/tests/enc/coverage_exclusions.txt``.
* Every cover point in the tables below is hit by at least one test.
* The names match one to one. A point in a table with no cover property in
  the data, or a cover property with no row here, fails the run.

The cover points are cover properties in
``dv/tests/enc/checkers/sqb_enc_<unit>_cov.sv``, each bound by its own
``sqb_enc_<unit>_cov_bind.sv``, so the unit testbenches of the entropy coder
and the stream writer count towards the plan as well as the top level. The
run prints the figures per file and per unit, and every point with its hit
count, and writes both to ``build/coverage/enc``. You can repeat the check
on the data of the last run with ``--report-only``.

A unit test is named with its folder under ``dv/tests/enc`` (for example
``unit/stream/test_stream.test_emulation_prevention``).

The exclusions cover two wrapper files whose procedural code no encoder
build elaborates (``sqb_ram_1p``, whose instances all map onto macros, and
``sqb_skid``, which no unit instantiates), and no line or branch. The
block's sign-off page gives the measured figures.

Frames
~~~~~~

A frame point is hit in the cycle in which frame control starts the frame.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - An IDR frame
     - ``test_frames.test_idr_32x32``
     - ``c_frame_idr``
   * - An I frame that is not IDR
     - ``test_frames.test_idr_p_i_p``
     - ``c_frame_i``
   * - A P frame
     - ``test_frames.test_idr_p_i_p``
     - ``c_frame_p``
   * - The smallest frame, 16x16
     - ``test_frames.test_smallest_frame``
     - ``c_frame_smallest``
   * - A height that is not a multiple of 16
     - ``test_frames.test_odd_sizes``
     - ``c_frame_partial_row``
   * - More than one slice in a frame
     - ``test_frames.test_slices``
     - ``c_frame_slices``
   * - Side records read
     - ``test_frames.test_forced_intra``
     - ``c_frame_side``
   * - A frame started less than 64 cycles after the one before completes
     - ``test_frames.test_back_to_back``
     - ``c_frame_back_to_back``
   * - The last MB column handed over with neighbour D available
     - ``test_frames.test_last_column_intra_d``
     - ``c_last_column_avail_d``
   * - Mode decision waits for a fetcher
     - ``test_frames.test_idr_32x32``
     - ``c_wait_fetch``

Macroblocks
~~~~~~~~~~~

The MB points of the entropy coder are hit in the cycle in which it reads
the MB header row, and the counted kinds when mode decision reports the MB
to the host port.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - An I4x4 MB coded
     - ``test_frames.test_intra_modes``
     - ``c_mb_i4x4``
   * - An I16x16 MB coded
     - ``test_frames.test_intra_modes``
     - ``c_mb_i16``
   * - An I_PCM MB coded
     - ``test_frames.test_noise_qp0``
     - ``c_mb_pcm``
   * - A P_L0_16x16 MB coded
     - ``test_frames.test_idr_p_i_p``
     - ``c_mb_inter``
   * - A skipped MB coded
     - ``test_frames.test_skip_runs_at_slice_and_frame_end``
     - ``c_mb_skip``
   * - An intra MB in a P frame
     - ``test_frames.test_forced_intra``
     - ``c_mb_intra_in_p``
   * - A P_L0_16x16 MB with no coded block
     - ``test_frames.test_vector_phases_and_reach``
     - ``c_mb_inter_no_residual``
   * - I16x16 vertical, horizontal, DC and plane prediction
     - ``test_frames.test_intra_modes``
     - ``c_i16_vertical``, ``c_i16_horizontal``, ``c_i16_dc``,
       ``c_i16_plane``
   * - Chroma DC, horizontal, vertical and plane prediction
     - ``test_frames.test_intra_modes``
     - ``c_chroma_dc``, ``c_chroma_horizontal``, ``c_chroma_vertical``,
       ``c_chroma_plane``
   * - A skip run that ends a slice before the last MB of the frame
     - ``test_frames.test_skip_runs_at_slice_and_frame_end``
     - ``c_skip_run_slice_end``
   * - A skip run that ends the frame
     - ``test_frames.test_skip_runs_at_slice_and_frame_end``
     - ``c_skip_run_frame_end``
   * - An MB QP that differs from the one before
     - ``test_frames.test_qp_offsets_at_extremes``
     - ``c_qp_change``
   * - Each MB kind counted for the done record
     - ``test_frames.test_random_sequences``
     - ``c_count_i4x4``, ``c_count_i16``, ``c_count_pcm``,
       ``c_count_inter``, ``c_count_skip``
   * - An external vector dropped
     - ``test_frames.test_vector_phases_and_reach``
     - ``c_vector_dropped``

Stream
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - An emulation prevention byte inserted
     - ``unit/stream/test_stream.test_emulation_prevention``
     - ``c_emulation_escape``
   * - ``OUT_SIZE`` reached while the stream buffer is full, so that the
       last beat waits for room
     - ``unit/stream/test_stream_cover.test_overflow_buffer_full``
     - ``c_overflow_buffer_full``
   * - A stop while the stream buffer is full
     - ``unit/stream/test_stream.test_full_buffer_and_stop``
     - ``c_stop_buffer_full``

Register port and queue
~~~~~~~~~~~~~~~~~~~~~~~

A push point is hit in the cycle in which the write to ``PUSH`` is decided.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - A push taken
     - ``test_host.test_push_checks``
     - ``c_push_accepted``
   * - A push refused for each reason (``FULL``, ``WIDTH``, ``HEIGHT``,
       ``TYPE``, ``QP``, ``FRAME_NUM``, ``ALIGN``, ``STRIDE``, ``OVERLAP``
       and ``OUT_SIZE``)
     - ``test_host.test_push_checks``, ``test_host.test_full_queue``
     - ``c_push_full``, ``c_push_width``, ``c_push_height``,
       ``c_push_type``, ``c_push_qp``, ``c_push_frame_num``,
       ``c_push_align``, ``c_push_stride``, ``c_push_overlap``,
       ``c_push_out_size``
   * - Two frames held in the queue
     - ``test_host.test_full_queue``
     - ``c_queue_full``
   * - A push taken in the cycle in which frame control takes a frame
     - ``test_cover.test_push_in_take_cycle``
     - ``c_push_with_take``
   * - SLVERR on a write and on a read
     - ``test_host.test_read_only_refused``,
       ``test_host.test_unmapped_addresses``
     - ``c_write_slverr``, ``c_read_slverr``
   * - ``irq`` asserted
     - ``test_host.test_interrupts``
     - ``c_irq``

Errors, abort and resume
~~~~~~~~~~~~~~~~~~~~~~~~

An error point is hit in the cycle in which frame control captures the
first error of a frame.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - A burst error on SIDE, SRC, REF, REC and OUT
     - ``test_errors.test_<stream>_<resp>_<resume or abort>``
     - ``c_error_side``, ``c_error_src``, ``c_error_ref``,
       ``c_error_rec``, ``c_error_out``
   * - SLVERR and DECERR
     - ``test_errors.test_<stream>_<resp>_<resume or abort>``
     - ``c_error_slverr``, ``c_error_decerr``
   * - Stream overflow
     - ``test_errors.test_overflow_offsets``
     - ``c_error_overflow``
   * - Abort while idle
     - ``test_errors.test_abort_idle``
     - ``c_abort_idle``
   * - Abort while MBs are handed to mode decision
     - ``test_errors.test_abort_mid_frame``
     - ``c_abort_running``
   * - Abort after the last MB is handed over and before the frame
       completes
     - ``test_cover.test_abort_draining``
     - ``c_abort_draining``
   * - Abort during the teardown after an error
     - ``test_cover.test_abort_in_teardown``
     - ``c_abort_error_teardown``
   * - Abort while halted
     - ``test_errors.test_side_decerr_abort``
     - ``c_abort_halted``
   * - Resume while halted
     - ``test_errors.test_side_slverr_resume``
     - ``c_resume_halted``

Synthesized netlist
-------------------

``make gate BLOCK=enc`` runs ``test_frames.test_i_then_p_48x16`` on the
synthesized netlist of the whole block, which ``make synth BLOCK=enc``
writes to ``build/synth_enc``. The netlist is simulated with the zero-delay
ASAP7 cell models and the macro models, and every flop starts unknown,
because no initial value is loaded. The case checks the stream bytes, the
REC planes and the done record of both frames against the model, and
decodes both streams. From the first cycle after reset to the end of the
test, every handshake output and ``irq`` must be known, and each request and
response field must be known while its valid is asserted. The run stops
before it starts if an RTL file is newer than the netlist, so you must
synthesize again after an RTL change.

The netlist holds about 217,000 cells. The simulator needs several minutes
to elaborate it and then runs two to five clock cycles a second, so the
6,000 cycles of the two frames took 16 to 45 minutes in ``make gate
BLOCK=enc`` on a loaded machine. The same case runs on the RTL in
``make test``.
