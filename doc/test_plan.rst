Snoqualmie-BNN test plan
========================

The block is verified at the top level, through its ports, against the
transaction-level model (``dv/model/sqbmodel``) and the interface
specification. Every top-level test posts jobs as firmware would, then
compares events, candidate records and the maps read through the debug
window with what the model returns for the same network and input. Bound
checker modules (``dv/checkers/sqb_<unit>_chk.sv``) assert the invariants in
every test, and the hardest units also have tests of their own. The RAM FIFO
(``sqb_ram_fifo``) has one too, ``test_ram_fifo``, run at the shapes of the
luma beat buffer and the packer queue with and without its bypass, and its
checker (``dv/checkers/sqb_ram_fifo_chk.sv``) is bound to every instance in
the unit and top-level tests.

This page lists what the tests must exercise. Each row names a feature, a
corner case or an invariant, the test that exercises it and its cover point.
The cover points are cover properties in ``dv/checkers/sqb_<unit>_cov.sv``,
bound into the design by ``dv/checkers/sqb_cover_bind.sv``, and a point's
name here is the label of its cover property.

Measuring the plan
------------------

``make coverage`` runs every entry of the per-landing suite on Verilator with
line, branch and user coverage, merges the data and checks three things:

* Line and branch coverage of the RTL is at least 90 %, with the exclusions
  of ``dv/coverage_exclusions.txt``.
* Every cover point in the tables below is hit by at least one test.
* The names match one to one. A point in a table with no cover property in
  the data, or a cover property in a ``*_cov.sv`` file with no row here,
  fails the run, and so does a point listed under `Points that cannot be
  hit`_ that a test hits after all.

The run prints every point with its hit count and writes the list to
``build/coverage/cover_points.txt``. You can repeat the check on the data of
the last run with ``python3 dv/coverage.py --report-only``.

Tests are named as module and case, for example
``test_corners.negative_gamma_tie``. A parametrized case is named without its
parameters. The cover modules see the ports of the units and the internal
signals that the checkers already use. Where a point depends on state that
no port shows, such as the event queue's producer index or the enabled
interrupts, the cover module follows that state from the transfers it sees,
as firmware would.

Layer shapes
------------

Every supported combination of opcode, kernel, stride and pooling is started
at least once. The point is hit in the cycle after the layer starts, from the
layer context that the sequencer broadcasts.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Shape
     - Test
     - Cover point
   * - CONV_PLANE8 k3 s1, no pooling
     - ``test_compute.conv_plane_shapes``
     - ``c_shape_plane_k3_s1_pool0``
   * - CONV_PLANE8 k3 s1, pooled
     - ``test_compute.chain_plane_bin_score``
     - ``c_shape_plane_k3_s1_pool2``
   * - CONV_PLANE8 k3 s2, no pooling
     - ``test_corners.stride2_odd_width``
     - ``c_shape_plane_k3_s2_pool0``
   * - CONV_PLANE8 k3 s2, pooled
     - ``test_compute.conv_plane_shapes``
     - ``c_shape_plane_k3_s2_pool2``
   * - CONV_PLANE8 k5 s1, no pooling
     - ``test_compute.conv_plane_shapes``
     - ``c_shape_plane_k5_s1_pool0``
   * - CONV_PLANE8 k5 s1, pooled
     - ``test_compute.conv_plane_shapes``
     - ``c_shape_plane_k5_s1_pool2``
   * - CONV_PLANE8 k5 s2, no pooling
     - ``test_compute.two_networks_in_one_table``
     - ``c_shape_plane_k5_s2_pool0``
   * - CONV_PLANE8 k5 s2, pooled
     - ``test_compute.reference_detector_reduced``
     - ``c_shape_plane_k5_s2_pool2``
   * - CONV_BIN k1 s1, no pooling
     - ``test_compute.conv_bin_shapes``
     - ``c_shape_bin_k1_s1_pool0``
   * - CONV_BIN k1 s1, pooled
     - ``test_compute.random_networks``
     - ``c_shape_bin_k1_s1_pool2``
   * - CONV_BIN k1 s2, no pooling
     - ``test_corners.stride2_odd_width``
     - ``c_shape_bin_k1_s2_pool0``
   * - CONV_BIN k1 s2, pooled
     - ``test_compute.conv_bin_shapes``
     - ``c_shape_bin_k1_s2_pool2``
   * - CONV_BIN k3 s1, no pooling
     - ``test_compute.conv_bin_shapes``
     - ``c_shape_bin_k3_s1_pool0``
   * - CONV_BIN k3 s1, pooled
     - ``test_compute.conv_bin_shapes``
     - ``c_shape_bin_k3_s1_pool2``
   * - CONV_BIN k3 s2, no pooling
     - ``test_compute.conv_bin_shapes``
     - ``c_shape_bin_k3_s2_pool0``
   * - CONV_BIN k3 s2, pooled
     - ``test_plan.pooled_binary_shapes``
     - ``c_shape_bin_k3_s2_pool2``
   * - CONV_BIN k5 s1, no pooling
     - ``test_compute.conv_bin_shapes``
     - ``c_shape_bin_k5_s1_pool0``
   * - CONV_BIN k5 s1, pooled
     - ``test_plan.pooled_binary_shapes``
     - ``c_shape_bin_k5_s1_pool2``
   * - CONV_BIN k5 s2, no pooling
     - ``test_corners.stride2_odd_width``
     - ``c_shape_bin_k5_s2_pool0``
   * - CONV_BIN k5 s2, pooled
     - ``test_compute.conv_bin_shapes``
     - ``c_shape_bin_k5_s2_pool2``
   * - SCORE k1
     - ``test_compute.candidate_cap_per_frame``
     - ``c_shape_score_k1``
   * - SCORE k3
     - ``test_compute.score_with_candidates``
     - ``c_shape_score_k3``

