Encoder block interface specification
=====================================

The encoder block codes the doorbell camera's frames as an H.264 stream. It
reads each frame from DRAM in NV12, chooses a coding mode for every
macroblock (MB), transforms and quantizes the residual, reconstructs the MB
exactly as a decoder will, and codes it with CAVLC. The stream of every
frame and its reconstruction, which the next frame uses as its reference,
are written back to DRAM. Motion search is not part of the block. An
optional side-information record per MB gives one motion vector candidate, a
QP offset and an intra-refresh flag.

You describe a frame in the frame registers and push it into a two-entry
queue. The block takes frames from the queue in order and writes each
frame's slices back to back into the output buffer. A frame-done interrupt
tells you that the stream and the reconstruction of a frame are complete in
memory, and the done record gives the stream's length and the frame's mode
counts.

This page describes everything that can be seen at the ports and registers,
including the exact stream that the block writes for given inputs. It is the
reference for the transaction-level model and the tests. Where it and the
RTL disagree, this page decides which one is fixed. The coding rules follow
ITU-T Recommendation H.264, Advanced video coding for generic audiovisual
services (called the standard below), and are stated here in full for the
subset that the block codes.

Build parameters
----------------

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Parameter
     - Default
     - Meaning
   * - ``MAX_WIDTH``
     - 2,048
     - Widest frame in luma samples, set by the line store. A build with 256
       is tested. ``CONFIG.MAX_WIDTH`` reports it. The define
       ``SQB_ENC_MAX_WIDTH`` selects it.

Frame limits are a width that is a multiple of 16 from 16 to ``MAX_WIDTH``
and an even height from 16 to 2,048.

Normal operation
----------------

A typical session looks like this:

1. After reset, read ``ID`` and ``CONFIG``. Write the SPS and PPS of the
   stream in software, with the field values given in `Parameter sets`_.
   Set ``INT_ENABLE`` and ``CTRL.ENABLE``.
2. For each frame, write the frame registers that changed and write 1 to
   ``PUSH``. Read ``PUSH_STATUS`` or wait for the push-refused interrupt to
   learn whether the push was accepted. The queue holds two frames besides
   the running one, so you can push frame n+1 while frame n runs.
3. On the frame-done interrupt, read ``INT_STATUS`` and write the value back
   to clear the bits that you read. Read the done record before the next
   frame completes. The frame's slices are at ``OUT_BASE`` and its length
   is in ``DONE_BYTES``. Its reconstruction is in the REC planes.
4. For the next P frame, point the REF registers at the REC planes of the
   frame before it, and the REC registers at another buffer.

The frame registers are copied into the queue entry at the push, so you can
write them for the next frame at any time. A decoder needs the SPS and PPS
ahead of the first slice, so send them in front of the block's stream.

Ports
-----

The block has one clock and one synchronous, active-low reset. Signal names
follow the AXI specification. The ports are the same as those of the HDR
block.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Port
     - Direction
     - Description
   * - ``clk``
     - in
     - Clock, 450 MHz in the reference flow.
   * - ``rst_n``
     - in
     - Synchronous reset, active low.
   * - ``s_axil_awaddr``, ``awprot``, ``awvalid``, ``awready``, ``wdata``,
       ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``, ``bready``,
       ``araddr``, ``arprot``, ``arvalid``, ``arready``, ``rdata``,
       ``rresp``, ``rvalid``, ``rready``
     - slave
     - AXI4-Lite register port, 16-bit byte address, 32-bit data.
       ``awprot``, ``arprot`` and ``wstrb`` are ignored.
   * - ``m_axi_awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
       ``awlock``, ``awcache``, ``awprot``, ``awvalid``, ``awready``,
       ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``,
       ``bresp``, ``bvalid``, ``bready``, ``arid``, ``araddr``, ``arlen``,
       ``arsize``, ``arburst``, ``arlock``, ``arcache``, ``arprot``,
       ``arvalid``, ``arready``, ``rid``, ``rdata``, ``rresp``, ``rlast``,
       ``rvalid``, ``rready``
     - master
     - AXI4 memory port, 32-bit address, 128-bit data, 4-bit ID.
   * - ``irq``
     - out
     - Level interrupt, ``|(INT_STATUS & INT_ENABLE)``.

The memory port issues INCR bursts of 1 to 16 beats of 16 bytes
(``AxSIZE`` 4) with ID 0, ``AxCACHE`` 0011, ``AxPROT`` 000 and ``AxLOCK`` 0.
A burst never crosses a 4 KiB boundary. Up to 16 read bursts are
outstanding. ``m_axi_rid`` and ``m_axi_bid`` are ignored, because every
transfer uses one ID and responses return in order. ``m_axi_rready`` is high
whenever a read burst is outstanding, because a read burst is issued only
when its destination has room for every beat. A write burst is issued only
when every beat of it is ready, so ``m_axi_wvalid`` never drops inside a
burst once its first beat is sent.

Reset
-----

``rst_n`` resets every register of this page to its reset value, empties the
frame queue, and returns every state machine to idle. The RAMs (reference
window, source and REC buffers, line store, coefficient buffer, neighbour
store and stream buffer) are not reset and hold undefined values until a
frame fills them. No output of a frame depends on a RAM location that the
frame has not written first.

While ``rst_n`` is low, no port accepts or starts a transfer. The register
port holds ``awready``, ``wready`` and ``arready`` low and ``bvalid`` and
``rvalid`` low. The memory port drives ``awvalid``, ``wvalid`` and
``arvalid`` low and holds ``bready`` and ``rready`` low.

An AXI master cannot abandon bursts in flight, so ``rst_n`` must also reset
the AXI interconnect and the slaves attached to the memory port, and the
master on the register port. A slave that keeps returning data or responses
of bursts issued before the reset would hand stale beats to the next frame.
The first access after reset may come in the first cycle in which ``rst_n``
is high.

Register port
-------------

The register port handles one write and one read at a time. A write and a
read that are in progress together may take effect in either order. Write
strobes are ignored, so every write writes the whole register. Use
word-aligned addresses, because the outcome of other addresses is not
specified. Accesses to addresses that the map does not list complete with
SLVERR, and read data is 0. Writes to read-only registers complete with
SLVERR and change nothing. Note that this differs from the HDR block, which
ignores them with OKAY. Bits that no field names read as 0 and ignore
writes. A read of ``PUSH`` returns 0 with OKAY.

Register map
------------

Every register resets to 0 except ``ID``, ``CONFIG`` and ``FRAME_MODES``.

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 56

   * - Offset
     - Register
     - Access
     - Fields and meaning
   * - 0x000
     - ``ID``
     - RO
     - 0x5145_4E43.
   * - 0x004
     - ``CONFIG``
     - RO
     - [12:0] ``MAX_WIDTH``.
   * - 0x008
     - ``CTRL``
     - RW
     - [0] ``ENABLE``: frames are taken from the queue while set. [1]
       ``ABORT``: write 1 to abort, reads 0. [2] ``RESUME``: write 1 to leave
       the halted state, reads 0. ``ABORT`` and ``RESUME`` share the
       register with ``ENABLE``, so write them with ``ENABLE`` set unless you
       mean to clear it.
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] ``BUSY``: a frame is running or being torn down. [1] ``HALTED``:
       stopped after a frame error. [2] ``ABORTING``: an abort is in
       progress. [5:4] ``QUEUE_LEVEL``: frames waiting in the queue (0 to 2).
   * - 0x010
     - ``INT_STATUS``
     - W1C
     - [0] ``FRAME_DONE``. [1] ``FRAME_ERROR``. [2] ``PUSH_REFUSED``. [3]
       ``ABORT_DONE``. Write 1 to clear a bit.
   * - 0x014
     - ``INT_ENABLE``
     - RW
     - [3:0], one enable for each bit of ``INT_STATUS``.
   * - 0x018
     - ``PUSH``
     - WO
     - Write 1 to bit 0 to push the frame registers into the queue. A write
       with bit 0 clear does nothing.
   * - 0x01C
     - ``PUSH_STATUS``
     - RO
     - [3:0] ``REASON`` of the last push (0 accepted, see `Push checks`_).
       [31:16] ``FRAME_ID`` of that push.
   * - 0x020
     - ``ERR_STATUS``
     - RO
     - [2:0] ``STREAM`` of the captured error (0 SIDE, 1 SRC, 2 REF, 3 REC,
       4 OUT). [5:4] ``RESP`` (2 SLVERR, 3 DECERR, 0 with ``OVERFLOW``). [6]
       ``OVERFLOW``: the stream overflowed the output buffer. [8]
       ``VALID``, set by the first frame error since reset. [31:16]
       ``FRAME_ID`` of the failed frame.
   * - 0x024
     - ``ERR_MB``
     - RO
     - [15:0] address of the MB that mode decision worked on when the error
       was captured.
   * - 0x028
     - ``DONE_STATUS``
     - RO
     - [15:0] ``FRAME_ID`` of the last completed frame. [31:16] ``COUNT`` of
       completed frames since reset, modulo 65,536.
   * - 0x02C
     - ``DONE_BYTES``
     - RO
     - Stream bytes of the last completed frame, all slices. After an
       overflow, the bytes written, which equal ``OUT_SIZE``.
   * - 0x030
     - ``DONE_SKIP``
     - RO
     - P_Skip MBs of the last completed frame.
   * - 0x034
     - ``DONE_INTER``
     - RO
     - P_L0_16x16 MBs of the last completed frame.
   * - 0x038
     - ``DONE_I16``
     - RO
     - I16x16 MBs of the last completed frame.
   * - 0x03C
     - ``DONE_I4``
     - RO
     - I4x4 MBs of the last completed frame.
   * - 0x040
     - ``DONE_PCM``
     - RO
     - I_PCM MBs of the last completed frame.
   * - 0x044
     - ``DONE_COST``
     - RO
     - Sum of the cost J of the winning candidate of every MB of the last
       completed frame, modulo 2^32.
   * - 0x050
     - ``PERF_CYCLES``
     - RO
     - Cycles of the running or last frame (see `Done record and performance counters`_).
   * - 0x054
     - ``PERF_WAIT_FETCH``
     - RO
     - Cycles in which mode decision waited at an MB boundary for fetched
       data.
   * - 0x058
     - ``PERF_WAIT_STREAM``
     - RO
     - Cycles in which the entropy coder waited for room in the stream
       buffer.
   * - 0x05C
     - ``PERF_DROPPED``
     - RO
     - External candidates not evaluated because their vector is outside the
       window's reach.
   * - 0x100
     - ``FRAME_TYPE``
     - RW
     - [1:0] 0 IDR, 1 I, 2 P. Value 3 is refused at the push.
   * - 0x104
     - ``FRAME_QP``
     - RW
     - [5:0] ``QP``, 0 to 51. [12:8] ``CHROMA_QP_OFFSET``, two's complement,
       -12 to 12.
   * - 0x108
     - ``FRAME_NUM``
     - RW
     - [15:0] ``frame_num`` of the slice headers. [20:16]
       ``LOG2_MAX_FRAME_NUM``, 4 to 16, the width of ``frame_num`` in the
       stream.
   * - 0x10C
     - ``FRAME_IDR``
     - RW
     - [15:0] ``idr_pic_id`` (used in IDR frames). [23:16] ``PPS_ID``, the
       ``pic_parameter_set_id`` of the slice headers.
   * - 0x110
     - ``FRAME_SLICE``
     - RW
     - [7:0] ``SLICE_ROWS``, MB rows per slice. 0 means one slice for the
       frame.
   * - 0x114
     - ``FRAME_MODES``
     - RW
     - [3:0] ``MODE_ENABLE``: bit 0 I4x4 in I and IDR frames, bit 1 I4x4 in
       P frames, bit 2 the I16x16 modes other than DC, bit 3 the external
       candidate. [31:16] ``INTRA_PENALTY``, unsigned, added to every intra
       cost in P frames. Reset 0x0000_000F.
   * - 0x118
     - ``FRAME_WIDTH``
     - RW
     - [12:0] width in luma samples.
   * - 0x11C
     - ``FRAME_HEIGHT``
     - RW
     - [12:0] height in luma rows.
   * - 0x120
     - ``FRAME_ID``
     - RW
     - [15:0] identifier copied into the status registers.
   * - 0x124, 0x128, 0x12C
     - ``SRC_LUMA``, ``SRC_CHROMA``, ``SRC_STRIDE``
     - RW
     - Byte address of row 0 of the source luma and chroma planes, and the
       byte distance between rows of either plane.
   * - 0x130, 0x134, 0x138
     - ``REF_LUMA``, ``REF_CHROMA``, ``REF_STRIDE``
     - RW
     - The same for the reference frame (P frames).
   * - 0x13C, 0x140, 0x144
     - ``REC_LUMA``, ``REC_CHROMA``, ``REC_STRIDE``
     - RW
     - The same for the reconstruction.
   * - 0x148
     - ``SIDE_BASE``
     - RW
     - Byte address of the side-information record of MB 0.
   * - 0x14C
     - ``SIDE_CTRL``
     - RW
     - [0] ``SIDE_ENABLE``: the frame reads side information.
   * - 0x150
     - ``OUT_BASE``
     - RW
     - Byte address of the first stream byte.
   * - 0x154
     - ``OUT_SIZE``
     - RW
     - Size of the output buffer in bytes.

