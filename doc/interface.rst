Snoqualmie-BNN interface specification
======================================

Snoqualmie-BNN runs binary neural networks on 8-bit luma frames held in DRAM.
You load a network into the opcode and threshold tables through the register
port once, post one job descriptor per frame or pyramid scale on a job ring in
DRAM, and read one completion event per job from an event queue in DRAM. A job
runs the layers of its network from its table start to the entry marked last.
It keeps every intermediate map in two on-chip banks (A and B) and writes face
candidates to DRAM.

This page describes everything that can be seen at the ports and registers. It
is the reference for the transaction-level model and the tests. Where it and
the RTL disagree, this page decides which one is fixed.

Build parameters
----------------

Three parameters change what you see. The ``BUILD`` register reports them.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Parameter
     - Default
     - Meaning
   * - ``LANES``
     - 16
     - Output channels computed together (one channel group). Builds with 8
       and 32 are tested.
   * - ``VEC_BITS``
     - 256
     - Bits in a reduction vector. A chunk is ``VEC_WORDS = VEC_BITS/32``
       words. A build with 128 is tested.
   * - ``SPAD_DEPTH``
     - 4,096
     - Lines per sub-bank. A bank holds ``8 * SPAD_DEPTH`` 32-bit words
       (32,768, which is 128 KiB). A build with 1,024 is tested.

Normal operation
----------------

A typical session looks like this:

1. After reset, read ``ID`` and ``BUILD``. Write the opcode entries and
   thresholds of your networks through the table windows, and write the
   weights to DRAM at ``WT_BASE``.
2. Program ``JOB_BASE``, ``JOB_SIZE``, ``EVQ_BASE``, ``EVQ_SIZE``,
   ``FRAME_THRESH``, ``COAL_TIMEOUT``, ``RETRY``, ``WT_BASE``,
   ``CAND_THRESH`` and ``INT_ENABLE``. Clear the valid bit of every
   event-queue slot. Then set ``CTRL.ENABLE``. Your ring index and your
   event-queue read position both start at 0, the reset values of
   ``JOB_PROD`` and ``EVQ_PROD``.
3. For each scale of a frame, write a descriptor into the ring slot at
   ``JOB_PROD``, make sure the write has reached memory, and write the next
   index to ``JOB_PROD``. The first job of a frame has the frame-start flag
   set. You can post several descriptors with one ``JOB_PROD`` write.
4. On the interrupt, read ``INT_STATUS`` and write the value back to clear
   the bits that you read. Then read the event queue from your own consumer
   position, handle each entry whose valid bit is set, and clear its valid
   bit. Clearing before reading the queue matters, because an event written
   after your last read of the queue then raises the interrupt again. The
   candidate records of a job are in memory before its event is written.

Because ``INT_STATUS.ERROR`` is raised at the handover of an error event
(see `Frame interrupt and coalescing`_), an ERROR interrupt can arrive before
its entry is in the queue. The entry follows, and its write counts towards
``FRAME_COUNT`` like any other event, so with ``FRAME_THRESH`` at 1 a FRAME
interrupt announces it.

Changing settings
~~~~~~~~~~~~~~~~~

You can write most registers at any time. The table lists those whose value
is in use while the block works, and when a new value takes effect. A write
that breaks the rule of its register is refused (see `Refused writes`_).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Rule
   * - ``WT_BASE``, ``CAND_THRESH``
     - Only while ``STATUS.BUSY`` is clear. A job uses the ``WT_BASE`` of the
       cycle in which it is accepted and reads ``CAND_THRESH`` as it emits
       candidates, so a running job sees one value of each. Because a job can
       start at any time while ENABLE is set, clear ENABLE and wait for BUSY
       to clear before you change them.
   * - ``JOB_BASE``, ``JOB_SIZE``
     - Only while the block is disabled and idle with an empty ring (see
       `Job ring`_).
   * - ``JOB_PROD``
     - Any time, with a slot index below ``JOB_SIZE`` that posts no more jobs
       than the ring has free slots.
   * - ``EVQ_BASE``, ``EVQ_SIZE``
     - While ``STATUS.EVQ_STOPPED`` is set, before ``CTRL.EVQ_RESTART``, or
       while ENABLE and BUSY are clear and every event of the jobs that ran
       is in the queue. The write does not change ``EVQ_PROD``, so outside a
       stop the new size must be above it. The restart after a stop sets
       ``EVQ_PROD`` to 0, so a stopped queue takes any size from 2.
   * - ``FRAME_THRESH``, ``COAL_TIMEOUT``
     - Any time. To change the timeout, write ``COAL_TIMEOUT`` first and then
       ``FRAME_THRESH``, which reloads the count and stops the timer, so the
       new timeout applies from the next event.
   * - ``RETRY``
     - Any time, with a value from 1. A wait that is in progress can use
       either value.
   * - ``INT_ENABLE``
     - Any time. ``irq`` follows the new mask, and ``INT_STATUS`` bits are
       set whatever ``INT_ENABLE`` holds.

Ports
-----

The block has one clock and one synchronous, active-low reset. Signal names
follow the AXI specification.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Name
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 450 MHz in the reference flow.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low. Hold it low for at least four cycles.
   * - ``s_axil_awaddr``, ``s_axil_araddr``
     - in
     - 16
     - Register byte address.
   * - ``s_axil_awprot``, ``s_axil_arprot``
     - in
     - 3
     - Ignored.
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - Write address handshake.
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data.
   * - ``s_axil_wstrb``
     - in
     - 4
     - Ignored. Every write is a full-word write.
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - Write data handshake.
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY or SLVERR.
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - Write response handshake.
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - Read address handshake.
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data. It is 0 with SLVERR.
   * - ``s_axil_rresp``
     - out
     - 2
     - OKAY or SLVERR.
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - Read data handshake.
   * - ``m_axi_awid``, ``m_axi_arid``
     - out
     - 4
     - Always 0.
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - out
     - 32
     - Burst start address, always 16-byte aligned.
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - out
     - 8
     - Beats minus one, 0 to 15.
   * - ``m_axi_awsize``, ``m_axi_arsize``
     - out
     - 3
     - Always 4 (16 bytes).
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - out
     - 2
     - Always INCR (1).
   * - ``m_axi_awlock``, ``m_axi_arlock``
     - out
     - 1
     - Always 0.
   * - ``m_axi_awcache``, ``m_axi_arcache``
     - out
     - 4
     - Always 4'b0011.
   * - ``m_axi_awprot``, ``m_axi_arprot``
     - out
     - 3
     - Always 0.
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - Write address handshake.
   * - ``m_axi_wdata``
     - out
     - 128
     - Write data. Byte ``b`` of the beat is at bits ``8b+7 .. 8b``.
   * - ``m_axi_wstrb``
     - out
     - 16
     - Byte strobes.
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of a write burst.
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - Write data handshake.
   * - ``m_axi_bid``
     - in
     - 4
     - Ignored.
   * - ``m_axi_bresp``
     - in
     - 2
     - Write response.
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - Write response handshake.
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - Read address handshake.
   * - ``m_axi_rid``
     - in
     - 4
     - Ignored.
   * - ``m_axi_rdata``
     - in
     - 128
     - Read data.
   * - ``m_axi_rresp``
     - in
     - 2
     - Read response, one per beat.
   * - ``m_axi_rlast``
     - in
     - 1
     - Last beat of a read burst.
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - Read data handshake.
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``|(INT_STATUS & INT_ENABLE)``.