Layer geometry and data flow
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - Pooling drops the last odd row or column of the convolution output
     - ``test_plan.pooled_binary_shapes``
     - ``c_pool_odd_drop``
   * - Stride 2 in plane mode on an odd width
     - ``test_corners.stride2_odd_width``
     - ``c_s2_odd_width_plane``
   * - A binary layer on a map as wide as the width limit (640 pixels)
     - ``test_extent.wide_maps``
     - ``c_bin_width_max``
   * - A binary layer on a map as tall as the height limit (1,023 pixels)
     - ``test_extent.tall_maps``
     - ``c_bin_height_max``

Memory port
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - Eight read bursts outstanding
     - ``test_compute.conv_bin_shapes``
     - ``c_reads_outstanding_8``
   * - A 16-beat read burst
     - ``test_compute.conv_bin_shapes``
     - ``c_read_burst_16``
   * - A luma row read split at a 4 KiB boundary
     - ``test_perf.plane_rate_reference_first_layer``
     - ``c_split_4k_luma``
   * - A weight group read split at a 4 KiB boundary
     - ``test_compute.conv_bin_shapes``
     - ``c_split_4k_weight``
   * - Issue waits because the group's weights are not loaded
       (``PERF_STALL_WEIGHT``)
     - ``test_compute.conv_bin_shapes``
     - ``c_stall_weight``
   * - Issue waits on input words or luma rows (``PERF_STALL_INPUT``)
     - ``test_compute.conv_plane_shapes``
     - ``c_stall_input``
   * - Issue waits because post-processing has no room
       (``PERF_STALL_CREDIT``)
     - ``test_compute.conv_bin_shapes``
     - ``c_stall_credit``
   * - The next layer waits for its source bank until the previous layer's
       last write is committed (``PERF_STALL_BANK``)
     - ``test_compute.chain_plane_bin_score``
     - ``c_stall_bank``

Events and the event queue
--------------------------

The event points are hit when the sequencer hands an event to the event
writer.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - Job-done event
     - ``test_compute.one_layer_bin_end_to_end``
     - ``c_evt_done``
   * - Job-error event
     - ``test_host.bad_descriptors``
     - ``c_evt_job_error``
   * - Job-aborted event
     - ``test_corners.abort_running_job``
     - ``c_evt_aborted``
   * - Layer-rejected event
     - ``test_corners.layer_rejects``
     - ``c_evt_rejected``
   * - The last slot is written with wrap set
     - ``test_host.event_queue_wrap``
     - ``c_evq_wrap``
   * - The event that found its slot valid is written after a retry
     - ``test_host.event_queue_overflow_retry``
     - ``c_evq_retry_write``
   * - After a fault and ``CTRL.EVQ_RESTART``, the kept event goes to slot 0
     - ``test_host.event_write_error_restart``
     - ``c_evq_restart``
   * - Eight events wait in the block and no job starts
     - ``test_plan.event_fifo_full``
     - ``c_event_fifo_full``
   * - The next descriptor is read while a job runs
     - ``test_corners.abort_with_failed_prefetch``
     - ``c_desc_prefetch``