Frames
------

Frame geometry
~~~~~~~~~~~~~~

A frame of width W and height H has ``MB_COLUMNS = W / 16`` MB columns and
``MB_ROWS = ceil(H / 16)`` MB rows, which is the coded size. The MB at column
``mx`` and row ``my`` has the address ``my * MB_COLUMNS + mx``, and MBs are
coded in that raster order. Source rows at or past H are not read. The coder
uses a copy of the last source row in their place, in luma and in chroma
(chroma rows at or past H / 2 repeat chroma row H / 2 - 1). The REF and REC
planes hold the coded size, ``16 * MB_ROWS`` luma rows and ``8 * MB_ROWS``
chroma rows, so a 640x360 frame codes 23 MB rows and its SPS crops 8 rows.

Push checks
~~~~~~~~~~~

A write of 1 to ``PUSH`` checks the frame registers at once. The push is
refused for the first reason in the table that applies. A refused push sets
``PUSH_STATUS.REASON`` and ``INT_STATUS.PUSH_REFUSED`` and changes neither
the queue nor the running frame. An accepted push sets ``REASON`` to 0 and
copies every frame register into the queue entry. Either way
``PUSH_STATUS.FRAME_ID`` takes ``FRAME_ID``, and ``PUSH_STATUS`` and
``INT_STATUS`` hold the outcome by the time the write response of the push
is returned.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Code
     - Reason
     - Check
   * - 1
     - ``FULL``
     - The queue already holds two frames.
   * - 2
     - ``WIDTH``
     - ``FRAME_WIDTH`` is not a multiple of 16, below 16 or above
       ``MAX_WIDTH``.
   * - 3
     - ``HEIGHT``
     - ``FRAME_HEIGHT`` is odd, below 16 or above 2,048.
   * - 4
     - ``TYPE``
     - ``FRAME_TYPE`` is 3.
   * - 5
     - ``QP``
     - ``QP`` is above 51, or ``CHROMA_QP_OFFSET`` is outside -12 to 12.
   * - 6
     - ``FRAME_NUM``
     - ``LOG2_MAX_FRAME_NUM`` is outside 4 to 16, ``frame_num`` is not below
       ``2^LOG2_MAX_FRAME_NUM``, or the frame is IDR and ``frame_num`` is
       not 0.
   * - 7
     - ``ALIGN``
     - A used base or stride is not a multiple of 64. The SRC, REC and OUT
       registers are always used, the REF registers in P frames, and
       ``SIDE_BASE`` with ``SIDE_ENABLE`` set.
   * - 8
     - ``STRIDE``
     - A used stride (``SRC_STRIDE``, ``REC_STRIDE``, and ``REF_STRIDE`` in
       P frames) is below ``FRAME_WIDTH``.
   * - 9
     - ``OVERLAP``
     - A P frame's REC luma or chroma plane overlaps its REF luma or chroma
       plane. A plane spans the bytes from its base up to, but not
       including, ``base + stride * rows``, with ``16 * MB_ROWS`` rows for
       luma and ``8 * MB_ROWS`` for chroma. The spans are compared as
       integers without wrapping at 2^32.
   * - 10
     - ``OUT_SIZE``
     - ``OUT_SIZE`` is below 64.

The registers of streams that a frame does not use are neither checked nor
used. No other check is made. In particular the block does not check that
the SRC, REC and OUT buffers are apart, or that REF holds the previous
frame's reconstruction.

Frame queue and ordering
~~~~~~~~~~~~~~~~~~~~~~~~

An accepted frame waits in the queue with its copy of the frame registers.
While ``CTRL.ENABLE`` is set and the block is neither halted nor aborting,
frame control takes the oldest frame when no frame is running. A frame runs
until every write of its reconstruction and its stream has its response. It
then completes: the done record is written and ``INT_STATUS.FRAME_DONE`` is
set together, at most 8 cycles after the last write response arrives, so the
frame is in memory when you see the interrupt. Only then can the next frame start. Its
first read request follows within 64 cycles when it is already queued. A P
frame can therefore use the previous frame's reconstruction as its
reference.

Clearing ``CTRL.ENABLE`` stops frames from being taken. A running frame
completes.

Slices
~~~~~~

A frame is cut into slices of ``SLICE_ROWS`` whole MB rows. The last slice
holds the rows that remain. A ``SLICE_ROWS`` of 0, or of at least
``MB_ROWS``, gives one slice. Each slice is one NAL unit. Every slice of a
frame has the same type and QP. An MB in another slice is unavailable for
prediction, for vector prediction and for ``nC``.

Formats in memory
-----------------

Frames
~~~~~~

SRC, REF and REC frames are NV12. The luma plane holds one byte per sample,
sample (x, y) at ``LUMA + y * STRIDE + x``. The chroma plane has half the
rows and holds Cb and Cr interleaved, so the Cb sample (x, y) is at
``CHROMA + y * STRIDE + 2 * x`` and the Cr sample at the next byte. Both
planes of a frame use the one stride.

Frame planes are read and written in whole 16-byte beats, each holding one
row of one MB in a plane. The block accesses only these bytes:

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Stream
     - Access
     - Bytes
   * - SRC
     - read
     - Columns 0 to W - 1 of luma rows 0 to H - 1 and chroma rows 0 to
       H / 2 - 1.
   * - REF
     - read
     - Columns 0 to W - 1 of luma rows 0 to ``16 * MB_ROWS - 1`` and chroma
       rows 0 to ``8 * MB_ROWS - 1``. P frames only.
   * - REC
     - write
     - Columns 0 to W - 1 of the same rows as REF, every byte exactly once.
   * - SIDE
     - read
     - The records of the frame's MBs, ``8 * MB_COLUMNS * MB_ROWS`` bytes
       from ``SIDE_BASE`` rounded up to a whole beat. Only with
       ``SIDE_ENABLE`` set, and in P, I and IDR frames alike.
   * - OUT
     - write
     - ``DONE_BYTES`` bytes from ``OUT_BASE``. The last beat is written
       with strobes on its live bytes only.

Side information
~~~~~~~~~~~~~~~~

With ``SIDE_ENABLE`` set, each MB has an 8-byte little-endian record at
``SIDE_BASE + 8 * address``:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bytes
     - Field
     - Meaning
   * - 0 to 1
     - ``mv_x``
     - Candidate vector, horizontal, signed 16 bits, quarter samples.
   * - 2 to 3
     - ``mv_y``
     - Candidate vector, vertical, signed 16 bits, quarter samples.
   * - 4
     - ``qp_offset``
     - Signed 8 bits, added to ``QP`` for this MB (see `Macroblock QP`_).
   * - 5
     - ``flags``
     - Bit 0: the candidate is valid. Bit 1: force intra. Other bits are
       ignored.
   * - 6 to 7
     - reserved
     - Ignored.

Without ``SIDE_ENABLE`` every MB behaves as if its record held zeros.
Force intra has no effect in I and IDR frames, and the candidate is used
only in P frames.

Stream format
-------------

NAL units
~~~~~~~~~

The stream of a frame is its slices in order, written back to back from
``OUT_BASE``. Each slice is:

1. The start code 00 00 00 01.
2. The NAL header byte, 0x65 in IDR frames (``nal_ref_idc`` 3,
   ``nal_unit_type`` 5) and 0x61 in I and P frames (``nal_ref_idc`` 3,
   ``nal_unit_type`` 1).