Reset
~~~~~

While ``rst_n`` is low, ``s_axil_awready``, ``s_axil_wready`` and
``s_axil_arready`` are low, ``s_axil_bvalid``, ``s_axil_rvalid``,
``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_arvalid`` are low, and ``irq``
is low. Reset clears every register to the value in the register map, clears
every state machine and queue, and closes the frame. The contents of the
opcode table, the threshold table and the scratchpad are undefined after
reset. The block accepts a register access offered in the first cycle after
``rst_n`` rises.

Reset drops every AXI4 burst in flight without completing it. You must reset
the connected AXI interconnect and memory together with the block, because
they would otherwise wait for write beats that never come or deliver read
beats and responses that the block no longer expects. To reset the block
alone while its memory port stays live, use the soft reset described below.

Memory port
-----------

The AXI4 master reads job descriptors, event slots, luma rows and weights, and
writes event entries and candidate records. It uses one ID (0) on each side,
so the subordinate must return read data and write responses in issue order.

* Every burst is INCR with 16-byte beats, 1 to 16 beats long, and never
  crosses a 4 KiB boundary.
* At most eight read bursts are outstanding. A read burst is issued only when
  its client has room for all of its beats, so the master does not hold
  ``m_axi_rready`` low for a client.
* A write address is issued only when all of its data beats are held by the
  master, so every W beat follows its AW without waiting on another unit. The
  number of write bursts outstanding is not part of this specification.
* Reads are issued in priority order descriptor, event slot, luma, weight.
  Writes are issued in priority order event, candidate. You must not rely on
  any other order between requests of different kinds.
* Any response other than OKAY is an error. EXOKAY is never expected, because
  no exclusive access is issued, and it counts as an error on every read and
  write, like SLVERR and DECERR.

.. list-table:: Memory traffic
   :header-rows: 1
   :widths: 18 82

   * - Client
     - Transfers
   * - Descriptor
     - One 2-beat read of the 32-byte descriptor at ``JOB_BASE + 32*index``.
   * - Event slot
     - One 1-beat read of the 16-byte beat that holds the slot.
   * - Luma
     - Per frame row, reads of the beats from the 16-byte aligned address at
       or below the row start to the beat that holds the last pixel of the
       row. A row can be read more than once, because each channel group
       restarts the row ring. Up to 15 bytes before and after a row may be
       read.
   * - Weight
     - Per channel group, one read of the group's bytes, split into bursts.
   * - Event
     - One 1-beat write per event, with the strobes of the slot's four bytes
       only.
   * - Candidate
     - One 4-beat write per candidate record, all strobes set.

Register port
-------------

The AXI4-Lite slave handles one write and one read at a time. A write and a
read that are in progress together may take effect in either order, so wait
for the write response before you read a location that depends on it.
Use word-aligned addresses, because the outcome of other addresses is not
specified. Accesses to addresses that the map does not list complete with
SLVERR. Writes to read-only registers are ignored and complete with OKAY. A
write that breaks the rule of its register (see `Refused writes`_) completes
with SLVERR and leaves the register unchanged. A table window access can take
longer than a register access, because the core has priority on the tables.

Register map
~~~~~~~~~~~~

Every register is 32 bits. Bits that no field names read as 0 and ignore
writes. Reset values are for the default build.