Candidates and frames
---------------------

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - The frame's candidate count reaches 1,024
     - ``test_compute.candidate_cap_per_frame``
     - ``c_cand_cap``
   * - A candidate past the cap is dropped and sets the truncation flag
     - ``test_compute.candidate_cap_per_frame``
     - ``c_cand_trunc``
   * - A job-done event carries count 1,024 and the truncation flag
     - ``test_compute.candidate_cap_per_frame``
     - ``c_evt_done_trunc``
   * - A job without frame_start appends to the open frame
     - ``test_compute.candidate_cap_per_frame``
     - ``c_frame_append``

Errors
------

Each AXI error response is taken on each memory client. The points for the
descriptor, slot and event clients are hit when the DMA completes the
transfer with the error. The points for the luma, weight and candidate
clients are hit when the DMA reports the job error to the sequencer, so an
error that a teardown discards does not count here.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Client and response
     - Test
     - Cover point
   * - Descriptor read, SLVERR
     - ``test_plan.job_client_errors``
     - ``c_desc_slverr``
   * - Descriptor read, DECERR
     - ``test_host.descriptor_decerr``
     - ``c_desc_decerr``
   * - Event slot read, SLVERR
     - ``test_host.slot_read_error_restart``
     - ``c_slot_slverr``
   * - Event slot read, DECERR
     - ``test_plan.event_path_decerr``
     - ``c_slot_decerr``
   * - Luma read, SLVERR
     - ``test_plan.job_client_errors``
     - ``c_luma_slverr``
   * - Luma read, DECERR
     - ``test_plan.job_client_errors``
     - ``c_luma_decerr``
   * - Weight read, SLVERR
     - ``test_corners.weight_slverr_then_abort``
     - ``c_weight_slverr``
   * - Weight read, DECERR
     - ``test_plan.job_client_errors``
     - ``c_weight_decerr``
   * - Event write, SLVERR
     - ``test_host.event_write_error_restart``
     - ``c_event_slverr``
   * - Event write, DECERR
     - ``test_plan.event_path_decerr``
     - ``c_event_decerr``
   * - Candidate write, SLVERR
     - ``test_corners.candidate_write_slverr``
     - ``c_cand_slverr``
   * - Candidate write, DECERR
     - ``test_plan.job_client_errors``
     - ``c_cand_decerr``

Every job-error source and descriptor fault reaches a job-error event.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Source or fault
     - Test
     - Cover point
   * - Source 0, descriptor read
     - ``test_host.descriptor_decerr``
     - ``c_error_desc_read``
   * - Source 1, luma read
     - ``test_plan.job_client_errors``
     - ``c_error_luma_read``
   * - Source 2, weight read
     - ``test_corners.weight_slverr_then_abort``
     - ``c_error_weight_read``
   * - Source 3, candidate write
     - ``test_corners.candidate_write_slverr``
     - ``c_error_cand_write``
   * - Source 4, descriptor check
     - ``test_host.bad_descriptors``
     - ``c_error_desc_check``
   * - Source 5, frame closed
     - ``test_corners.bad_frame_start_closes_frame``
     - ``c_error_frame_closed``
   * - Fault 1, WIDTH
     - ``test_host.bad_descriptors``
     - ``c_fault_width``
   * - Fault 2, HEIGHT
     - ``test_host.bad_descriptors``
     - ``c_fault_height``
   * - Fault 3, TABLE_START
     - ``test_host.bad_descriptors``
     - ``c_fault_table_start``
   * - Fault 4, CAND_ALIGN
     - ``test_host.bad_descriptors``
     - ``c_fault_cand_align``