3. The slice header (see `Slice header`_).
4. The slice data (see `Slice data`_).
5. The RBSP slice trailing bits: a 1 bit and then 0 bits up to the next byte
   boundary.

Bits are packed from the most significant bit of each byte down. Emulation
prevention applies to the bytes after the NAL header byte: wherever two zero
bytes have been written and the next byte is 00, 01, 02 or 03, a byte 03 is
written first and the count of zero bytes starts again after it. The count
starts at zero at each NAL header byte. ``DONE_BYTES`` counts every byte of
every slice, start codes and inserted bytes included.

Slice header
~~~~~~~~~~~~

``ue``, ``se`` and ``u(n)`` are the standard's Exp-Golomb and fixed-length
codes (clause 9.1). The fields are, in order:

.. list-table::
   :header-rows: 1
   :widths: 38 12 50

   * - Field
     - Code
     - Value
   * - ``first_mb_in_slice``
     - ue
     - Address of the slice's first MB.
   * - ``slice_type``
     - ue
     - 7 in I and IDR frames, 5 in P frames.
   * - ``pic_parameter_set_id``
     - ue
     - ``PPS_ID``.
   * - ``frame_num``
     - u(``LOG2_MAX_FRAME_NUM``)
     - ``frame_num``.
   * - ``idr_pic_id``
     - ue
     - ``idr_pic_id``. IDR frames only.
   * - ``num_ref_idx_active_override_flag``
     - u(1)
     - 0. P frames only.
   * - ``ref_pic_list_modification_flag_l0``
     - u(1)
     - 0. P frames only.
   * - ``no_output_of_prior_pics_flag``
     - u(1)
     - 0. IDR frames only.
   * - ``long_term_reference_flag``
     - u(1)
     - 0. IDR frames only.
   * - ``adaptive_ref_pic_marking_mode_flag``
     - u(1)
     - 0. I and P frames only.
   * - ``slice_qp_delta``
     - se
     - ``QP - 26``.
   * - ``disable_deblocking_filter_idc``
     - ue
     - 1.

The deblocking filter is always off, because the reconstruction that the
block writes is the reference that the next frame reads at once, and it must
equal the picture that a decoder keeps.

Parameter sets
~~~~~~~~~~~~~~

Firmware writes the SPS and PPS. The block's slices are decoded correctly
only with these field values. Fields that the table does not list are absent
for these values.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - SPS field
     - Value
   * - ``profile_idc``
     - 66
   * - ``constraint_set0_flag``, ``constraint_set1_flag``
     - 1
   * - ``constraint_set2_flag`` to ``constraint_set5_flag``,
       ``reserved_zero_2bits``
     - 0
   * - ``level_idc``
     - Firmware's choice, for the frame size and rate
   * - ``seq_parameter_set_id``
     - 0
   * - ``log2_max_frame_num_minus4``
     - ``LOG2_MAX_FRAME_NUM - 4``
   * - ``pic_order_cnt_type``
     - 2
   * - ``max_num_ref_frames``
     - 1
   * - ``gaps_in_frame_num_value_allowed_flag``
     - 0
   * - ``pic_width_in_mbs_minus1``
     - ``MB_COLUMNS - 1``
   * - ``pic_height_in_map_units_minus1``
     - ``MB_ROWS - 1``
   * - ``frame_mbs_only_flag``
     - 1
   * - ``direct_8x8_inference_flag``
     - 1
   * - ``frame_cropping_flag``
     - 1 when H is not a multiple of 16, else 0
   * - ``frame_crop_left_offset``, ``frame_crop_right_offset``,
       ``frame_crop_top_offset``
     - 0
   * - ``frame_crop_bottom_offset``
     - ``(16 * MB_ROWS - H) / 2``
   * - ``vui_parameters_present_flag``
     - 0

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - PPS field
     - Value
   * - ``pic_parameter_set_id``
     - ``PPS_ID``
   * - ``seq_parameter_set_id``
     - 0
   * - ``entropy_coding_mode_flag``
     - 0
   * - ``bottom_field_pic_order_in_frame_present_flag``
     - 0
   * - ``num_slice_groups_minus1``
     - 0
   * - ``num_ref_idx_l0_default_active_minus1``,
       ``num_ref_idx_l1_default_active_minus1``
     - 0
   * - ``weighted_pred_flag``, ``weighted_bipred_idc``
     - 0
   * - ``pic_init_qp_minus26``, ``pic_init_qs_minus26``
     - 0
   * - ``chroma_qp_index_offset``
     - ``CHROMA_QP_OFFSET``
   * - ``deblocking_filter_control_present_flag``
     - 1
   * - ``constrained_intra_pred_flag``
     - 0
   * - ``redundant_pic_cnt_present_flag``
     - 0

A change of width, height or ``LOG2_MAX_FRAME_NUM`` needs a new SPS, and a
change of ``CHROMA_QP_OFFSET`` a new PPS (or one PPS per offset, named by
``PPS_ID``). The stream that the block writes meets the limits of the
Constrained Baseline profile for every QP and every content: no
``level_prefix`` above 15, and at most 3,200 bits of ``macroblock_layer()``
per MB.

Coding
------

This section gives every rule that decides the bytes of the stream and the
samples of the reconstruction. Clause and table numbers refer to the
standard.

The block codes a subset of the Constrained Baseline profile: 4:2:0 frames
of 8-bit samples, progressive, with CAVLC. Slices are I or P, and a P frame
has one reference, the previous frame's reconstruction. The MB types are
I4x4 (nine modes per 4x4 block), I16x16 (four modes), I_PCM (only as the
fallback of `Bit bound and I_PCM`_), P_L0_16x16 with one vector for the
whole MB, and P_Skip. Intra chroma has four modes. No other partition,
transform size, scaling matrix or entropy coder is used, and the in-loop
deblocking filter is off.

Notation
~~~~~~~~

All arithmetic is on integers. ``>>`` is an arithmetic shift, so it rounds
towards minus infinity on negative values. For a non-negative a, ``a / 6``
and ``a % 6`` are the integer quotient and remainder. ``Clip1(x)`` is x
limited to 0 to 255, ``clip(x, lo, hi)`` limits x to lo to hi, ``sign(x)``
is -1, 0 or 1, and ``median(a, b, c) = a + b + c - min(a, b, c) - max(a,
b, c)``.

A 4x4 block is a matrix ``X[y][x]`` with row y and column x. Within an MB,
luma samples have x and y from 0 to 15 and chroma samples of each component
from 0 to 7. The sixteen luma 4x4 blocks are numbered by
``luma4x4BlkIdx`` in the standard's order (clause 6.4.3), which visits the
8x8 quadrants in raster order and the 4x4 blocks inside each quadrant in
raster order. The table gives the index of the block whose top-left
sample is at (``4 * bx``, ``4 * by``):

.. table:: luma4x4BlkIdx by position

   ======  ======  ======  ======  ======
   by      bx = 0  bx = 1  bx = 2  bx = 3
   ======  ======  ======  ======  ======
   0       0       1       4       5
   1       2       3       6       7
   2       8       9       12      13
   3       10      11      14      15
   ======  ======  ======  ======  ======

The four chroma 4x4 blocks of a component are numbered 0 to 3 in raster
order, block k at (``4 * (k % 2)``, ``4 * (k / 2)``).

``ue(v)`` codes a value ``k >= 0`` in ``2 * floor(log2(k + 1)) + 1`` bits:
``floor(log2(k + 1))`` zero bits and then ``k + 1`` in binary. ``se(v)``
codes v as ``ue`` of ``2v - 1`` for v above 0 and ``-2v`` otherwise, so
``se_bits(v) = 2 * floor(log2(k + 1)) + 1`` with that k. ``u(n)`` is n bits,
most significant first.

Neighbours
~~~~~~~~~~

The neighbours of MB (mx, my) are A (mx - 1, my), B (mx, my - 1), C
(mx + 1, my - 1) and D (mx - 1, my - 1). A neighbour is available when it
lies inside the frame and in the same slice. Because slices are whole MB
rows, A is available when mx > 0, B when my is not the first row of the
slice, C when B is available and mx < ``MB_COLUMNS - 1``, and D when A and B
are available. Every sample, vector, mode and count that a rule takes from a
neighbour is the neighbour's final coded value: the reconstruction that the
block writes to REC, the vector of its coded type, and so on. Inter and
I_PCM neighbours are usable for intra prediction, because
``constrained_intra_pred_flag`` is 0.

Macroblock QP
~~~~~~~~~~~~~

Each MB has its own ``QP_MB = clip(QP + qp_offset, 0, 51)``, with the
side-information ``qp_offset`` (0 without side information). Mode decision,
lambda, quantization and dequantization use ``QP_MB``. The slice QP is
``QP``.

``QP_pred`` is the QP of the previous MB of the slice in coding order, and
the slice QP for its first MB. An MB carries ``mb_qp_delta`` when it is
I16x16 or its ``coded_block_pattern`` is not 0, and then
``mb_qp_delta = ((QP_MB - QP_pred + 26) mod 52) - 26``, which lies in -26
to 25, and the MB's QP is ``QP_MB``. Every other MB (P_Skip, I_PCM, and
I4x4 or P_L0_16x16 with ``coded_block_pattern`` 0) has the QP
``QP_pred``. Its levels are all 0 or absent, so its reconstruction does not
depend on its QP.

The chroma QP ``QPc`` is found from ``qPI = clip(QP_MB + CHROMA_QP_OFFSET,
0, 51)`` by Table 8-15. It equals qPI below 30, and above:

.. table:: Chroma QP (Table 8-15)

   ====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
   qPI   30  31  32  33  34  35  36  37  38  39  40  41  42  43  44  45  46  47  48  49  50  51
   QPc   29  30  31  32  32  33  34  34  35  35  36  36  37  37  37  38  38  38  39  39  39  39
   ====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

Costs
~~~~~

The cost J of a candidate is a distortion plus lambda times an estimate of
its bits. lambda is a constant table indexed by ``QP_MB``,
``lambda[q] = max(1, floor(0.5 + sqrt(0.85 * 2^((q - 12) / 3))))``, with
the division taken exactly:

.. table:: lambda by QP (row plus column)

   ====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
   QP    0   1   2   3   4   5   6   7   8   9
   ====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
   0     1   1   1   1   1   1   1   1   1   1
   10    1   1   1   1   1   1   1   2   2   2
   20    2   3   3   3   4   4   5   5   6   7
   30    7   8   9   10  12  13  15  17  19  21
   40    23  26  30  33  37  42  47  53  59  66
   50    74  83
   ====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

The distortion is a Hadamard SATD of the source minus the prediction. For a
4x4 difference block d,

``SATD4(d) = (sum of |(H d H)[y][x]| over the 16 positions + 1) >> 1``

with the unnormalized Hadamard matrix H, whose rows are (1, 1, 1, 1),
(1, 1, -1, -1), (1, -1, -1, 1) and (1, -1, 1, -1). H is symmetric. ``SATD16``
of a 16x16 block is the sum of the SATD4 of its sixteen 4x4 blocks. The
chroma SATD of an MB is the sum of the SATD4 of the four Cb and the four Cr
4x4 blocks.

Intra candidates
~~~~~~~~~~~~~~~~

**I16x16.** The four modes and the neighbours that each needs are vertical
(0, B), horizontal (1, A), DC (2, none) and plane (3, A, B and D). With
``MODE_ENABLE`` bit 2 clear only DC is evaluated, and otherwise every mode
whose neighbours are available. The predictions are given in `I16x16
prediction`_.

``J(I16x16) = min over the evaluated modes m of SATD16(source - pred_m) + 4 * lambda``

Ties go to the lower mode number, and the chosen mode is the MB's
``Intra16x16PredMode``.

**I4x4.** I4x4 is evaluated in I and IDR frames when ``MODE_ENABLE`` bit 0
is set and in P frames when bit 1 is set. The sixteen blocks are chosen one
after another in ``luma4x4BlkIdx`` order. For each block, every mode whose
samples are available (see `I4x4 prediction`_) is evaluated with

``J4 = SATD4(source - pred_m) + lambda * (m == predicted ? 1 : 4)``

where predicted is the block's predicted mode (see `I4x4 modes`_). The mode
of lowest J4 wins, ties to the lower mode number. The winning block is then
transformed, quantized with intra rounding, dequantized, inverse transformed
and reconstructed (see `Transform and quantization`_), and the later blocks
of the MB predict from this reconstruction and take this mode as their
neighbour's. ``J(I4x4)`` is the sum of the sixteen J4. The levels and the
reconstruction of the loop are kept and become the MB's if I4x4 wins.

In P frames ``INTRA_PENALTY`` is added to ``J(I16x16)`` and to ``J(I4x4)``.

**Chroma.** For every MB whose winner is I16x16 or I4x4, one chroma mode
is chosen among DC (0, none), horizontal (1, A), vertical (2, B) and
plane (3, A, B and D), evaluating every mode whose neighbours are
available. The mode of lowest chroma SATD wins, ties to the lower mode
number. The chroma SATD is not part of J.

Inter candidates
~~~~~~~~~~~~~~~~

Inter candidates are evaluated in P frames for every MB without force intra.
They are, in this order:

1. the P_Skip vector (see `Vector prediction`_),
2. the zero vector,
3. the external candidate, when ``SIDE_ENABLE`` is set, the record's
   candidate flag is set and ``MODE_ENABLE`` bit 3 is set.

A candidate equal to an earlier one is not evaluated again. A candidate
whose x lies outside -128 to 127 or y outside -96 to 95 is not evaluated
and adds 1 to ``PERF_DROPPED``. Only the external candidate can fall
outside, because every coded vector lies within that reach. For each
evaluated vector mv,

``J = SATD16(source - pred(mv)) + lambda * (se_bits(mv_x - mvp_x) + se_bits(mv_y - mvp_y) + 1)``

where pred(mv) is the luma prediction of `Interpolation`_ and mvp the
predicted vector.

Choice and final pass
~~~~~~~~~~~~~~~~~~~~~

The candidate of lowest J wins. Ties go to the earlier in the order P_Skip
vector, zero vector, external candidate, I16x16, I4x4. I and IDR frames, and
MBs with force intra, evaluate only the intra candidates, and I16x16 DC is
always among them. The J of the winner is added to ``DONE_COST``.

The winner is then coded:

* An inter winner with vector mv: its luma and chroma residuals are
  transformed and quantized with inter rounding. The MB is P_Skip when mv
  equals the P_Skip vector and every level of the MB (luma, chroma DC and
  chroma AC) is 0, and P_L0_16x16 otherwise. A P_Skip MB is reconstructed
  from its prediction alone.
* An I16x16 winner: its luma with the chosen mode and its chroma with the
  chosen chroma mode are transformed and quantized with intra rounding.
* An I4x4 winner: its luma levels and reconstruction are those of the loop.
  Its chroma is transformed and quantized with intra rounding.

Finally every MB other than P_Skip is tested against the bit bound (see `Bit
bound and I_PCM`_) and coded I_PCM when the bound exceeds 3,200 bits.

Vector prediction
~~~~~~~~~~~~~~~~~

The block codes one reference (``refIdx`` 0) and one 16x16 partition per
inter MB, so only the rules of clauses 8.4.1.1 and 8.4.1.3 for a 16x16
partition apply. Each neighbour N of A, B, C and D has a reference index
``refN`` and a vector ``mvN``:

* A neighbour that is not available has ``refN = -1`` and ``mvN = (0,
  0)``, and counts as not available.
* An intra neighbour (I4x4, I16x16, I_PCM) has ``refN = -1`` and ``mvN =
  (0, 0)``, and counts as available.
* A P_L0_16x16 or P_Skip neighbour has ``refN = 0`` and its own vector.

When C is not available, D takes its place, so C's values become D's and C
counts as available when D is.

**Predicted vector.** If B and C (after the replacement) are both not
available and A is available, B and C take A's values. Then, if exactly one
of ``refA``, ``refB`` and ``refC`` is 0, ``mvp`` is that neighbour's vector.
Otherwise ``mvp`` is the component-wise median of ``mvA``, ``mvB`` and
``mvC``.

**P_Skip vector.** The P_Skip vector is (0, 0) when A or B is not
available, or when ``refA = 0`` and ``mvA = (0, 0)``, or when ``refB = 0``
and ``mvB = (0, 0)``. Otherwise it is ``mvp``.

A P_L0_16x16 MB codes ``mvd = mv - mvp``. A P_Skip MB has ``refIdx`` 0 and
the P_Skip vector. Neighbour D of MB (mx, my) is the MB (mx - 1, my - 1)
as coded, although the line store's column mx - 1 already holds MB
(mx - 1, my) when MB (mx, my) starts.

Interpolation
~~~~~~~~~~~~~

A vector (``mv_x``, ``mv_y``) is in quarter luma samples. The luma
prediction of sample (x, y) of the MB at (``16 * mx``, ``16 * my``) follows
clause 8.4.2.2.1. With ``xi = 16 * mx + x + (mv_x >> 2)``,
``yi = 16 * my + y + (mv_y >> 2)``, ``fx = mv_x & 3`` and ``fy = mv_y & 3``,
let ``R(u, v)`` be the REF luma sample at column ``clip(u, 0, 16 *
MB_COLUMNS - 1)`` and row ``clip(v, 0, 16 * MB_ROWS - 1)``, and with the
six taps (1, -5, 20, 20, -5, 1):

* ``b1(u, v) = R(u-2, v) - 5 R(u-1, v) + 20 R(u, v) + 20 R(u+1, v) - 5 R(u+2, v) + R(u+3, v)``
* ``h1(u, v) = R(u, v-2) - 5 R(u, v-1) + 20 R(u, v) + 20 R(u, v+1) - 5 R(u, v+2) + R(u, v+3)``
* ``j1(u, v) = b1(u, v-2) - 5 b1(u, v-1) + 20 b1(u, v) + 20 b1(u, v+1) - 5 b1(u, v+2) + b1(u, v+3)``
* ``half_x(u, v) = Clip1((b1(u, v) + 16) >> 5)``,
  ``half_y(u, v) = Clip1((h1(u, v) + 16) >> 5)`` and
  ``centre(u, v) = Clip1((j1(u, v) + 512) >> 10)``

The standard's sample names at (xi, yi) are then ``G = R(xi, yi)``,
``H = R(xi+1, yi)``, ``M = R(xi, yi+1)``, ``b = half_x(xi, yi)``,
``h = half_y(xi, yi)``, ``j = centre(xi, yi)``, ``m = half_y(xi+1, yi)``
and ``s = half_x(xi, yi+1)``, and the prediction is:

.. table:: Luma sample by fraction (Table 8-12)

   ====  =================  =================  =================  =================
   fx    fy = 0             fy = 1             fy = 2             fy = 3
   ====  =================  =================  =================  =================
   0     G                  (G + h + 1) >> 1   h                  (M + h + 1) >> 1
   1     (G + b + 1) >> 1   (b + h + 1) >> 1   (h + j + 1) >> 1   (h + s + 1) >> 1
   2     b                  (b + j + 1) >> 1   j                  (j + s + 1) >> 1
   3     (H + b + 1) >> 1   (b + m + 1) >> 1   (j + m + 1) >> 1   (m + s + 1) >> 1
   ====  =================  =================  =================  =================

These are the standard's a, c, d, n, e, f, g, i, k, p, q and r. Note that
``j1`` is formed from the unrounded and unclipped ``b1`` values.

Chroma follows clause 8.4.2.2.2 with the same vector in eighth chroma
samples. For chroma sample (x, y) of a component, with ``xc = 8 * mx + x +
(mv_x >> 3)``, ``yc = 8 * my + y + (mv_y >> 3)``, ``fx = mv_x & 7`` and
``fy = mv_y & 7``, and ``S(u, v)`` the REF sample of that component at
column ``clip(u, 0, 8 * MB_COLUMNS - 1)`` and row ``clip(v, 0, 8 * MB_ROWS -
1)``:

``pred = ((8 - fx)(8 - fy) S(xc, yc) + fx (8 - fy) S(xc+1, yc) + (8 - fx) fy S(xc, yc+1) + fx fy S(xc+1, yc+1) + 32) >> 6``

I16x16 prediction
~~~~~~~~~~~~~~~~~

