HDR block design review
=======================

The HDR block's plan was reviewed against the requirements before design work
started, by a reviewer who had no part in it. The reviewer worked concrete
cases through the plan in ordinary operation, at limits, errors and mode
changes, and against the budgets. Each finding below is a case that failed
under the plan. The plan was then fixed, and the fixes are part of the
interface specification and the design.

Severity is serious where the case gives wrong results, loses data or hangs
the block, and minor where it leaves a rule ambiguous or costs a check. The
last column names the tests that cover the case, by their path under
``dv/tests/hdr`` and their test function, and the assertions by their checker
module under ``dv/tests/hdr/checkers``. Where nothing covers a case, the
column says so.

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
   * - HDR-1
     - Black level 64, saturation level 4,000, E1 ratio 8.0 and a highlight
       at 6,000 E0 units. E0 clips at 4,031 and the saturation rule gave a
       weight of 0, but the scaled E1 sample differs from it by 1,969, so
       the ghost rule gave a weight of 1 and every highlight came out 33 %
       low.
     - serious
     - The merge rules apply in order. A saturated longer sample forces a
       weight of 0 and skips the ghost test, which applies only to an
       unsaturated longer sample.
     - ``unit/merge/test_merge.py``: ``test_highlight_saturated`` (the case
       itself and 127 clipped highlights from 3,936 to 32,000 E0 units, with
       a ghost curve below 16) and ``test_ghost_edges``.
       ``sqb_hdr_merge_stage_chk``: weight within one, merged value below
       2^20.
   * - HDR-2
     - Width 640 with one output credit per admitted pixel. The 64-beat OUT
       buffer is spent at row 0, column 512, while the first output needs
       row 2, so admission deadlocks. Counting only the pipeline depth
       instead leaves the two frame-end flush rows (1,280 pixels) ungated,
       and a W stall overflows the buffer.
     - serious
     - Credits count outputs. A slot takes a credit only where it starts an
       output beat, and flush slots are gated like pixel slots.
     - TESTS_HDR2
   * - HDR-3
     - Line buffers of 36-bit entries need a read and a write per pixel. Two
       pixels a word is 72 x 1,024, a shape that no one-port macro has, and
       the mappings that fit cost 8 to 20 macros and up to 639 kbit against
       the 295 kbit budgeted.
     - serious
     - The line buffers store ``{cur, ref}`` (24 bits), eight pixels a word,
       and the difference is computed for the taps entering the window: four
       256x256 macros, 262 kbit.
     - ``unit/window/test_window.py``: ``test_widest_frame``,
       ``test_widths``, ``test_random_sizes`` and ``test_idle_slots`` on the
       default and 256-pixel builds. ``sqb_hdr_window_chk``: one access per
       line buffer and cycle, fixed latency, W*H outputs per frame.
   * - HDR-4
     - Sigma knots 20 and 21 at fraction 128/256 and K = 2. The model
       compared against 40 and a float version against 41, so a tap at 41
       flipped with no entry on the exact-threshold list and moved the
       output by about 7 codes. Merge and tone rounding flip comparisons
       within a code of any threshold likewise.
     - serious
     - The sigma filter compares against the unrounded threshold, so both
       implementations agree exactly. The model lists every pixel where a
       ghost or motion curve decision falls within its worst-case rounding
       band, and the float check holds outside that list, which must stay
       under 10 % of a frame.
     - TESTS_HDR4
   * - HDR-5
     - Reset with six read bursts outstanding and an OUT burst 5 of 16 beats
       in. After reset the next frame's first read takes the 96 stale beats
       as pixels, its W beats finish the old burst at the old address, and
       its last burst never gets a response.
     - serious
     - The specification states that ``rst_n`` also resets the attached AXI
       interconnect and slaves. The tests apply the same reset to the AXI
       memory and the AXI4-Lite master.
     - TESTS_HDR5
   * - HDR-6
     - The tone curve's segment rule gave 73 segments, so seven of 81 knots
       could never be addressed and the index formula was ambiguous.
     - minor
     - 74 knots and an explicit segment formula.
     - ``unit/merge/test_merge.py``: ``test_tone_edges`` (x from 0 to 7, the
       first input of every segment and its neighbours, and 2^20 - 1, on
       three curves) and ``test_random_frames`` through the merge.
   * - HDR-7
     - Frame n runs and n+1 is queued. Frame n+1 starts between two of
       firmware's black-level writes and takes a mix of old and new levels.
     - minor
     - The global settings are copied into the queue entry at the push.
     - TESTS_HDR7

Budgets recomputed and found to hold: DRAM bandwidth, bursts in flight and
stream buffer sizes, the 4 KiB and row-end splits, the 20-bit merge range,
frame-to-frame ordering, curve bank writes at frame start, the mirrors at the
smallest sizes, and the output with the reference off.