.. list-table::
   :header-rows: 1
   :widths: 9 18 9 13 51

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x53514231
     - Block identifier.
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ENABLE (RW). [1] ABORT, [2] EVQ_RESTART and [3] SOFT_RESET act
       when written as 1 and read as 0.
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [0] BUSY, [1] HALTED, [2] EVQ_STOPPED, [3] EVQ_OVERFLOW, [4]
       FRAME_OPEN, [5] SOFT_RESET.
   * - 0x00C
     - ``INT_STATUS``
     - W1C
     - 0
     - [0] FRAME, [1] ERROR, [2] EVQ_OVERFLOW, [3] EVQ_FAULT.
   * - 0x010
     - ``INT_ENABLE``
     - RW
     - 0
     - [3:0] enables, one per ``INT_STATUS`` bit.
   * - 0x014
     - ``JOB_BASE``
     - RW
     - 0
     - [31:5] ring base address. [4:0] read as 0.
   * - 0x018
     - ``JOB_SIZE``
     - RW
     - 0
     - [8:0] ring slots, 2 to 256.
   * - 0x01C
     - ``JOB_PROD``
     - RW
     - 0
     - [7:0] producer index, written by you, below ``JOB_SIZE``.
   * - 0x020
     - ``JOB_CONS``
     - RO
     - 0
     - [7:0] consumer index.
   * - 0x024
     - ``JOB_FETCH``
     - RO
     - 0
     - [7:0] fetch index.
   * - 0x028
     - ``EVQ_BASE``
     - RW
     - 0
     - [31:4] event queue base address. [3:0] read as 0.
   * - 0x02C
     - ``EVQ_SIZE``
     - RW
     - 0
     - [12:0] queue slots, 2 to 4,096.
   * - 0x030
     - ``EVQ_PROD``
     - RO
     - 0
     - [11:0] slot that the next event goes to.
   * - 0x034
     - ``FRAME_THRESH``
     - RW
     - 0
     - [15:0] events per frame interrupt. 0 disables the count.
   * - 0x038
     - ``FRAME_COUNT``
     - RO
     - 0
     - [15:0] events left until the frame interrupt.
   * - 0x03C
     - ``COAL_TIMEOUT``
     - RW
     - 0
     - [31:0] coalescing timeout in cycles. 0 disables it.
   * - 0x040
     - ``RETRY``
     - RW
     - 64
     - [15:0] cycles between reads of a slot that was found valid, 1 to
       65,535.
   * - 0x044
     - ``WT_BASE``
     - RW
     - 0
     - [31:0] weight base address. Keep it 16-byte aligned.
   * - 0x048
     - ``CAND_THRESH``
     - RW
     - 0
     - [15:0] signed candidate threshold.
   * - 0x04C
     - ``LAST_ERROR``
     - RW
     - 0
     - [7:0] job index, [10:8] client, [13:12] AXI response, [31] set. Any
       write clears the register.
   * - 0x050
     - ``DBG_ADDR``
     - RW
     - 0
     - [15] bank, [14:0] physical word (``line*8 + sub-bank``).
   * - 0x054
     - ``DBG_DATA``
     - RW
     - undefined
     - Scratchpad word at ``DBG_ADDR``.
   * - 0x058
     - ``BUILD``
     - RO
     - 0x10000810
     - [7:0] ``LANES``, [15:8] ``VEC_WORDS``, [31:16] ``SPAD_DEPTH``.
   * - 0x080
     - ``PERF_TOTAL``
     - RO
     - 0
     - Cycles of the last job.
   * - 0x084
     - ``PERF_ISSUE``
     - RO
     - 0
     - Issue cycles of the last job.
   * - 0x088
     - ``PERF_STALL_WEIGHT``
     - RO
     - 0
     - Stall cycles waiting on weights.
   * - 0x08C
     - ``PERF_STALL_INPUT``
     - RO
     - 0
     - Stall cycles waiting on input words or luma rows.
   * - 0x090
     - ``PERF_STALL_CREDIT``
     - RO
     - 0
     - Stall cycles waiting on post-processing room.
   * - 0x094
     - ``PERF_STALL_BANK``
     - RO
     - 0
     - Cycles in which the next layer waits for its source bank.
   * - 0x098
     - ``PERF_MAX_GAP``
     - RO
     - 0
     - Largest layer-to-layer gap of the last job.
   * - 0x09C
     - ``PERF_LAYERS``
     - RO
     - 0
     - Layers of the last job whose writes completed.
   * - 0x100 + 4i
     - ``PERF_LAYER[i]``
     - RO
     - 0
     - Cycles of the layer at table index ``i`` (0 to 63) in the last job.
   * - 0x1000 + 16e + 4w
     - opcode window
     - RW
     - undefined
     - Word ``w`` (0 to 3) of opcode entry ``e`` (0 to 63), entry bits
       ``32w+31 .. 32w``.
   * - 0x2000 + 4i
     - threshold window
     - RW
     - undefined
     - Threshold entry ``i`` (0 to 2,047). [15:0] signed threshold or bias,
       [16] flip.

``BUILD`` reads 0x10000808 at 8 lanes, 0x10000820 at 32 lanes, 0x10000410
with 128-bit vectors and 0x04000810 with the quarter-depth scratchpad.

The ``CTRL`` bits act as follows:

* ENABLE lets the block fetch descriptors and start jobs. Clearing it stops
  both, and a job that is already running completes.
* ABORT ends the running job (see `Abort and halt`_).
* EVQ_RESTART restarts a stopped event writer at slot 0. It has no effect
  unless ``STATUS.EVQ_STOPPED`` is set.
* SOFT_RESET starts a soft reset. It takes precedence over the other bits of
  the same write.

Every accepted write to ``CTRL`` writes ENABLE, so write ``ENABLE | ABORT`` to abort a
job and leave the block enabled.

The ``STATUS`` bits mean:

* BUSY is set from the cycle a job is accepted until its event is handed to
  the event writer.
* HALTED is set after a job ends on an AXI error and stays set until you
  write ABORT.
* EVQ_STOPPED is set while the event writer is stopped after an AXI error.
* EVQ_OVERFLOW is set while the event writer waits on a slot that it found
  valid.
* FRAME_OPEN is set while a frame is open for candidates.
* SOFT_RESET is set from the write of ``CTRL.SOFT_RESET`` until the soft
  reset pulse clears it.

In ``LAST_ERROR`` the client is 1 (event slot read) or 4 (event write), and
the job index is that of the event at the head of the event writer. Only
errors on the event path write this register, because a job's own errors are
reported in its event.

Refused writes
~~~~~~~~~~~~~~

The block checks every write to the registers below against the rule of the
register. A write that breaks the rule completes with SLVERR, and the
register keeps its value, so no value that you program by mistake can hang
the block, start a job from a stale ring slot or send an event outside the
queue. The value checked is that of the field, so a ``JOB_SIZE`` write of
0x10003 is a write of 3.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Register
     - The write is refused when
   * - ``CTRL``
     - The value sets ENABLE and not SOFT_RESET while ``JOB_SIZE`` or
       ``EVQ_SIZE`` is below 2. Both reset to 0, so you must program the ring
       and the queue before you enable the block. A refused write also drops
       its ABORT and EVQ_RESTART bits.
   * - ``JOB_BASE``
     - ENABLE or ``STATUS.BUSY`` is set, or ``JOB_FETCH`` or ``JOB_CONS``
       differs from ``JOB_PROD``.
   * - ``JOB_SIZE``
     - The ``JOB_BASE`` condition holds, or the value is below 2, above 256
       or not above ``JOB_PROD``.
   * - ``JOB_PROD``
     - The value is not below ``JOB_SIZE``, or the write posts more jobs than
       the ring has free slots. A write of ``new`` over ``old`` posts
       ``(new - old) mod JOB_SIZE`` jobs, and the ring has
       ``JOB_SIZE - 1 - ((old - JOB_CONS) mod JOB_SIZE)`` free slots. A write
       of the value that the register holds posts none and is kept. Every
       write is refused while ``JOB_SIZE`` holds its reset value of 0.
   * - ``EVQ_BASE``
     - ``STATUS.EVQ_STOPPED`` is clear, and ENABLE or BUSY is set or an event
       that a job has handed over is not yet written.
   * - ``EVQ_SIZE``
     - The ``EVQ_BASE`` condition holds, the value is below 2 or above 4,096,
       or ``STATUS.EVQ_STOPPED`` is clear and the value is not above
       ``EVQ_PROD``.
   * - ``RETRY``
     - The value is 0.
   * - ``WT_BASE``, ``CAND_THRESH``
     - ``STATUS.BUSY`` is set.

A ring cannot be made smaller than its indices, because they keep their
values. To shrink it, use a soft reset first, which sets them to 0.

Opcode and threshold tables
---------------------------

The opcode table holds 64 entries of 128 bits. Every bit you write is stored
and read back, including reserved bits, which the block ignores. Because the
table is a single-port RAM, the block writes one 32-bit word by reading the
entry, merging the word and writing the entry back. The threshold table holds
2,048 entries of 17 bits. Both tables can be accessed while a job runs.