The prediction uses the reconstructed samples ``p[x, -1]`` (x 0 to 15) of
the bottom row of B, ``p[-1, y]`` (y 0 to 15) of the right column of A, and
``p[-1, -1]`` of D (clause 8.3.3).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - pred[x, y]
   * - 0 vertical
     - ``p[x, -1]``
   * - 1 horizontal
     - ``p[-1, y]``
   * - 2 DC
     - With A and B: ``(sum of p[x', -1] + sum of p[-1, y'] + 16) >> 5``.
       With A alone: ``(sum of p[-1, y'] + 8) >> 4``. With B alone:
       ``(sum of p[x', -1] + 8) >> 4``. With neither: 128. Sums over 0 to
       15.
   * - 3 plane
     - ``Clip1((a + b * (x - 7) + c * (y - 7) + 16) >> 5)`` with
       ``a = 16 * (p[-1, 15] + p[15, -1])``, ``b = (5 * Hs + 32) >> 6``,
       ``c = (5 * Vs + 32) >> 6``, ``Hs = sum over x' = 0..7 of (x' + 1) *
       (p[8 + x', -1] - p[6 - x', -1])`` and ``Vs = sum over y' = 0..7 of
       (y' + 1) * (p[-1, 8 + y'] - p[-1, 6 - y'])``. The terms for x' = 7
       and y' = 7 use ``p[-1, -1]``.

Chroma prediction
~~~~~~~~~~~~~~~~~

Each chroma component is predicted alike from its own neighbouring samples
(clause 8.3.4), with ``p[x, -1]`` and ``p[-1, y]`` for x and y 0 to 7.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - pred[x, y]
   * - 0 DC
     - Per 4x4 block, see below.
   * - 1 horizontal
     - ``p[-1, y]``
   * - 2 vertical
     - ``p[x, -1]``
   * - 3 plane
     - ``Clip1((a + b * (x - 3) + c * (y - 3) + 16) >> 5)`` with
       ``a = 16 * (p[-1, 7] + p[7, -1])``, ``b = (34 * Hs + 32) >> 6``,
       ``c = (34 * Vs + 32) >> 6``, ``Hs = sum over x' = 0..3 of (x' + 1) *
       (p[4 + x', -1] - p[2 - x', -1])`` and ``Vs = sum over y' = 0..3 of
       (y' + 1) * (p[-1, 4 + y'] - p[-1, 2 - y'])``. The terms for x' = 3
       and y' = 3 use ``p[-1, -1]``.

DC prediction is made for each 4x4 block of the component, with T the sum
of the four samples above the block (``p[x, -1]`` over its columns) and L
the sum of the four to its left (``p[-1, y]`` over its rows). The block
takes the first value in its row of the table whose neighbours are
available, and 128 when none is.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Block
     - First
     - Second
     - Third
   * - 0 (0, 0) and 3 (4, 4)
     - A and B: ``(T + L + 4) >> 3``
     - A: ``(L + 2) >> 2``
     - B: ``(T + 2) >> 2``
   * - 1 (4, 0)
     - B: ``(T + 2) >> 2``
     - A: ``(L + 2) >> 2``
     -
   * - 2 (0, 4)
     - A: ``(L + 2) >> 2``
     - B: ``(T + 2) >> 2``
     -

I4x4 prediction
~~~~~~~~~~~~~~~

A 4x4 block predicts from the reconstructed samples ``p[x, -1]`` (x 0 to 7)
above it and to its upper right, ``p[-1, y]`` (y 0 to 3) to its left and
``p[-1, -1]`` above left (clause 8.3.1.2). These samples lie in earlier
blocks of the same MB or in the MBs A, B, C and D. A sample is available
when its MB is available and, inside the current MB, when its block comes
earlier in ``luma4x4BlkIdx`` order. Samples ``p[4..7, -1]`` of blocks 3, 7,
11, 13 and 15 are never available, and those of block 5 come from C. When
``p[0..3, -1]`` are available and ``p[4..7, -1]`` are not, the four are
replaced by copies of ``p[3, -1]``, and they then count as available.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Mode
     - Needs
     - pred[x, y]
   * - 0 vertical
     - above
     - ``p[x, -1]``
   * - 1 horizontal
     - left
     - ``p[-1, y]``
   * - 2 DC
     - none
     - With above and left: ``(sum of p[x', -1] + sum of p[-1, y'] + 4)
       >> 3``. With left alone: ``(sum of p[-1, y'] + 2) >> 2``. With above
       alone: ``(sum of p[x', -1] + 2) >> 2``. With neither: 128. Sums over
       0 to 3.
   * - 3 diagonal down left
     - above
     - x = y = 3: ``(p[6, -1] + 3 p[7, -1] + 2) >> 2``. Otherwise
       ``(p[x+y, -1] + 2 p[x+y+1, -1] + p[x+y+2, -1] + 2) >> 2``.
   * - 4 diagonal down right
     - above, left, above left
     - x > y: ``(p[x-y-2, -1] + 2 p[x-y-1, -1] + p[x-y, -1] + 2) >> 2``.
       x < y: ``(p[-1, y-x-2] + 2 p[-1, y-x-1] + p[-1, y-x] + 2) >> 2``.
       x = y: ``(p[0, -1] + 2 p[-1, -1] + p[-1, 0] + 2) >> 2``.
   * - 5 vertical right
     - above, left, above left
     - With ``z = 2x - y``. z = 0, 2, 4, 6: ``(p[x-(y>>1)-1, -1] +
       p[x-(y>>1), -1] + 1) >> 1``. z = 1, 3, 5: ``(p[x-(y>>1)-2, -1] + 2
       p[x-(y>>1)-1, -1] + p[x-(y>>1), -1] + 2) >> 2``. z = -1: ``(p[-1, 0]
       + 2 p[-1, -1] + p[0, -1] + 2) >> 2``. z = -2, -3: ``(p[-1, y-1] + 2
       p[-1, y-2] + p[-1, y-3] + 2) >> 2``.
   * - 6 horizontal down
     - above, left, above left
     - With ``z = 2y - x``. z = 0, 2, 4, 6: ``(p[-1, y-(x>>1)-1] + p[-1,
       y-(x>>1)] + 1) >> 1``. z = 1, 3, 5: ``(p[-1, y-(x>>1)-2] + 2 p[-1,
       y-(x>>1)-1] + p[-1, y-(x>>1)] + 2) >> 2``. z = -1: ``(p[-1, 0] + 2
       p[-1, -1] + p[0, -1] + 2) >> 2``. z = -2, -3: ``(p[x-1, -1] + 2
       p[x-2, -1] + p[x-3, -1] + 2) >> 2``.
   * - 7 vertical left
     - above
     - y = 0, 2: ``(p[x+(y>>1), -1] + p[x+(y>>1)+1, -1] + 1) >> 1``. y = 1,
       3: ``(p[x+(y>>1), -1] + 2 p[x+(y>>1)+1, -1] + p[x+(y>>1)+2, -1] + 2)
       >> 2``.
   * - 8 horizontal up
     - left
     - With ``z = x + 2y``. z = 0, 2, 4: ``(p[-1, y+(x>>1)] + p[-1,
       y+(x>>1)+1] + 1) >> 1``. z = 1, 3: ``(p[-1, y+(x>>1)] + 2 p[-1,
       y+(x>>1)+1] + p[-1, y+(x>>1)+2] + 2) >> 2``. z = 5: ``(p[-1, 2] + 3
       p[-1, 3] + 2) >> 2``. z above 5: ``p[-1, 3]``.

"Above" means ``p[0..3, -1]``, and modes 3 and 7 also read ``p[4..7, -1]``,
which are then available or substituted. Mode 2 is always evaluated.

I4x4 modes
~~~~~~~~~~

The predicted mode of a block follows clause 8.3.1.1. Let blocks A and B be
the 4x4 blocks to the left of and above it, in this MB or in MB A or B. If
the MB of block A or of block B is not available, the predicted mode is 2.
Otherwise each of A and B gives its mode when its MB is I4x4 and 2 when its
MB is of any other type (I16x16, I_PCM, P_L0_16x16, P_Skip), and the
predicted mode is the lower of the two. In the stream each block carries
``prev_intra4x4_pred_mode_flag`` 1 when its mode equals the predicted mode.
Otherwise the flag is 0 and ``rem_intra4x4_pred_mode`` (3 bits) is the mode
when it is below the predicted mode and the mode minus 1 when it is above.

Transform and quantization
~~~~~~~~~~~~~~~~~~~~~~~~~~

The forward side is the usual encoder's, and the inverse side is the
standard's decoding process with flat scaling matrices (clauses 8.5.6 to
8.5.12), so the reconstruction equals a decoder's.

**Forward transform.** The residual of a 4x4 block is ``X = source -
prediction``, and its coefficients are ``W = Cf X Cf^T`` with

``Cf = [[1, 1, 1, 1], [2, 1, -1, -2], [1, -1, -1, 1], [1, -2, 2, -1]]``

A coefficient position ``(y, x)`` of W is of class 0 when y and x are both
even, class 1 when both are odd and class 2 otherwise.

**Quantization.** With ``qbits = 15 + q / 6``, where q is ``QP_MB`` for luma
and ``QPc`` for chroma, a coefficient c of class k becomes

``level = sign(c) * min(2063, (|c| * MF[q % 6][k] + floor(2^qbits / R)) >> qbits)``

with R = 3 for intra MBs and R = 6 for inter MBs. In I4x4 and inter luma
blocks all sixteen coefficients are quantized so. In I16x16 luma and in
chroma the coefficient ``W[0][0]`` of each 4x4 block goes to a DC transform
instead, and the other fifteen are the block's AC coefficients.

.. table:: Quantization multiplier MF and dequantization scale v

   ========  =====  =====  =====  ====  ====  ====
   q % 6     MF 0   MF 1   MF 2   v 0   v 1   v 2
   ========  =====  =====  =====  ====  ====  ====
   0         13107  5243   8066   10    16    13
   1         11916  4660   7490   11    18    14
   2         10082  4194   6554   13    20    16
   3         9362   3647   5825   14    23    18
   4         8192   3355   5243   16    25    20
   5         7282   2893   4559   18    29    23
   ========  =====  =====  =====  ====  ====  ====

The columns are the classes 0, 1 and 2, and v is the standard's normAdjust4x4
(clause 8.5.9).

**I16x16 luma DC.** The sixteen ``W[0][0]`` form the 4x4 matrix ``D[by][bx]``
by block position. Then ``Y = H D H`` with the Hadamard matrix of `Costs`_,
each element is halved as ``Y' = sign(Y) * (|Y| >> 1)``, and

``level = sign(Y') * min(2063, (|Y'| * MF[q % 6][0] + floor(2^(qbits + 1) / 3)) >> (qbits + 1))``

**Chroma DC.** For each component, the ``W[0][0]`` of its blocks 0 to 3 form
``D = [[W0, W1], [W2, W3]]``. Then ``Y = [[1, 1], [1, -1]] D [[1, 1], [1,
-1]]`` and, with q = ``QPc``,

``level = sign(Y) * min(2063, (|Y| * MF[q % 6][0] + floor(2^(qbits + 1) / R)) >> (qbits + 1))``

**Scan.** The levels of a 4x4 block are listed in zig-zag order (Table
8-13). Entry i of the list is the coefficient at raster position ``4 * y +
x``:

.. table:: Zig-zag scan

   ========  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
   i         0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15
   raster    0   1   4   8   5   2   3   6   9   12  13  10  7   11  14  15
   ========  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

An AC block lists the entries 1 to 15, so its entry k is entry k + 1 of the
scan. The I16x16 DC block lists ``D`` (by ``by`` and ``bx``) in the same
zig-zag order. The chroma DC block lists W0, W1, W2 and W3.

**Dequantization.** The scale of a coefficient of class k is
``LevelScale(m, k) = 16 * v[m][k]``. Levels c of a 4x4 or AC block become,
with qP the MB's luma or chroma QP and m = qP % 6,

* ``d = (c * LevelScale(m, k)) << (qP / 6 - 4)`` when qP is at least 24,
* ``d = (c * LevelScale(m, k) + 2^(3 - qP / 6)) >> (4 - qP / 6)``
  otherwise,

which with flat scaling always equals ``(c * v[m][k]) << (qP / 6)``. The
I16x16 DC levels, placed in the 4x4 matrix c by the zig-zag scan, give
``f = H c H`` and then

* ``dcY = (f * LevelScale(m, 0)) << (qP / 6 - 6)`` when qP is at least 36,
* ``dcY = (f * LevelScale(m, 0) + 2^(5 - qP / 6)) >> (6 - qP / 6)``
  otherwise.

The chroma DC levels c = [[c0, c1], [c2, c3]] of a component give ``f =
[[1, 1], [1, -1]] c [[1, 1], [1, -1]]`` and ``dcC = ((f * LevelScale(m, 0))
<< (qP / 6)) >> 5`` with qP = ``QPc``. ``dcY[by][bx]`` becomes ``d[0][0]``
of the luma block at (bx, by), and element (i, j) of dcC becomes ``d[0][0]``
of chroma block ``2i + j``.

**Inverse transform.** Each row of d is transformed, and then each column of
the result, by the same butterfly. For an input row or column (a0, a1, a2,
a3):

* ``e0 = a0 + a2``, ``e1 = a0 - a2``, ``e2 = (a1 >> 1) - a3``,
  ``e3 = a1 + (a3 >> 1)``
* output ``(e0 + e3, e1 + e2, e1 - e2, e0 - e3)``

With h the result of both passes, the residual is ``r = (h + 32) >> 6`` and
the reconstruction ``Clip1(prediction + r)``. A block whose levels are all
0 (and whose DC, for I16x16 and chroma, is 0) has ``r = 0``.

Bit bound and I_PCM
~~~~~~~~~~~~~~~~~~~

Constrained Baseline allows at most 3,200 bits of ``macroblock_layer()`` per
MB. After the final pass, the block bounds the bits of every MB that is not
P_Skip from its levels. The blocks b of the MB are its luma blocks (the
sixteen 4x4 blocks, or for I16x16 the DC block and the sixteen AC blocks),
the Cb and Cr DC blocks and the eight chroma AC blocks, whether
``coded_block_pattern`` codes them or not. For I4x4 the luma levels are
those kept from the loop. The levels of a block are taken in scan order
(the order of the level lists of `Transform and quantization`_, the chroma
DC levels in their 2x2 raster order). With ``TotalCoeff(b)`` the number of nonzero levels
of b, and, for the level at scan position i, ``Big(b, i)`` the number of
levels of b at scan positions above i whose magnitude is above 3:

* ``bits(b) = 6`` when ``TotalCoeff(b)`` is 0,
* ``bits(b) = 38 + 2 * TotalCoeff(b) + sum over the nonzero levels l(i) of
  maxlen(|l(i)|, min(6, 1 + Big(b, i)))`` otherwise,

where ``maxlen(a, smax)`` is the largest of ``len(a, s)`` for s from 0 to
smax, and with ``c = 2a - 1``:

* ``len(a, 0)`` is ``c + 1`` when c is below 14, 19 when c is below 30,
  and 28 otherwise,
* ``len(a, s)`` for s above 0 is ``(c >> s) + 1 + s`` when ``c >> s`` is
  below 15, and 28 otherwise.

The constant 38 covers ``coeff_token`` (at most 16 bits), ``total_zeros``
(at most 9) and 13 bits of ``run_before``, whose codes take at most 3 bits
plus their run, so at most ``2 * TotalCoeff + 13`` bits in all. Levels are
coded from the highest scan position down, and ``suffixLength`` grows by at
most one after each level of magnitude above 3, so a level's
``suffixLength`` is at most ``1 + Big(b, i)``.

The bound is ``192 + sum of bits(b)``. When it exceeds 3,200, the MB is
coded I_PCM instead of its winner:

* its reconstruction is its source samples (with the repeated rows below
  the frame's height),
* the stream carries the ``pcm_alignment_zero_bit`` up to a byte boundary
  and the 384 samples (see `Macroblock layer`_),
* its QP is ``QP_pred``,
* later MBs see an intra MB that is not I4x4, with a ``TotalCoeff`` of 16
  in every luma and chroma 4x4 block.

The bound is never below the true size of the MB's ``macroblock_layer()``.

Slice data
~~~~~~~~~~

The slice data holds the slice's MBs in raster order (clause 7.3.4). In I
slices each MB is a ``macroblock_layer()``. In P slices every coded MB
(every MB other than P_Skip) is preceded by ``mb_skip_run`` (ue), the number
of P_Skip MBs since the previous coded MB of the slice or the slice start,
which is often 0. When the slice ends with P_Skip MBs, a last
``mb_skip_run`` gives their number, and no ``mb_skip_run`` follows a coded
last MB. The RBSP slice trailing bits follow.

Macroblock layer
~~~~~~~~~~~~~~~~

A coded MB (clauses 7.3.5 to 7.3.5.3) is, in order:

1. ``mb_type`` (ue), see the table below.
2. For I_PCM: ``pcm_alignment_zero_bit`` (0 bits) up to the next byte
   boundary, then 256 luma samples in raster order, 64 Cb samples and 64 Cr
   samples, each u(8). Nothing else follows.
3. For I4x4: for each block in ``luma4x4BlkIdx`` order,
   ``prev_intra4x4_pred_mode_flag`` u(1) and, when it is 0,
   ``rem_intra4x4_pred_mode`` u(3).
4. For I4x4 and I16x16: ``intra_chroma_pred_mode`` (ue), 0 DC, 1
   horizontal, 2 vertical, 3 plane.
5. For P_L0_16x16: ``mvd_l0`` x and then y, each se. There is no
   ``ref_idx_l0``, because one reference is active.
6. For I4x4 and P_L0_16x16: ``coded_block_pattern`` (ue of the code number
   that Table 9-4 gives for it).
7. When the MB is I16x16 or its ``coded_block_pattern`` is not 0:
   ``mb_qp_delta`` (se) and then the residual.

**mb_type.** An I16x16 MB has the type ``1 + Intra16x16PredMode + 4 *
CodedBlockPatternChroma + 12 * (CodedBlockPatternLuma == 15 ? 1 : 0)``
(Table 7-11). P slices add 5 to every intra type (Table 7-13).

.. table:: mb_type values

   ==================================  ========  ========
   Type                                I slice   P slice
   ==================================  ========  ========
   P_L0_16x16                          none      0
   I4x4 (I_NxN)                        0         5
   I16x16, luma 0, chroma 0, mode m    1 + m     6 + m
   I16x16, luma 0, chroma 1, mode m    5 + m     10 + m
   I16x16, luma 0, chroma 2, mode m    9 + m     14 + m
   I16x16, luma 15, chroma 0, mode m   13 + m    18 + m
   I16x16, luma 15, chroma 1, mode m   17 + m    22 + m
   I16x16, luma 15, chroma 2, mode m   21 + m    26 + m
   I_PCM                               25        30
   ==================================  ========  ========

P_Skip has no ``mb_type``. It is coded by ``mb_skip_run``.

**coded_block_pattern.** ``CodedBlockPatternLuma`` has bit b set when any
of the four 4x4 blocks of 8x8 quadrant b (blocks ``4b`` to ``4b + 3``) has
a nonzero level. ``CodedBlockPatternChroma`` is 0 when every chroma level is
0, 1 when some chroma DC level is nonzero and every chroma AC level is 0,
and 2 when some chroma AC level is nonzero. For I16x16 the luma pattern is
15 when any AC level of the MB is nonzero and 0 otherwise, and the DC block
is always coded. ``coded_block_pattern = CodedBlockPatternLuma + 16 *
CodedBlockPatternChroma``. I4x4 MBs use the intra column of Table 9-4 and
P_L0_16x16 MBs the inter column, and the code number is written as ue:

.. table:: coded_block_pattern by code number (Table 9-4)

   ========  =====  =====  ========  =====  =====  ========  =====  =====
   codeNum   intra  inter  codeNum   intra  inter  codeNum   intra  inter
   ========  =====  =====  ========  =====  =====  ========  =====  =====
   0         47     0      16        16     14     32        8      17
   1         31     16     17        3      6      33        17     18
   2         15     1      18        5      9      34        18     20
   3         0      2      19        10     31     35        20     24
   4         23     4      20        12     35     36        24     19
   5         27     8      21        19     37     37        6      21
   6         29     32     22        21     42     38        9      26
   7         30     3      23        26     44     39        22     28
   8         7      5      24        28     33     40        25     23
   9         11     10     25        35     34     41        32     27
   10        13     12     26        37     36     42        33     29
   11        14     15     27        42     40     43        34     30
   12        39     47     28        44     39     44        36     22
   13        43     7      29        1      43     45        40     25
   14        45     11     30        2      45     46        38     38
   15        46     13     31        4      46     47        41     41
   ========  =====  =====  ========  =====  =====  ========  =====  =====

**Residual.** The residual blocks follow in this order, each coded by
`CAVLC`_:

1. I16x16 only: the luma DC block (16 levels).
2. For each 8x8 quadrant b whose bit is set in ``CodedBlockPatternLuma``,
   its four 4x4 blocks in ``luma4x4BlkIdx`` order: 16 levels each, or for
   I16x16 the AC block of 15 levels.
3. When ``CodedBlockPatternChroma`` is not 0: the Cb DC block and then the
   Cr DC block (4 levels each).
4. When ``CodedBlockPatternChroma`` is 2: the four Cb AC blocks and then the
   four Cr AC blocks, in block order (15 levels each).

Blocks that are not coded have all their levels 0 and a ``TotalCoeff`` of
0.

CAVLC
~~~~~

A residual block of ``maxNumCoeff`` levels (16, 15 or 4) is coded as in
clause 9.2. In its level list (see `Transform and quantization`_), let
``TotalCoeff`` be the number of nonzero levels and ``TrailingOnes`` the
number of levels of magnitude 1 at the end of the list of nonzero levels,
counted from the highest index down, at most three and stopping at the
first level of another magnitude. The block is coded as:

1. ``coeff_token`` for ``TotalCoeff`` and ``TrailingOnes``.
2. When ``TotalCoeff`` is not 0, the nonzero levels from the highest index
   down: first ``TrailingOnes`` sign bits (``trailing_ones_sign_flag``, 1
   for negative), then the other levels as ``level_prefix`` and
   ``level_suffix``.
3. When ``TotalCoeff`` is not 0 and below ``maxNumCoeff``: ``total_zeros``,
   the number of zero levels below the highest nonzero index.
4. ``run_before`` for the nonzero levels from the highest index down, each
   the number of zero levels directly below it, while zeros remain and
   except for the lowest nonzero level, whose run is what remains.

**nC.** The table for ``coeff_token`` is chosen by nC (clause 9.2.1). The
chroma DC blocks have nC = -1. For any other block, let blocks A and B be
the 4x4 blocks of the same kind (luma, Cb or Cr) to the left of and above
it, in this MB or in MB A or B. For an I16x16 DC block they are those of
luma block 0. Each of A and B is available when its MB is available. An
available block gives nN:

* 0 when its MB is P_Skip,
* 16 when its MB is I_PCM,
* otherwise its ``TotalCoeff``, which is 0 for a block that was not coded,
  and for I16x16 is that of the AC block (the DC block does not count).

Then nC is ``(nA + nB + 1) >> 1`` when both are available, nA or nB when
only one is, and 0 when neither is.

**coeff_token.** Table 9-5 gives the code by nC. The column "0 to 1" serves
nC 0 and 1, "2 to 3" nC 2 and 3, "4 to 7" nC 4 to 7, "8 and up" nC of 8 or
more, and "-1" the chroma DC blocks (``TotalCoeff`` at most 4).

.. table:: coeff_token (Table 9-5)

   ==  ==  ================  ==============  ==========  ========  ========
   T1  TC  0 to 1            2 to 3          4 to 7      8 and up  -1
   ==  ==  ================  ==============  ==========  ========  ========
   0   0   1                 11              1111        000011    01
   0   1   000101            001011          001111      000000    000111
   1   1   01                10              1110        000001    1
   0   2   00000111          000111          001011      000100    000100
   1   2   000100            00111           01111       000101    000110
   2   2   001               011             1101        000110    001
   0   3   000000111         0000111         001000      001000    000011
   1   3   00000110          001010          01100       001001    0000011
   2   3   0000101           001001          01110       001010    0000010
   3   3   00011             0101            1100        001011    000101
   0   4   0000000111        00000111        0001111     001100    000010
   1   4   000000110         000110          01010       001101    00000011
   2   4   00000101          000101          01011       001110    00000010
   3   4   000011            0100            1011        001111    0000000
   0   5   00000000111       00000100        0001011     010000
   1   5   0000000110        0000110         01000       010001
   2   5   000000101         0000101         01001       010010
   3   5   0000100           00110           1010        010011
   0   6   0000000001111     000000111       0001001     010100
   1   6   00000000110       00000110        001110      010101
   2   6   0000000101        00000101        001101      010110
   3   6   00000100          001000          1001        010111
   0   7   0000000001011     00000001111     0001000     011000
   1   7   0000000001110     000000110       001010      011001
   2   7   00000000101       000000101       001001      011010
   3   7   000000100         000100          1000        011011
   0   8   0000000001000     00000001011     00001111    011100
   1   8   0000000001010     00000001110     0001110     011101
   2   8   0000000001101     00000001101     0001101     011110
   3   8   0000000100        0000100         01101       011111
   0   9   00000000001111    000000001111    00001011    100000
   1   9   00000000001110    00000001010     00001110    100001
   2   9   0000000001001     00000001001     0001010     100010
   3   9   00000000100       000000100       001100      100011
   0   10  00000000001011    000000001011    000001111   100100
   1   10  00000000001010    000000001110    00001010    100101
   2   10  00000000001101    000000001101    00001101    100110
   3   10  0000000001100     00000001100     0001100     100111
   0   11  000000000001111   000000001000    000001011   101000
   1   11  000000000001110   000000001010    000001110   101001
   2   11  00000000001001    000000001001    00001001    101010
   3   11  00000000001100    00000001000     00001100    101011
   0   12  000000000001011   0000000001111   000001000   101100
   1   12  000000000001010   0000000001110   000001010   101101
   2   12  000000000001101   0000000001101   000001101   101110
   3   12  00000000001000    000000001100    00001000    101111
   0   13  0000000000001111  0000000001011   0000001101  110000
   1   13  000000000000001   0000000001010   000000111   110001
   2   13  000000000001001   0000000001001   000001001   110010
   3   13  000000000001100   0000000001100   000001100   110011
   0   14  0000000000001011  0000000000111   0000001001  110100
   1   14  0000000000001110  00000000001011  0000001100  110101
   2   14  0000000000001101  0000000000110   0000001011  110110
   3   14  000000000001000   0000000001000   0000001010  110111
   0   15  0000000000000111  00000000001001  0000000101  111000
   1   15  0000000000001010  00000000001000  0000001000  111001
   2   15  0000000000001001  00000000001010  0000000111  111010
   3   15  0000000000001100  0000000000001   0000000110  111011
   0   16  0000000000000100  00000000000111  0000000001  111100
   1   16  0000000000000110  00000000000110  0000000100  111101
   2   16  0000000000000101  00000000000101  0000000011  111110
   3   16  0000000000001000  00000000000100  0000000010  111111
   ==  ==  ================  ==============  ==========  ========  ========

**Levels.** The levels other than the trailing ones are coded from the
highest index down with an adaptive ``suffixLength``. It starts at 1 when
``TotalCoeff`` is above 10 and ``TrailingOnes`` is below 3, and at 0
otherwise. For each level:

1. ``levelCode = 2 * level - 2`` for a positive level and ``-2 * level -
   1`` for a negative one.
2. For the first of these levels, when ``TrailingOnes`` is below 3,
   ``levelCode`` is reduced by 2, because its magnitude cannot be 1.
3. The code depends on ``suffixLength``:

   * ``suffixLength`` 0: ``levelCode`` below 14 is ``level_prefix =
     levelCode`` with no suffix. 14 to 29 is ``level_prefix`` 14 and a
     4-bit ``level_suffix`` of ``levelCode - 14``. 30 and above is
     ``level_prefix`` 15 and a 12-bit ``level_suffix`` of ``levelCode -
     30``.
   * ``suffixLength`` above 0: ``levelCode`` below ``15 << suffixLength``
     is ``level_prefix = levelCode >> suffixLength`` and a
     ``suffixLength``-bit ``level_suffix`` of its low bits. Otherwise it is
     the escape, ``level_prefix`` 15 and a 12-bit ``level_suffix`` of
     ``levelCode - (15 << suffixLength)``.

   ``level_prefix`` n is written as n zero bits and a 1. The clamp of every
   level to 2,063 keeps the escape's suffix below 4,096, so
   ``level_prefix`` is never above 15.
4. Then ``suffixLength`` is set to 1 when it is 0, and is incremented when
   the level's magnitude is above ``3 << (suffixLength - 1)`` and
   ``suffixLength`` is below 6.

**total_zeros.** Tables 9-7 and 9-8 give the code for 4x4 and AC blocks by
``TotalCoeff`` (columns 1 to 15) and Table 9-9 for the chroma DC blocks
(columns 1 to 3). A code that a column lacks never occurs.

.. table:: total_zeros for 4x4 and AC blocks, TotalCoeff 1 to 7 (Table 9-7)

   ==  =========  ======  ======  =====  =====  ======  ======
   tz  1          2       3       4      5      6       7
   ==  =========  ======  ======  =====  =====  ======  ======
   0   1          111     0101    00011  0101   000001  000001
   1   011        110     111     111    0100   00001   00001
   2   010        101     110     0101   0011   111     101
   3   0011       100     101     0100   111    110     100
   4   0010       011     0100    110    110    101     011
   5   00011      0101    0011    101    101    100     11
   6   00010      0100    100     100    100    011     010
   7   000011     0011    011     0011   011    010     0001
   8   000010     0010    0010    011    0010   0001    001
   9   0000011    00011   00011   0010   00001  001     000000
   10  0000010    00010   00010   00010  0001   000000
   11  00000011   000011  000001  00001  00000
   12  00000010   000010  00001   00000
   13  000000011  000001  000000
   14  000000010  000000
   15  000000001
   ==  =========  ======  ======  =====  =====  ======  ======

.. table:: total_zeros for 4x4 and AC blocks, TotalCoeff 8 to 15 (Table 9-8)

   ==  ======  ======  =====  ====  ====  ===  ==  ==
   tz  8       9       10     11    12    13   14  15
   ==  ======  ======  =====  ====  ====  ===  ==  ==
   0   000001  000001  00001  0000  0000  000  00  0
   1   0001    000000  00000  0001  0001  001  01  1
   2   00001   0001    001    001   01    1    1
   3   011     11      11     010   1     01
   4   11      10      10     1     001
   5   10      001     01     011
   6   010     01      0001
   7   001     00001
   8   000000
   ==  ======  ======  =====  ====  ====  ===  ==  ==

.. table:: total_zeros for chroma DC blocks (Table 9-9)

   ==  ===  ==  ==
   tz  1    2   3
   ==  ===  ==  ==
   0   1    1   1
   1   01   01  0
   2   001  00
   3   000
   ==  ===  ==  ==

**run_before.** Table 9-10 gives the code by ``zerosLeft``, the zeros not
yet accounted for, with one column for every ``zerosLeft`` above 6.
``zerosLeft`` starts at ``total_zeros`` and drops by each ``run_before``.

.. table:: run_before (Table 9-10)

   ==  ==  ==  ==  ===  ===  ===  ===========
   rb  1   2   3   4    5    6    above 6
   ==  ==  ==  ==  ===  ===  ===  ===========
   0   1   1   11  11   11   11   111
   1   0   01  10  10   10   000  110
   2       00  01  01   011  001  101
   3           00  001  010  011  100
   4               000  001  010  011
   5                    000  101  010
   6                         100  001
   7                              0001
   8                              00001
   9                              000001
   10                             0000001
   11                             00000001
   12                             000000001
   13                             0000000001
   14                             00000000001
   ==  ==  ==  ==  ===  ===  ===  ===========

Errors, abort and halt
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Action
   * - SLVERR or DECERR on any read or write burst
     - The frame stops. Mode decision and the entropy coder stop at their
       next MB boundary, outstanding read bursts complete and their data is
       dropped, and issued write bursts complete with their data. A burst
       whose address is presented no later than 2 cycles after the error
       response can still be issued, and no other burst is. Other buffered
       REC rows and stream bytes are dropped. When every outstanding burst
       has its last beat or response, ``ERR_STATUS``, ``ERR_MB``,
       ``INT_STATUS.FRAME_ERROR`` and ``STATUS.HALTED`` are set in one
       cycle. The done record is unchanged, and the queued frames are kept.
   * - The stream overflows the output buffer
     - A stream of exactly ``OUT_SIZE`` bytes fits. Only a stream byte at or
       above ``OUT_BASE + OUT_SIZE`` is an overflow. Every stream byte below
       ``OUT_BASE + OUT_SIZE`` is written, and no byte at or above it. The
       frame is then torn down as for a burst error, with
       ``ERR_STATUS.OVERFLOW`` set, ``STREAM`` 4 and ``RESP`` 0, and
       ``DONE_BYTES`` is set to ``OUT_SIZE`` in the cycle in which
       ``FRAME_ERROR`` is set. The other registers of the done record are
       unchanged.
   * - ``CTRL.RESUME`` while halted
     - ``HALTED`` is cleared, and frames are taken from the queue again
       while ``CTRL.ENABLE`` is set. ``RESUME`` while not halted is
       ignored.
   * - ``CTRL.ABORT`` while a frame runs
     - The frame is torn down as for an error, without ``ERR_STATUS``,
       ``ERR_MB`` or ``FRAME_ERROR``. The abort takes effect no later than
       the cycle of its write response, and bursts then follow the rule for
       an error response in that cycle. Then the queue is emptied and
       ``INT_STATUS.ABORT_DONE`` is set. ``STATUS.ABORTING`` is set from the
       write until then. The stream packer drops its bytes from the write
       on, so an abort never causes an overflow. An error response that
       arrives during the teardown is captured, and ``ERR_STATUS``,
       ``ERR_MB`` and ``FRAME_ERROR`` are then set in the cycle of
       ``ABORT_DONE``.
   * - ``CTRL.ABORT`` while idle or halted
     - The queue is emptied, ``HALTED`` is cleared and ``ABORT_DONE`` is set.
   * - Refused push
     - See `Push checks`_.
   * - Register access to an unmapped address, or a write to a read-only
       register
     - SLVERR, and no register changes.

``ERR_STATUS`` and ``ERR_MB`` describe the first error of the failed frame.
``ERR_MB`` is the address of the MB that mode decision was working on, or
was about to start, in the cycle in which that error arrived. Only the first
error of a frame is captured. ``ERR_STATUS.VALID`` stays set until reset.

A frame that failed leaves its REC planes partly written and its stream
partly written (up to ``OUT_SIZE`` bytes). The REF planes are never
written. After an error the reference of the next queued frame is the failed
frame's partial reconstruction, so if you cannot accept that, abort and
start again with an IDR frame. After an overflow, abort (which also empties
the queue, so that no queued frame runs against the partial reconstruction)
and push the failed frame and the frames behind it again, with a larger
output buffer or a higher QP.

Interrupts
----------

``INT_STATUS`` bits are set by the events above whatever ``INT_ENABLE``
holds, and ``irq`` is high while any bit is set in both.

Done record and performance counters
------------------------------------

When a frame completes, at most 8 cycles after its last write response, the
block writes ``DONE_STATUS``, ``DONE_BYTES``, ``DONE_SKIP``, ``DONE_INTER``,
``DONE_I16``, ``DONE_I4``, ``DONE_PCM`` and ``DONE_COST`` and sets
``INT_STATUS.FRAME_DONE``. The five MB counts add up to ``MB_COLUMNS *
MB_ROWS``. I_PCM MBs count only in ``DONE_PCM``, whatever candidate they
replaced. The record holds until the next frame completes, so read it
before then.

The performance counters are cleared when frame control takes a frame from
the queue and count until the frame completes or its teardown ends. They
then hold their values until the next frame starts.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Counter
     - Counts
   * - ``PERF_CYCLES``
     - Cycles from the cycle after frame control takes the frame up to and
       including the cycle it completes or its teardown ends.
   * - ``PERF_WAIT_FETCH``
     - Cycles in which mode decision was ready to start an MB and waited for
       its source or reference data.
   * - ``PERF_WAIT_STREAM``
     - Cycles in which the entropy coder had a byte to write and the stream
       buffer was full.
   * - ``PERF_DROPPED``
     - External candidates that were not evaluated because their vector is
       outside the window's reach.

Throughput
----------

These are the block's targets. The tests measure them with a memory model of
120-cycle read latency and random stalls on 30 % of the R channel's cycles:

* At most 1,000 cycles per MB on average over a whole frame
  (``PERF_CYCLES`` divided by the frame's MBs) at QP 26. At 1,000 cycles
  per MB a 1080p frame takes 8.16 M cycles, so 450 MHz carries 1080p at 30
  frames per second (1,838 cycles per MB) and leaves room for a second
  640x360 stream at 30 frames per second (272 M cycles per second in all).
* At most 64 cycles from a frame's last write response to the next queued
  frame's first read request.

Mode decision takes a roughly constant time per MB, while the entropy
coder's time grows with the number of levels that it codes. The target is
set at QP 26. At QPs below about 12 the entropy coder, not mode decision,
sets the rate.

Quality targets
---------------

The tests measure these on the model and on the RTL:

* A static scene: the P frame after an I frame codes at least 95 % of its
  MBs as P_Skip.
* A scene panned by a known fractional vector, with that vector given as the
  external candidate: at least 90 % of the P frame's MBs are inter, and the
  P frame takes at most 30 % of the I frame's bytes.
* A textured scene at QP 26: the decoded luma has a PSNR of at least 34 dB
  against the source.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - A push in the cycle in which frame control takes the oldest frame
     - The push sees the queue level before the take, so it is refused with
       ``FULL`` if the queue held two frames.
   * - A push while ``HALTED`` is set
     - Accepted or refused as usual. An accepted frame waits for
       ``RESUME``.
   * - A push while ``ABORTING`` is set
     - Accepted or refused as usual, also in the cycle in which the abort
       completes. An accepted frame is emptied with the queue when the abort
       completes, although ``PUSH_STATUS`` shows it accepted, so push after
       ``ABORT_DONE``.
   * - A write that clears ``CTRL.ENABLE`` in the cycle in which frame
       control takes a frame
     - The frame may be taken or stay queued. The order is free.
   * - ``CTRL.ABORT`` in the cycle in which a frame completes
     - The frame completes with ``FRAME_DONE`` and its done record, and the
       abort then finds no frame running. It empties the queue, so the next
       queued frame does not start, and sets ``ABORT_DONE``.
   * - ``CTRL.ABORT`` in the cycle of a burst error, or during an error
       teardown
     - The teardown completes. ``ERR_STATUS``, ``ERR_MB``, ``FRAME_ERROR``
       and ``ABORT_DONE`` are set in one cycle, the queue is emptied, and
       the block is not halted.
   * - ``CTRL.ABORT`` and ``CTRL.RESUME`` in one write
     - The abort wins. The queue is emptied and the block is not halted.
   * - ``CTRL.ABORT`` while ``ABORTING`` is set
     - No further effect. The abort in progress sets ``ABORT_DONE`` once.
   * - ``CTRL.RESUME`` in the cycle in which ``HALTED`` is set
     - Ignored, because the block is not yet halted in that cycle. Write
       ``RESUME`` after you see ``FRAME_ERROR``.
   * - An error response on the last write response of a frame
     - The frame fails. It does not complete, the done record is unchanged,
       and ``FRAME_ERROR`` and ``HALTED`` are set in one cycle, at most 8
       cycles after that response, the same limit as for ``FRAME_DONE``.
   * - A read error response in the cycle of a frame's last write response
     - Cannot happen, because every read of a frame has completed before its
       last MB is coded, and the next frame's reads start only after that
       cycle.
   * - A write of 1 to an ``INT_STATUS`` bit in the cycle in which the bit is
       set again
     - The bit stays set.
   * - Two error responses in one cycle (an R and a B response)
     - The lower stream number is captured, which is the read's (SIDE, SRC
       or REF).
   * - An error response and an overflow in one cycle
     - The error response is captured, ``OVERFLOW`` stays 0 and
       ``DONE_BYTES`` is unchanged.
   * - A register read of the done record or of ``ERR_STATUS`` in the cycle
       in which it is written
     - Either the old or the new value. The order is free. Read it after the
       interrupt.
   * - A read of a performance counter while a frame runs
     - The live value.
   * - A frame register write in the cycle of a push
     - Cannot happen, because the register port handles one write at a time.
       A push copies the values of every write whose response came before
       the push's own write.