Every reachable reject reason reaches a layer-rejected event. WBUF_ROWS is
listed under `Points that cannot be hit`_.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Reject reason
     - Test
     - Cover point
   * - 1, OPCODE
     - ``test_corners.layer_rejects``
     - ``c_reject_opcode``
   * - 2, KERNEL
     - ``test_corners.layer_rejects``
     - ``c_reject_kernel``
   * - 3, STRIDE
     - ``test_corners.layer_rejects``
     - ``c_reject_stride``
   * - 4, POOL
     - ``test_corners.layer_rejects``
     - ``c_reject_pool``
   * - 5, CIN
     - ``test_plan.layer_reject_reasons``
     - ``c_reject_cin``
   * - 6, COUT
     - ``test_plan.layer_reject_reasons``
     - ``c_reject_cout``
   * - 7, WINDOW
     - ``test_plan.layer_reject_reasons``
     - ``c_reject_window``
   * - 9, PLANE_NOT_FIRST
     - ``test_corners.layer_rejects``
     - ``c_reject_plane_not_first``
   * - 10, SCORE_NOT_LAST
     - ``test_corners.layer_rejects``
     - ``c_reject_score_not_last``
   * - 11, SRC_EQ_DST
     - ``test_corners.layer_rejects``
     - ``c_reject_src_eq_dst``
   * - 12, SRC_CHAIN
     - ``test_plan.layer_reject_reasons``
     - ``c_reject_src_chain``
   * - 13, CIN_CHAIN
     - ``test_corners.layer_rejects``
     - ``c_reject_cin_chain``
   * - 14, THR_RANGE
     - ``test_corners.layer_rejects``
     - ``c_reject_thr_range``
   * - 15, NO_LAST
     - ``test_plan.layer_reject_reasons``
     - ``c_reject_no_last``
   * - 16, EMPTY_MAP
     - ``test_corners.layer_rejects``
     - ``c_reject_empty_map``
   * - 17, BANK_FIT
     - ``test_corners.bank_fit_reads_next_kernel``
     - ``c_reject_bank_fit``

Register port errors complete with SLVERR. A write that breaks the rule of
its register is refused, and the test reads the register back to check that
it kept its value, then runs the next legal job against the model.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - A write to an unmapped address
     - ``test_host.unmapped_slverr``
     - ``c_axil_write_slverr``
   * - A read from an unmapped address
     - ``test_host.unmapped_slverr``
     - ``c_axil_read_slverr``
   * - ``CTRL.ENABLE`` set while ``JOB_SIZE`` or ``EVQ_SIZE`` is below 2
     - ``test_guards.enable_without_queue_sizes``
     - ``c_guard_ctrl``
   * - ``JOB_BASE`` written while enabled, busy, or with a job posted
     - ``test_guards.ring_moved_outside_rule``
     - ``c_guard_job_base``
   * - ``JOB_SIZE`` of 0, 1, above 256 or not above ``JOB_PROD``
     - ``test_guards.ring_size_out_of_range``
     - ``c_guard_job_size``
   * - ``JOB_PROD`` at or past ``JOB_SIZE``
     - ``test_guards.job_prod_past_size``
     - ``c_guard_job_prod``
   * - ``JOB_PROD`` that posts more jobs than the ring has free slots, on a
       ring filled to ``JOB_SIZE - 1`` jobs that then drains
     - ``test_guards.job_prod_overfill``
     - ``c_guard_job_prod_full``
   * - ``EVQ_BASE`` written while enabled, busy, or with an event waiting in
       the block
     - ``test_guards.event_queue_moved_outside_rule``
     - ``c_guard_evq_base``
   * - ``EVQ_SIZE`` of 0, 1, above 4,096 or not above ``EVQ_PROD``
     - ``test_guards.event_queue_size_out_of_range``
     - ``c_guard_evq_size``
   * - ``RETRY`` of 0
     - ``test_guards.retry_zero``
     - ``c_guard_retry``
   * - ``WT_BASE`` written while busy
     - ``test_guards.weights_and_threshold_while_busy``
     - ``c_guard_wt_base``
   * - ``CAND_THRESH`` written while busy
     - ``test_guards.weights_and_threshold_while_busy``
     - ``c_guard_cand_thresh``

``test_meet`` lands guarded writes in the cycles that the specification's
table of requests that meet names, and checks the stated outcome of each.
It replays one scenario from reset without random memory stalls, so every
replay runs the same cycles, finds the cycle of the event in a first replay,
and checks in every later one that the write was decoded at the intended
offset from it. It covers ``WT_BASE`` and ``CAND_THRESH`` in the cycle a job
is accepted and the next, ``WT_BASE`` in the cycle BUSY clears and the next,
``JOB_PROD`` in the cycle a job is accepted and around a descriptor fetch
decision, ``JOB_PROD`` on a full ring in the cycle of a handover and the two
after it, ``JOB_BASE`` and ``EVQ_BASE`` in the cycle their rule comes to be
met and the next, a ``DBG_DATA`` write in the cycle a job is accepted and the
next, and ``CTRL.ENABLE`` offered in the cycle a ``JOB_SIZE`` write is
decoded.

Abort and soft reset
--------------------

