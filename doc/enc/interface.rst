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
frame fills them. No frame reads a RAM location that the frame has not
written first.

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
       ``OVERFLOW``: the stream reached the end of the output buffer. [8]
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
     - Cycles of the running or last frame (see `Performance counters`_).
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
set in the same cycle as the last write response arrives, so the frame is in
memory when you see the interrupt. Only then can the next frame start. Its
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

The block reads and writes whole 16-byte beats, each of one MB's row within
a plane. It accesses only these bytes:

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
     - ``8 * MB_COLUMNS * MB_ROWS`` bytes from ``SIDE_BASE``, with
       ``SIDE_ENABLE`` set and in P, I and IDR frames alike.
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
