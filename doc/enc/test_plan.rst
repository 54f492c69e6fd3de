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

A P frame is expected to predict from the model's reconstruction of the
frame before it. Where a test needs a reference that the block did not
write, it loads the reference planes itself.

Running the tests
-----------------

``make test`` runs the per-landing entries (``enc_top_frames``,
``enc_top_host``, ``enc_top_errors``, ``enc_top_perf`` and
``enc_top_narrow``), whose frames are at most 128x64 and mostly 64x48 or
smaller. ``make test-all`` adds the long tier, which sets ``ENC_LONG=1`` and
runs the 640x360 throughput frames, the 2,048-wide frame and the read
footprint at 640x360. Tests that fail and are listed in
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

The throughput tests code a 640x360 scene with texture and motion at QP 26,
with 120-cycle read latency and random stalls on 30 % of the R channel's
cycles, and count the cycles from the frame's first read request to its last
write response.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Test
   * - Cycles per MB of an I frame
     - 1,000
     - ``test_perf.test_throughput_i_frame`` (long tier)
   * - Cycles per MB of a P frame
     - 1,000
     - ``test_perf.test_throughput_p_frame`` (long tier)
   * - Last write response to the next queued frame's first read request
     - 64 cycles
     - ``test_perf.test_frame_gap``
   * - ``PERF_CYCLES`` against the span from the first read request to the
       last write response, ``PERF_DROPPED`` against the model, and counters
       held while idle
     - ``PERF_CYCLES`` from the span to the span plus 72 cycles (the
       completion bound and the frame gap); the others exact
     - ``test_perf.test_counters``

The long tier (``make test-all``, entry ``enc_top_perf_long``) measured 732.5
cycles per MB for the I frame (673,864 cycles, every MB I4x4) and 727.4 for
the P frame (669,222 cycles, 918 P_L0_16x16 and 2 I4x4 MBs). Both frames
matched the model, and the I frame also matched the decoder.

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
6,000 cycles of the two frames took 27 to 45 minutes in ``make gate
BLOCK=enc`` on a loaded machine. The same case runs on the RTL in
``make test``.