Opcode entry
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Bits
     - Field
     - Values
   * - [3:0]
     - opcode
     - 1 CONV_PLANE8, 2 CONV_BIN, 3 SCORE. Other values are rejected.
   * - [6:4]
     - k
     - Kernel size 1, 3 or 5.
   * - [8:7]
     - s
     - Stride 1 or 2.
   * - [10:9]
     - pool
     - 0 for none, 2 for 2x2 OR pooling.
   * - [19:11]
     - cin
     - Input channels. Ignored for CONV_PLANE8.
   * - [28:20]
     - cout
     - Output channels.
   * - [29]
     - src
     - Source bank, 0 for A and 1 for B. Ignored for CONV_PLANE8.
   * - [30]
     - dst
     - Destination bank.
   * - [51:32]
     - wt
     - Weight offset from ``WT_BASE`` in 32-byte units.
   * - [63:52]
     - thr
     - Threshold table index of channel 0.
   * - [64]
     - cand
     - SCORE only. Feed the scores to the candidate emitter.
   * - [65]
     - last
     - Last layer of the network.
   * - [31], [127:66]
     - reserved
     - Ignored.

As an example, ``CONV_PLANE8 k=5 s=2 pool=2 cout=32 wt=0 thr=0 dst=A`` is
the four words 0x02000551, 0x00000000, 0x00000000 and 0x00000000 in window
order.

Supported layers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Opcode
     - Supported shapes
   * - CONV_PLANE8
     - k 3 or 5, s 1 or 2, pool 0 or 2, cout 32 to 256 in steps of 32. Only
       as the first layer of a job.
   * - CONV_BIN
     - k 1, 3 or 5, s 1 or 2, pool 0 or 2, cin and cout 32 to 256 in steps of
       32, ``k*k*cin <= 2304``.
   * - SCORE
     - k 1 or 3, s 1, pool 0, cin 32 to 256 in steps of 32,
       ``k*k*cin <= 2304``, cout 1 to ``min(LANES, 16)``, last set.

Layer checks
~~~~~~~~~~~~

Each entry is checked before its layer starts, while the layer before it
runs. The checks are made in the order of the table below, and the first one
that fails is reported as the reason of a layer-rejected event with the
entry's table index. Every layer before the rejected one completes and writes
its map. A rejected layer writes nothing.

.. list-table::
   :header-rows: 1
   :widths: 6 24 70

   * - Code
     - Reason
     - Rejected when
   * - 1
     - OPCODE
     - The opcode is not 1, 2 or 3.
   * - 2
     - KERNEL
     - k is not in the opcode's set (3 or 5 for CONV_PLANE8, 1, 3 or 5 for
       CONV_BIN, 1 or 3 for SCORE).
   * - 3
     - STRIDE
     - s is not 1 or 2, or SCORE has s other than 1.
   * - 4
     - POOL
     - pool is not 0 or 2, or SCORE has pool other than 0.
   * - 5
     - CIN
     - CONV_BIN or SCORE with cin not in 32 to 256 in steps of 32.
   * - 6
     - COUT
     - cout not in 32 to 256 in steps of 32 (CONV_PLANE8, CONV_BIN), or not
       in 1 to ``min(LANES, 16)`` (SCORE).
   * - 7
     - WINDOW
     - CONV_BIN or SCORE with ``k*k*cin > 2304``.
   * - 8
     - WBUF_ROWS
     - A channel group needs more weight rows than a weight buffer half
       holds (``4096/VEC_BITS``). The window limit keeps every supported
       build clear of this check.
   * - 9
     - PLANE_NOT_FIRST
     - CONV_PLANE8 is not the first layer of the job.
   * - 10
     - SCORE_NOT_LAST
     - SCORE without last.
   * - 11
     - SRC_EQ_DST
     - CONV_BIN or SCORE with src equal to dst.
   * - 12
     - SRC_CHAIN
     - Not the first layer, and src differs from the previous layer's dst.
   * - 13
     - CIN_CHAIN
     - Not the first layer, and cin differs from the previous layer's cout.
   * - 14
     - THR_RANGE
     - ``thr + cout > 2048``.
   * - 15
     - NO_LAST
     - The entry is at index 63 and last is clear.
   * - 16
     - EMPTY_MAP
     - The output width or height is 0.
   * - 17
     - BANK_FIT
     - The output map does not fit one bank, ``out_h * P > 8 * SPAD_DEPTH``
       with the pitch ``P`` of the output map.

The pitch of a layer's output depends on the kernel of the next entry, so the
bank-fit check of an entry reads the raw k field of the entry after it (1
when the entry itself has last set), whatever the other fields of that entry
hold. An entry is always checked before the entry after it, so its own
bank-fit failure is reported even when the next entry is invalid too.

Job descriptor
--------------

A descriptor is 32 bytes at ``JOB_BASE + 32*index``, eight little-endian
words. Reserved bits are ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 12 20 58

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [31:0]
     - frame_base
     - Byte address of luma pixel (0, 0). Any alignment.
   * - 1
     - [15:0]
     - width
     - Input width in pixels, 1 to 640.
   * - 1
     - [31:16]
     - height
     - Input height in pixels, 1 to 1,023.
   * - 2
     - [31:0]
     - line_stride
     - Bytes from one luma row to the next.
   * - 3
     - [7:0]
     - table_start
     - Table index of the first layer, 0 to 63.
   * - 3
     - [15:8]
     - scale
     - Scale id, copied into candidate records.
   * - 3
     - [16]
     - frame_start
     - First job of a frame.
   * - 4
     - [31:0]
     - cand_base
     - Candidate buffer base, 64-byte aligned.
   * - 5 to 7
     - 
     - reserved
     - 

Luma pixel (x, y) is the byte at ``frame_base + y*line_stride + x``. When the
first layer is CONV_BIN or SCORE, width and height give the size of the map
that you placed in its source bank, and frame_base and line_stride are not
used.

The descriptor is checked when it is read, in this order, and the first
failing check is reported as the fault code of a job-error event:

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Fault
     - Name
     - Failing condition
   * - 1
     - WIDTH
     - width is 0 or above 640.
   * - 2
     - HEIGHT
     - height is 0 or above 1,023.
   * - 3
     - TABLE_START
     - table_start is above 63.
   * - 4
     - CAND_ALIGN
     - cand_base is not a multiple of 64.

The checks apply to every descriptor, whether or not frame_start is set. A
job reports at most one error. A descriptor read error comes first, then a
failed check, then a closed frame (see `Candidates and frames`_).