The job states are those of the abort table in the specification. An abort
point is hit where the state is known, which for a state that ends the job is
the handover of its event. A job that fails its descriptor check hands over
its event in the cycle after it is accepted, so an abort in the cycle of
acceptance counts as written during that job.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Abort written while
     - Test
     - Cover point
   * - Idle
     - ``test_host.abort_while_idle``
     - ``c_abort_idle``
   * - A job runs normally (the job ends aborted)
     - ``test_corners.abort_running_job``
     - ``c_abort_running``
   * - The job is in teardown after an AXI error (absorbed)
     - ``test_corners.abort_in_error_teardown``
     - ``c_abort_error_teardown``
   * - The job is in teardown after a rejection (absorbed)
     - ``test_plan.abort_in_reject_teardown``
     - ``c_abort_reject_teardown``
   * - The job ends on its descriptor or frame check (absorbed)
     - ``test_plan.abort_in_descriptor_error``
     - ``c_abort_desc_error``
   * - The job hands over its event in the same cycle
     - ``test_plan.abort_at_handover``
     - ``c_abort_at_handover``
   * - The job is in teardown after an earlier abort (absorbed)
     - ``test_plan.abort_during_abort_teardown``
     - ``c_abort_abort_teardown``
   * - Halted after an AXI error (clears the halt)
     - ``test_corners.weight_slverr_then_abort``
     - ``c_abort_halted``

A job's luma, weight or candidate transfer that receives an error response
during an abort teardown is discarded with the transfer.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - A read error response arrives during a teardown
     - ``test_corners.error_in_abort_teardown``
     - ``c_read_error_in_teardown``
   * - A write error response arrives during a teardown
     - ``test_corners.error_in_abort_teardown``
     - ``c_write_error_in_teardown``

A soft reset point is hit when the block starts the soft reset, in the
cycle in which the memory port stops taking new requests.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Soft reset written while
     - Test
     - Cover point
   * - Idle
     - ``test_plan.soft_reset_in_state``
     - ``c_soft_reset_idle``
   * - A job runs normally
     - ``test_corners.soft_reset_mid_job``
     - ``c_soft_reset_running``
   * - The job is in teardown after an AXI error
     - ``test_plan.soft_reset_in_state``
     - ``c_soft_reset_error_teardown``
   * - The job is in teardown after an abort
     - ``test_plan.soft_reset_in_state``
     - ``c_soft_reset_abort_teardown``
   * - Halted after an AXI error
     - ``test_plan.soft_reset_in_state``
     - ``c_soft_reset_halted``
   * - The event writer is stopped after a fault
     - ``test_plan.soft_reset_in_state``
     - ``c_soft_reset_evq_stopped``
   * - The event writer waits on a valid slot
     - ``test_plan.soft_reset_in_state``
     - ``c_soft_reset_evq_full``

A register write whose address and data are taken in different cycles can
meet the drain that comes before the soft reset pulse. ``test_drain`` drives
the register port pin by pin, so that it can offer each half of a write in a
cycle of its choosing. On an idle block it offers the first half of an
``INT_ENABLE`` write in the cycle after the soft reset's response and the
other half 1, 2, 4 or 16 cycles later, address first and data first. On a
running job it replays the soft reset from ``rst_n`` without memory stalls
and with a read latency of one cycle, finds the first cycle of the pulse in a
reference replay, and offers the first half from 4 cycles before that cycle
to 1 cycle after it, with the other half 1, 2 or 5 cycles later, in both
orders. Every write must complete within the driver's bound of 5,000 cycles,
the pulse must follow with no register handshake during it, and
``STATUS.SOFT_RESET`` must clear. ``INT_ENABLE`` must then hold its reset
value if the write completed before the pulse and the written value if it
was taken after it, and the next job is checked against the model.

A teardown can withdraw a destination write that the scratchpad holds off.
``test_flush`` runs a 64-channel CONV_PLANE8 k3 s1 layer followed by a
CONV_BIN k3 s1 layer from 64 to 128 channels on a 40x30 frame, with a fixed
memory latency of one cycle and no stalls. It takes layer 0's last channel
group from the first luma read and ``PERF_LAYER[0]`` of a reference job,
then ends the job in that group with an abort and with a soft reset at every
cycle from 64 to 87 cycles into the group (24 points each), during the fetch
of layer 1's first weight group, and with SLVERR on each of the six
bursts of that weight group, which is read as the last group starts.

With a latency of one cycle these six error responses all arrive within a
few cycles of the group's start, well before the window in which the
destination write can stall. ``delayed_weight_error_in_last_group``
therefore answers SLVERR on the first burst of that weight group and holds
its response back in the memory model, so that its first beat arrives at
every cycle from 64 to 87 cycles into the group (24 points). The memory port
uses one read ID, so the other five bursts of the group wait behind the held
one. The test fails if any other read is issued between the held burst and
the last point, because a luma read held there would stall layer 0 and move
the writes that the sweep aims at. It also fails if the first beat arrives
in a cycle other than the intended one.