Job ring
--------

The ring has ``JOB_SIZE`` slots. ``JOB_PROD``, ``JOB_FETCH`` and
``JOB_CONS`` are slot indices that wrap from ``JOB_SIZE - 1`` to 0. No job is
waiting when ``JOB_FETCH`` equals ``JOB_PROD``. At most ``JOB_SIZE - 1`` jobs
are outstanding, because a ``JOB_PROD`` write that would post more is refused
(see `Refused writes`_). Read ``JOB_CONS`` before you post, so that you know
which slots are free.

* While ENABLE is set and ``JOB_FETCH`` differs from ``JOB_PROD``, the block
  reads the descriptor at ``JOB_FETCH`` and advances ``JOB_FETCH`` when it
  requests the read. It holds at most one fetched descriptor that has not yet
  started, so ``JOB_FETCH`` is at most two slots ahead of ``JOB_CONS``.
* No descriptor is read before you have written ``JOB_PROD`` past it. The
  descriptor must be in memory before you write ``JOB_PROD``.
* A job starts when the block is enabled, no job runs, ``HALTED`` is clear,
  no soft reset is pending and the event writer's queue has room for its
  event.
* Every accepted job hands exactly one event to the event writer.
  ``JOB_CONS`` advances by one at that handover. You can reuse the slot once
  ``JOB_CONS`` has passed it.
* ``JOB_BASE`` and ``JOB_SIZE`` may be changed only while the block is
  disabled and idle with an empty ring, which means that ENABLE and BUSY are
  clear and ``JOB_FETCH`` and ``JOB_CONS`` equal ``JOB_PROD``. A new size
  must be above ``JOB_PROD``. Reset and soft reset set the three indices
  to 0.

A descriptor read that fails (SLVERR or DECERR) is held until that job would
start. It then ends the job with a job-error event and halts the block. A
descriptor that fails its checks ends its job with a job-error event, and the
next job follows without a halt.

Event queue
-----------

Event entry
~~~~~~~~~~~

An event entry is one 32-bit word. Slot ``i`` is at ``EVQ_BASE + 4*i``.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - [31]
     - valid
     - Written as 1 by the block, cleared by you.
   * - [30]
     - wrap
     - 1 in the last slot of the queue (``EVQ_SIZE - 1``), else 0.
   * - [29:28]
     - type
     - 0 job done, 1 job error, 2 job aborted, 3 layer rejected.
   * - [27:20]
     - index
     - Ring slot of the job's descriptor.
   * - [19:0]
     - payload
     - By type, as below. Bits not listed are 0.

.. list-table:: Event payloads
   :header-rows: 1
   :widths: 18 14 68

   * - Type
     - Bits
     - Field
   * - job done
     - [10:0]
     - Candidate count of the frame after this job, 0 to 1,024.
   * - job done
     - [11]
     - Truncation flag of the frame.
   * - job error
     - [3:0]
     - Source: 0 descriptor read, 1 luma read, 2 weight read, 3 candidate
       write, 4 descriptor check, 5 frame closed.
   * - job error
     - [5:4]
     - AXI response (1 EXOKAY, 2 SLVERR, 3 DECERR) for sources 0 to 3,
       else 0.
   * - job error
     - [11:8]
     - Descriptor fault code for source 4, else 0.
   * - job aborted
     - 
     - No payload.
   * - layer rejected
     - [5:0]
     - Table index of the rejected entry.
   * - layer rejected
     - [12:8]
     - Reject reason code.

Event writer
~~~~~~~~~~~~

Events wait in a queue of eight in the block and are written in the order in
which jobs handed them over. For the event at the head, the writer reads the
beat that holds slot ``EVQ_PROD``.

* If the slot's valid bit is clear, the writer writes the entry. After the
  OKAY write response it advances ``EVQ_PROD``, which wraps from
  ``EVQ_SIZE - 1`` to 0.
* If the valid bit is set, the queue is full. The writer sets
  ``STATUS.EVQ_OVERFLOW`` and ``INT_STATUS.EVQ_OVERFLOW``, waits ``RETRY``
  cycles and reads the slot again. It keeps the event, so no event is lost
  or written twice, and clears ``STATUS.EVQ_OVERFLOW`` once it finds the slot
  clear. Every read that finds the slot valid sets
  ``INT_STATUS.EVQ_OVERFLOW`` again, so a bit that you clear while the queue
  is still full returns at the next retry.
* If the slot read or the event write gets an error response, the writer
  stops with the event kept at its head. It sets ``STATUS.EVQ_STOPPED``,
  ``INT_STATUS.EVQ_FAULT`` and ``LAST_ERROR``. To recover, clear the valid
  bit of every slot (you may also move or resize the queue) and write
  ``CTRL.EVQ_RESTART``. ``EVQ_PROD`` becomes 0 and the writer writes the kept
  event to slot 0 first.

You only ever clear valid bits, so a slot that the writer has read as clear
stays clear until the writer fills it. While the writer waits or is stopped,
jobs keep running until its queue of eight is full, and then no new job
starts.

Frame interrupt and coalescing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every event written counts, whatever its type. At the OKAY write response of
an event, ``FRAME_COUNT`` decrements when ``FRAME_THRESH`` is not 0. When it
reaches 0, ``INT_STATUS.FRAME`` is set and ``FRAME_COUNT`` reloads from
``FRAME_THRESH``. Writing ``FRAME_THRESH`` also loads ``FRAME_COUNT`` and
stops the coalescing timer.

The coalescing timer starts at the write response of the first event after
the last reload (or after reset) and is not restarted by later events. When
``COAL_TIMEOUT`` is not 0 and the timer reaches it, ``INT_STATUS.FRAME`` is
set, ``FRAME_COUNT`` reloads and the timer stops. A reload by the count also
stops the timer. A test should allow two cycles of slack on the timeout.
While the writer waits on a full queue, the timer keeps running and can fire.
The waiting event is counted only when it is written.

A job-error or layer-rejected event sets ``INT_STATUS.ERROR`` when it is
handed to the event writer, without waiting for the write.

Candidates and frames
---------------------

A SCORE layer with cand set emits a candidate for every output cell whose
channel 0 score is strictly above ``CAND_THRESH`` (signed). Candidates are
emitted in raster order of the score map. Record ``n`` of a frame is written
at ``cand_base + 64*n`` as one 4-beat burst.

.. list-table:: Candidate record
   :header-rows: 1
   :widths: 14 14 72

   * - Word
     - Bits
     - Content
   * - 0
     - [15:0]
     - x of the cell in the score map.
   * - 0
     - [31:16]
     - y of the cell.
   * - 1
     - [7:0]
     - scale id from the descriptor.
   * - 1
     - [15:8]
     - cout of the SCORE layer.
   * - 1
     - [31:16]
     - 0.
   * - 2 + i (i = 0 to 7)
     - [15:0]
     - Score of channel ``2i``, 0 for channels at or above cout.
   * - 2 + i
     - [31:16]
     - Score of channel ``2i+1``, 0 for channels at or above cout.
   * - 10 to 15
     - 
     - 0.

The candidate count, write address and truncation flag belong to the frame,
which can span several jobs (one per scale):

* A job with frame_start set opens a frame. The count and the truncation flag
  become 0 and the write address becomes its cand_base.
* A job without frame_start appends to the open frame, and its cand_base is
  not used.
* A job without frame_start while no frame is open ends with a job-error
  event (source 5) and writes nothing. It does not halt the block.
* The frame is closed by reset, by soft reset, by a descriptor with
  frame_start set that fails its checks, and by a descriptor read error.
* At most 1,024 candidates are written per frame. Later candidates of the
  frame are dropped and set the truncation flag.

The count, address and truncation flag are saved at the start of every job,
after a frame start has taken effect. A job that ends abnormally (error,
rejection or abort) restores them, so its candidates are not counted and the
next job of the frame writes over any record it left. The frame stays open.

Every candidate write of a job has its write response before the job's event
is handed over, so the records are in memory when you see the event.

Data layouts
------------

Activation maps
~~~~~~~~~~~~~~~

A binary activation bit of 1 means +1 and 0 means -1. A map of ``C``
channels, width ``W`` and height ``H`` has ``G = C/32`` words per pixel and
starts at linear word 0 of its bank. Channel ``c`` of pixel (x, y) is bit
``c mod 32`` of linear word ``L = y*P + x*G + c/32``.

The row pitch ``P`` is the smallest value not below ``W*G`` with
``P mod 8 = (k*G) mod 8``, where ``k`` is the kernel of the layer that reads
the map, or 1 when no layer reads it.

Linear word ``L`` of pixel column ``x`` is stored at line ``L/8`` of
sub-bank ``L mod 8`` when ``G`` is below 8. When ``G`` is 8 the sub-bank is
``(L + x) mod 8``. This rotation spreads the group updates of one pixel over
different sub-banks, because every pixel otherwise starts on sub-bank 0. The
physical word address is ``line*8 + sub-bank``, which is what the debug
window uses. Words of the bank outside the map are not written.

Every output word of a CONV_PLANE8 or CONV_BIN layer is written in full,
because its cout is a multiple of 32.

When the first layer of a job is CONV_BIN or SCORE, you place its input map
in its source bank through the debug window by the same rule, with the
descriptor's width and height, ``G = cin/32`` and the layer's own kernel.

A CONV_PLANE8 layer uses its other bank as a ring of luma rows, so the
contents of that bank are undefined after the layer.

Score maps
~~~~~~~~~~

A SCORE layer writes its scores to its destination bank with
``G = ceil(cout/2)`` words per cell. Word ``y*P + x*G + i`` holds the score
of channel ``2i`` in bits [15:0] and channel ``2i+1`` in bits [31:16]. The
upper half of the last word is 0 when cout is odd. The pitch and sub-bank
rules are those of activation maps with ``k = 1``.

Weights
~~~~~~~

A layer's weights start at ``WT_BASE + 32*wt`` and are stored group by
group. Group ``g`` holds output channels ``g*LANES`` to ``g*LANES + LANES-1``
and takes ``R * LANES * VEC_BITS/8`` bytes, where ``R`` is its number of
chunk rows. Inside a group, lane ``l`` of chunk row ``r`` is the
``VEC_BITS/8`` bytes at offset ``(r*LANES + l) * VEC_BITS/8``. Bit ``i`` of
a lane row is bit ``i mod 8`` of byte ``i/8``. Lanes past cout in the last
group must be 0.

For CONV_BIN and SCORE, the window of a pixel is flattened into words
``j = (dy*k + dx)*G + g`` for ``dy, dx`` from 0 to ``k-1`` and ``g`` from 0
to ``G-1``. Chunk row ``r`` holds words ``r*VEC_WORDS`` to
``r*VEC_WORDS + VEC_WORDS - 1``, and bit ``32w + b`` of the row is the
weight of tap (dy, dx) and input channel ``32g + b`` for flattened word
``j = r*VEC_WORDS + w``. A group has ``R = ceil(k*k*G / VEC_WORDS)`` rows,
and bits past the window in the last row are ignored.

For CONV_PLANE8 a group has one row. Each 32-bit segment of a lane holds the
channel's ``k*k`` weights, tap ``t = dy*k + dx`` at bit ``t``, and the same
32 bits are repeated in every segment. Bits from ``k*k`` to 31 are ignored.

A weight bit of 1 means +1 and 0 means -1. For example, a 3x3, 256-channel
group in the default build is 9 rows of 16 lanes of 32 bytes, which is 288
beats.

Arithmetic
----------

Output size
~~~~~~~~~~~

Every convolution pads by ``(k-1)/2`` on each side. For an input of width
``W`` and height ``H``, the convolution output is ``ceil(W/s)`` by
``ceil(H/s)``, and output pixel (ox, oy) has its window centred on input
pixel ``(s*ox, s*oy)``. With pooling, the output is ``floor(ceil(W/s)/2)``
by ``floor(ceil(H/s)/2)``, and a last odd row or column of the convolution
output is dropped.

Binary layers
~~~~~~~~~~~~~

The sum of output channel ``o`` at a pixel is the sum of ``a*w`` over every
tap of the window that lies inside the input and every input channel, with
``a`` and ``w`` in {+1, -1}. Taps outside the input contribute 0, so the sum
equals a convolution of the +1/-1 map with zero padding. Its magnitude never
exceeds 2,304.

Plane layers
~~~~~~~~~~~~

A CONV_PLANE8 layer computes the sum of ``p*w`` over the window taps, where
``p`` is the unsigned luma value and ``w`` is +1 or -1. Taps outside the
frame read as luma 0. The result is exact, and its magnitude never exceeds
``25*255``.

Thresholds
~~~~~~~~~~

Channel ``o`` of a CONV_PLANE8 or CONV_BIN layer uses threshold entry
``thr + o`` with its signed 16-bit threshold ``T`` and flip bit. The output
bit is 1 when ``sum >= T`` with flip clear, and when ``sum <= T`` with flip
set. A sum equal to its threshold gives 1 either way. Flip serves channels
whose batch-norm gamma is negative.

Pooling
~~~~~~~