Every job must end with its job-aborted or job-error event, or with no event
after a soft reset, and the next job must match the model. After a weight
read error the block must halt, and the next job runs after the halt is
cleared. The run fails on any concurrent assertion of the bound checkers.
The held error sweep runs as its own suite entry (``top_flush_delayed``), so
that each entry runs in under four minutes.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - The drain takes the data that completes a write whose address it
       has taken
     - ``test_drain.split_write_after_soft_reset``,
       ``test_drain.split_write_across_drain_end``
     - ``c_soft_reset_drain_address_first``
   * - The drain takes the address that completes a write whose data it
       has taken
     - ``test_drain.split_write_after_soft_reset``,
       ``test_drain.split_write_across_drain_end``
     - ``c_soft_reset_drain_data_first``
   * - A teardown withdraws a destination write that the scratchpad holds
       off
     - ``test_flush.teardown_in_last_group``,
       ``test_flush.delayed_weight_error_in_last_group``
     - ``c_flush_dst_stalled``

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Test
     - Cover point
   * - ``rst_n`` falls with bursts outstanding on the memory port
     - ``test_host.reset_mid_traffic``
     - ``c_reset_mid_traffic``
   * - A register access is offered in the first cycle after ``rst_n`` rises
     - ``test_plan.access_in_first_cycle_after_reset``
     - ``c_axil_after_reset``
   * - A register access is waiting in the first cycle after the soft reset
       pulse
     - ``test_corners.soft_reset_mid_job``
     - ``c_axil_after_soft_reset``

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Corner case
     - Test
     - Cover point
   * - A negative-gamma channel (flip set) whose sum equals its threshold
     - ``test_corners.negative_gamma_tie``
     - ``c_tie_flip``
   * - A sum equal to its threshold with flip clear
     - ``test_corners.negative_gamma_tie``
     - ``c_tie_no_flip``
   * - Stride 2 on an odd width, with the taps past the right border masked
     - ``test_corners.stride2_odd_width``
     - ``c_s2_odd_width_masked``
   * - A 3x3 kernel on 32 input channels, whose last chunk holds one live
       word
     - ``test_corners.k3_on_32_channels``
     - ``c_k3_cin32_tail``
   * - A SLVERR on a weight read while the layer issues, then abort, then the
       next job starts
     - ``test_corners.weight_slverr_then_abort``
     - ``c_weight_slverr_abort_next``
   * - The coalescing timeout fires while the writer waits on a full queue
     - ``test_host.full_queue_while_coalescing_expires``
     - ``c_coal_timeout_full``

Invariants
----------

The invariants are asserted in every test. Their cover points show that the
tests reach the case each one guards.

.. list-table::
   :header-rows: 1
   :widths: 30 22 26 22

   * - Invariant
     - Assertion
     - Test
     - Cover point
   * - No binary accumulator leaves ±2,304 (a sum of 2,302 or more)
     - ``a_binary_bound``
     - ``test_plan.accumulator_at_bounds``
     - ``c_acc_near_max``
   * - The same at the negative bound (-2,302 or less)
     - ``a_binary_bound``
     - ``test_plan.accumulator_at_bounds``
     - ``c_acc_near_min``
   * - Every output pixel of a layer is written exactly once
     - ``a_written_once``, ``a_all_written``
     - ``test_compute.conv_bin_shapes``
     - ``c_dst_merge``
   * - No layer reads a bank that its predecessor is still writing
     - ``a_bank_rule``, ``a_no_bank_stall``
     - ``test_compute.chain_plane_bin_score``
     - ``c_layer_chain``
   * - The event queue never overwrites a valid entry
     - ``a_event_write_clear``
     - ``test_host.event_queue_overflow_retry``
     - ``c_evq_overflow``

The bank rule and the event slot rule are also proved by ``make formal``.

Points that cannot be hit
-------------------------

This point has a cover property and stays in the data, but no legal
stimulus reaches it. ``make coverage`` fails if it is hit, so that this
list is corrected.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Reason
   * - ``c_reject_wbuf_rows``
     - The WINDOW check comes first, and a window of at most 2,304 bits is at
       most nine chunks at 256 bits and eighteen at 128 bits, which a weight
       buffer half of 16 or 32 rows always holds.