Pooled pixel (px, py) is the OR of the thresholded bits of convolution
pixels ``(2px + a, 2py + b)`` for ``a, b`` in {0, 1}, which is 2x2 max
pooling of +1/-1 values.

SCORE
~~~~~

Channel ``o`` of a SCORE layer uses the 16-bit field of threshold entry
``thr + o`` as a signed bias, and its flip bit is ignored. The score is
``sum + bias`` saturated to the range -32,768 to 32,767.

Debug window
------------

``DBG_ADDR`` and ``DBG_DATA`` give word access to both scratchpad banks by
physical address (see `Activation maps`_). Each read or write of
``DBG_DATA`` accesses the word at ``DBG_ADDR`` and then increments
``DBG_ADDR``, which wraps from 0xFFFF to 0. The window works only while
``STATUS.BUSY`` is clear. An access while a job runs, or to a line at or
above ``SPAD_DEPTH`` (quarter-depth build), completes with SLVERR, does not
touch the scratchpad and does not increment ``DBG_ADDR``. The window also
works while the block is halted, so you can inspect the maps of a failed
job.

To use the window between jobs, clear ENABLE and wait until BUSY is clear,
because a job can otherwise start at any time.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Condition
     - Effect
   * - SLVERR or DECERR on a luma read, a weight read or a candidate write
     - The job ends through teardown with a job-error event (source and
       response of the first failing burst). The block halts.
   * - SLVERR or DECERR on a descriptor read
     - When the job would start, a job-error event (source 0). The frame is
       closed and the block halts.
   * - Descriptor fails its checks
     - Job-error event (source 4, fault code). The frame is closed if the
       descriptor had frame_start set. The next job follows.
   * - Job without frame_start while no frame is open
     - Job-error event (source 5). The next job follows.
   * - Layer rejected
     - Earlier layers complete, then teardown and a layer-rejected event.
       The next job follows.
   * - Error response on an event slot read or event write
     - The writer stops with the event kept, ``INT_STATUS.EVQ_FAULT`` and
       ``LAST_ERROR`` are set. Jobs continue until the writer's queue is
       full.
   * - Event queue full
     - Overflow status and interrupt, retry after ``RETRY`` cycles, no loss.
   * - More than 1,024 candidates in a frame
     - Later records are dropped, the truncation flag is set.
   * - Register access to an unmapped address
     - SLVERR.
   * - Register write that breaks the rule of its register
     - SLVERR, and the register keeps its value (see `Refused writes`_).
   * - Debug window access while busy or past ``SPAD_DEPTH``
     - SLVERR.

After a read burst's first non-OKAY beat, the remaining beats of that burst
are discarded. A halt blocks only the start of the next job. Descriptor
prefetch and event writing go on.

Teardown
~~~~~~~~

Every abnormal end of a job (AXI error, rejected layer, abort) takes the same
path. The block stops issuing work, lets the pipeline drain, discards the
job's outstanding luma and weight read data up to the last beat of each
burst, completes every candidate write whose address was issued and drops
the others, restores the frame's candidate state, and then hands over the
event. Descriptor, slot and event transfers are not part of a job and
complete normally. After teardown no AXI burst of the job is outstanding, and
the next job starts from a clean state.

Abort and halt
--------------

You request an abort by writing 1 to ``CTRL.ABORT``. Its effect depends on
the state of the block in the cycle in which the write takes effect.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - State
     - Effect
   * - A job runs normally
     - Teardown, then a job-aborted event. ``JOB_CONS`` moves past the job.
       The next job starts if ENABLE is set.
   * - A job is ending for another reason (teardown after an AXI error or a
       rejection, a descriptor or frame error, or the handover of its event)
     - Absorbed. The job posts only its own event. After an AXI error the
       block halts.
   * - A job is in teardown after an earlier abort
     - Absorbed. One job-aborted event. An error response that one of the
       job's luma, weight or candidate transfers receives during this
       teardown is discarded with the transfer, so the block does not halt.
   * - Halted after an AXI error
     - Clears ``HALTED``. The failed job's event is already posted. The next
       job starts if ENABLE is set.
   * - Idle
     - Nothing.

Because a new job can start as soon as the previous one has handed over its
event, an abort that you write as a job completes either finds no job or
aborts the next job. Read the events to see which. To clear a halt, write
``ENABLE | ABORT`` after you have seen ``HALTED`` set, because an abort
written during the error's own teardown is absorbed.

Soft reset
----------

Writing 1 to ``CTRL.SOFT_RESET`` resets the block while its memory port stays
live:

1. The write completes with OKAY and ``STATUS.SOFT_RESET`` is set. The
   running job is torn down, no new job starts, and the memory port accepts
   no new request but finishes every burst that it has issued.
2. Once no job runs and no AXI burst is outstanding or partly sent, the
   register port drains. It starts no new access, but it still takes the
   write address or write data that completes a write whose other half it
   has already taken. Every access in progress completes, and its response
   must be taken. Then a four-cycle pulse resets every unit, including the
   registers. During the pulse the AXI4-Lite ready signals are low and the
   memory port drives no valid.
3. After the pulse, every register has its reset value and the frame is
   closed. The opcode table, the threshold table and the scratchpad keep
   their contents.

An access is in progress from the cycle in which the port takes its address
or data until its response is taken. Accesses are handled as usual until the
drain begins. An access that has not started by then is taken from the first
cycle after the pulse, so it acts on the reset values. A write made while
``STATUS.SOFT_RESET`` is set can therefore take effect before the pulse,
which then undoes it, or after the pulse. Wait for ``STATUS.SOFT_RESET`` to
clear before you reprogram the registers.

Events that were waiting in the block, including the event of the job that
was running, are lost. An event write that was already issued completes, so
the queue holds only whole entries. Reprogram the registers before you set
ENABLE again.

A ``DBG_DATA`` read that gets no answer from the scratchpad within 8 cycles
completes with SLVERR and does not increment ``DBG_ADDR``. The host port
does this so that no read can hold the register port.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - Host table write and core read of the table
     - The core goes first and the host access waits. A host write and a
       core read of the same entry may meet in either order, so you must not
       change an entry or threshold that a posted job uses. A write to an
       entry that no posted job uses can be made while a job runs and does
       not affect it.
   * - Abort and the handover of a completion event in the same cycle
     - The handover wins and the abort finds no job running.
   * - Abort during an error or rejection teardown
     - Absorbed (see `Abort and halt`_).
   * - Abort and an error response to the running job's traffic within a
       cycle of each other
     - The order is free. Either the job posts a job-error event and the
       block halts, or it posts a job-aborted event and the error is
       discarded. Read the event to see which.
   * - ``JOB_PROD`` write and a fetch decision in the same cycle
     - The fetch uses the old value. The new descriptor is fetched in a
       later cycle, so no posted descriptor is missed.
   * - ``JOB_PROD`` write in the cycle in which a job is accepted
     - The check does not read job acceptance, so the outcome does not
       depend on the job.
   * - ``JOB_PROD`` write as ``JOB_CONS`` advances
     - The write is checked against the ``JOB_CONS`` of the cycle before it
       takes effect. ``JOB_CONS`` advances in the cycle after a job hands over
       its event, so a write in the cycle of the handover or in the next
       cycle is checked against the old ``JOB_CONS``. If it needs the slot
       that the handover frees, it is refused and you can write it again.
       From the second cycle after the handover the new ``JOB_CONS`` is used.
   * - ``CTRL.ENABLE`` write and a change of ``JOB_SIZE`` or ``EVQ_SIZE``
     - The check reads only the two sizes, which only your writes and a soft
       reset change. Register accesses run one at a time and a soft reset
       pulse waits for the access in progress, so the write sees the sizes of
       the writes that completed before it.
   * - ``WT_BASE`` or ``CAND_THRESH`` write as a job is accepted or as BUSY
       changes
     - The write is checked against BUSY and job acceptance one cycle before
       it takes effect. A write in the cycle in which a job is accepted is
       stored, and that job uses the old ``WT_BASE`` and the new
       ``CAND_THRESH``. A write in the next cycle, or in the cycle in which
       BUSY clears, is refused. The order is free, so clear ENABLE and wait
       for BUSY to clear before you write them.
   * - ``JOB_BASE``, ``JOB_SIZE``, ``EVQ_BASE`` or ``EVQ_SIZE`` write as the
       state that its rule reads changes
     - The write is checked against the state one cycle before it takes
       effect. A write in the cycle in which the state comes to meet the rule
       (BUSY clears, the event writer stops or writes its last waiting event)
       is refused. Once the rule is met, only your own register writes can
       break it, so a write is never stored while its rule is broken.
   * - Debug window access while a job runs
     - SLVERR. An access in the cycle in which a job is accepted either
       completes normally or gets SLVERR, and the order is free.
   * - You clear a valid bit while the writer reads that slot
     - A slot read as clear stays clear, because you only clear. A slot read
       as valid is read again after ``RETRY`` cycles.
   * - Register write and hardware update of the same register in one cycle
     - Hardware updates of status and interrupt bits win over a W1C write,
       so an interrupt raised in that cycle stays set. A hardware capture of
       ``LAST_ERROR`` wins over a clearing write. A ``FRAME_THRESH`` write
       wins over a decrement or reload of ``FRAME_COUNT``.
   * - Clearing ENABLE as a job is accepted
     - The job may start. Wait for BUSY to clear.
   * - Clearing ENABLE with a descriptor already fetched
     - The descriptor is kept, and its job starts when you set ENABLE again.
   * - Abort while the event writer is stopped
     - The teardown completes and the job-aborted event waits in the block
       behind the others until you restart the queue.
   * - Register read and write in progress together
     - Either order.
   * - ``CTRL.SOFT_RESET`` together with other ``CTRL`` bits
     - The soft reset takes precedence.
   * - Soft reset while AXI bursts are outstanding
     - The bursts complete before the reset pulse (see `Soft reset`_).
   * - Soft reset and a register access in progress
     - The access completes before the reset pulse, including a write of
       which only one half has been taken (see `Soft reset`_).
   * - ``CTRL.EVQ_RESTART`` and the stop of the event writer
     - A restart acts only on a stopped writer, so write it after you have
       read ``STATUS.EVQ_STOPPED`` set.
   * - ``CTRL.EVQ_RESTART`` while events wait in the block
     - The kept event goes to slot 0 and the events behind it follow in
       handover order. None is lost or written twice.

Performance counters
--------------------

The counters describe the last job. They clear when a job is accepted, count
while it runs, and hold from its event handover until the next job is
accepted. Each is 32 bits.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Counter
     - Counts
   * - ``PERF_TOTAL``
     - Cycles from the job's acceptance to its event handover.
   * - ``PERF_ISSUE``
     - Cycles in which one vector was issued to the array.
   * - ``PERF_STALL_WEIGHT``, ``PERF_STALL_INPUT``, ``PERF_STALL_CREDIT``
     - Cycles in which a layer has vectors left to issue and none is
       issued, charged to the first blocking cause in the order weight,
       input, credit. Weight means the group's weights are not loaded,
       input that the input words or luma rows are not ready, credit that
       post-processing has no room.
   * - ``PERF_STALL_BANK``
     - Cycles in which the next layer of the job has been decoded and
       accepted but cannot start, because the previous layer still writes
       its source bank. They run from the cycle after the previous layer's
       last vector until the cycle in which its last write is committed.
       A CONV_PLANE8 layer reads no bank and adds nothing.
   * - ``PERF_MAX_GAP``
     - The largest number of cycles between the last vector of a layer and
       the first vector of the next layer of the job (1 when they are
       back to back). 0 for a job with one layer.
   * - ``PERF_LAYERS``
     - Layers whose writes completed.
   * - ``PERF_LAYER[i]``
     - Cycles from the start of the layer at table index ``i`` to the
       completion of its last write. 0 for entries that did not complete in
       the job.

Performance targets
~~~~~~~~~~~~~~~~~~~

The tests measure these targets on the default build, with weights read from
a memory model with a 120-cycle read latency and random stalls on 30 % of the
R-channel cycles.

.. list-table::
   :header-rows: 1
   :widths: 28 28 44

   * - Target
     - Limit
     - Measured as
   * - MAC efficiency, CONV_BIN k3 s1, 256 to 256 channels, 40x30 map
     - at least 90 % of peak
     - ``M / (LANES * VEC_BITS * PERF_LAYER[i])``, where ``M`` counts one MAC
       per in-frame tap, input channel and output channel of every output
       pixel.
   * - Plane mode rate
     - at least 0.9 output pixels per cycle per channel group
     - ``ceil(W/s) * ceil(H/s) * cout/LANES / PERF_LAYER[i]``.
   * - Layer-to-layer gap
     - at most 96 cycles
     - ``PERF_MAX_GAP``, under the condition below.

The gap target applies when the next layer's first weight group is fetched
within the current layer's last group. The fetch takes about 125 cycles plus
the group's beats at 0.7 beats per cycle, and the last group takes its
pixels times its chunk rows in cycles. When the fetch is longer, the gap
grows by the difference.
