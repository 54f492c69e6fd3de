Snoqualmie-BNN design
=====================

Snoqualmie-BNN is built from seven units around one issue stream. The
sequencer turns each opcode entry into a stream of vector commands, one per
cycle. The scratchpad gathers the activation vector of each command, the
weight buffer reads the matching weight row, the array accumulates, and
post-processing thresholds, pools and packs the results into the other bank.
The host port and the DMA connect the engine to firmware and DRAM. This page
is for the team's members. What firmware and the tests see is specified in
the interface specification, and this page does not repeat it.

Units
-----

Units talk through SystemVerilog interfaces with modports (``rtl/common``),
and the top level ``sqb_top`` has flat ports. Every unit sits in its own
folder under ``rtl/`` with a file list.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Unit
     - Modules
     - Work
   * - Host port
     - ``sqb_host``, ``sqb_host_regs``, ``sqb_host_tables``,
       ``sqb_job_fetch``, ``sqb_event_writer``, ``sqb_host_perf``
     - AXI4-Lite registers, opcode and threshold tables, debug window,
       job ring fetch, event writer with coalescing, performance counters,
       abort and soft reset.
   * - Sequencer
     - ``sqb_seq``, ``sqb_seq_ctrl``, ``sqb_seq_decode``, ``sqb_seq_loop``,
       ``sqb_seq_slots``
     - Job and layer control, entry checks one layer ahead, loop nest and
       issue, weight and threshold slot management, bank ownership,
       teardown.
   * - DMA
     - ``sqb_dma``, ``sqb_dma_rd``, ``sqb_dma_wr``
     - AXI4 master, client priority, burst split, error capture, per-client
       flush.
   * - Scratchpad
     - ``sqb_spad``, ``sqb_spad_bank``, ``sqb_gather``,
       ``sqb_gather_taps``, ``sqb_luma_fill``, ``sqb_plane_fetch``,
       ``sqb_plane_gather``, ``sqb_dst_port``, ``sqb_spad_debug``
     - Two banks of eight 32-bit sub-banks, vector gather with border
       masking, plane-mode luma ring and slicing, destination writes with
       read-merge-write, debug access.
   * - Weight buffer
     - ``sqb_wbuf``
     - Two halves of ``4096/VEC_BITS`` chunk rows, filled from DMA beats,
       read one row per cycle.
   * - Array
     - ``sqb_array``, ``sqb_popcount``
     - ``LANES`` lanes of ``VEC_BITS`` bits, XNOR or AND popcount,
       accumulators.
   * - Post-processing
     - ``sqb_post``, ``sqb_post_thresh``, ``sqb_post_pool``,
       ``sqb_post_pack``, ``sqb_cand``
     - Thresholds, 2x2 OR pooling, packing, SCORE bias and saturation,
       candidate emitter.

The shared package ``sqb_pkg`` holds the widths, field positions, enums and
the map placement functions. RAMs are reached only through two wrappers.
``sqb_ram_1p`` maps single-port arrays above 4,096 bits to the PDK's
macros and keeps smaller ones in flops. ``sqb_ram_2p`` maps one-read
one-write arrays of 17 to 64 rows and at least 2,048 bits to 64x64 register
files. FIFOs and skid buffers are ``sqb_fifo`` and ``sqb_skid``, and a FIFO
too deep for flops is ``sqb_ram_fifo``, described below.

RAM FIFO
--------

``sqb_ram_fifo`` keeps ``DEPTH`` entries in a ``sqb_ram_2p`` and three more in
flops at its head, which read ahead, so ``out_data`` comes from a flop. It
holds ``DEPTH + 3`` entries in all, or the most that ``count`` can show where
that is fewer, which happens only for a ``DEPTH`` just below a power of two
(1 to 3, 5 to 7, 13 to 15, 29 to 31 and so on). ``count`` is a register of the entries held in
the RAM, on their way out of it and at the head together. Its users take their
idle and empty flags from it.

The RAM read takes a cycle. A read is started whenever the RAM holds an entry
and the head entries plus the read in flight number fewer than three, which
is decided from registered counts alone, so the consumer's ``out_ready``
never reaches the RAM's pins, and still passes one entry per cycle with the
consumer always ready. ``in_ready`` is registered too: it drops only when the
RAM is full (and, in the shallow case, when the count is at its top). A push
and a pop in the same cycle are taken at every occupancy below the full one,
except for the cycle or two in which the RAM is full while the head still
reads ahead, which only a burst into a nearly full FIFO meets.
A row is read only after the cycle that wrote it, and a full RAM takes no
write, so the RAM never reads the row being written, whose result its model
leaves undefined.

The three head entries are filled in turn and a pop only moves the head
index, so ``out_ready`` reaches no wide enable. ``out_data`` is the entry at
the head index, chosen by that register. With ``BYPASS`` set, an entry
pushed while the RAM is empty and no read from it is on its way goes
straight to the head and shows in the next cycle. Without it every entry
passes the RAM and shows three cycles after its push, and ``in_data`` reaches
no flop of the head. The bound checker ``sqb_ram_fifo_chk`` checks the
handshakes, the RAM rows, the counts and the order of the data of every
instance.

Issue pipeline
--------------

The issue stream carries one command per cycle with no backpressure. A
command names the channel group, the output pixel (or eight-pixel tile in
plane mode), the chunk (or bit plane), the weight slot, and the first, last,
group-last and layer-last flags. The loop order is group, output row, output
column or tile, chunk or plane.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Work
   * - Decode
     - Per flattened word the tap (dy, dx) and channel word from per-layer
       tap tables built by counters, input coordinates and the in-frame flag.
   * - Address
     - Linear word from per-row bases, sub-bank and line, addresses rotated
       onto the sub-banks.
   * - Read
     - Sub-bank reads. The weight buffer reads the row of the same command.
   * - Align
     - Words rotated into chunk order, live-word mask and count.
   * - Array 1 to 3
     - XNOR gated by the live-word mask (binary) or AND with out-of-frame
       bits zeroed (plane), then a popcount tree that forms eight 32-bit
       segment counts first.
   * - Array 4
     - Accumulate. Binary ``acc += 2*pop - 32*live``. Plane, per segment,
       ``acc += (2*pop - ones) << plane``.
   * - Post
     - Threshold or bias, pooling, packing, destination write, candidate.

The gather pads both modes to ``GATHER_LAT`` (8) cycles, so the vector and
the weight row reach the array together. The live-word mask gates the XNOR
result rather than zeroing the activation, because a zeroed word still
matches every -1 weight bit.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Memory
     - Default size
     - Macros
   * - Scratchpad
     - 2 banks x 8 sub-banks x 4,096 x 32
     - Two 2048x39 macros per sub-bank.
   * - Weight buffer
     - 2 halves x 16 rows x 16 lanes x 256 bits
     - Sixteen 64x256 macros per half, 16 rows used.
   * - Opcode table
     - 64 x 128
     - One 64x256 macro.
   * - Threshold table
     - 2,048 x 17
     - One 2048x39 macro.
   * - Pooling line buffer
     - 512 x ``LANES``
     - One 2048x39 macro.
   * - Post-processing queue
     - 32 x 308
     - Five 64x64 register files, each half used.
   * - Luma beat buffer
     - 64 x 128
     - Two 64x64 register files.
   * - Other FIFOs, tap tables, per-layer counters
     - small
     - Flops.

The macros have no write mask. Destination words shared by several channel
groups are therefore written whole by the first group and merged by read and
write by the later ones, which takes a second access to the sub-bank.

Map placement
-------------

A map is stored row by row with ``G`` words per pixel and a pitch chosen for
the kernel of the layer that reads it, so that any window's flattened words
fall on consecutive sub-banks and a chunk is read in one cycle with a rotate.
Because the pitch of layer n's output needs the kernel of layer n+1, and
the bank-fit check of layer n+1 needs the kernel of layer n+2, the sequencer
reads the kernel and last flag two entries ahead.

Maps with eight words per pixel (256 channels) rotate the sub-bank by the
pixel column. Without the rotation every pixel starts on sub-bank 0, so all
later-group merges of one output row hit the same sub-bank and an unpooled
256-channel plane layer drops to half rate in its odd groups.

In plane mode the bank that is not the destination holds a ring of 32 luma
rows with a row pitch of ``8n+4`` words, so adjacent rows land on opposite
halves of the sub-banks. The luma fill buffers up to 64 returning beats and
yields the sub-bank ports to the gather. Each channel group restarts the
ring, and the fill fetches the next group's first rows while the current
group ends.

Scratchpad
----------

The scratchpad keeps its own copy of the layer and job context. It registers
``cfg``, ``job``, ``layer_start`` and ``flush`` from the sequencer, so the tap
tables, the binary gather, the plane fetch and the luma fill read the context
from local flops and no timing path starts at the unit boundary. The unit
therefore starts a layer and clears on a flush one cycle after the
sequencer. The one exception is the valid bits of the binary and plane
gather pipelines, which also take the sequencer's ``flush`` directly. The
weight buffer drops its reads in flight in the flush cycle itself, and the
vectors must drop in the same cycle to stay aligned with their weight rows
at the array. ``spad_ready`` drops in the cycle after the sequencer's
``layer_start`` as well as after the local one, because the previous layer's
built flags clear only a cycle after the local start.

Destination requests from post-processing enter a two-entry skid buffer
before they reach the sub-banks, so ``ready`` comes from a register. The
skid buffer's data registers load without the input valid in their
enables, so the valid steers only its two flags. A held
request waits for at most one merge cycle on its sub-banks, and a partial
word is merged in the cycle after its read. A request reaches the sub-banks
one cycle after it is accepted at the earliest, and the port is idle at most
six cycles after its last request.

The luma fill holds returning beats in a ``sqb_ram_fifo`` of 64 beats of 128
bits in two 64x64 register files, with three more at its head. Its depth is
the fill's credit count, since the fill asks for a burst only when every
beat of it has room. At stride 2 the ring takes 0.25 beats per cycle against
a DMA read latency of about 125 cycles, so about 32 beats must be in flight
to hold the plane rate. The other 32 let the fill fetch the first rows of the
next channel group while the current group ends. The FIFO's bypass is off,
so the DMA's response data reaches only the RAM and no flop of the head, and
a beat is ready three cycles after it arrives. The fill is idle only when the
FIFO's count is zero. A popped beat returns its credit one cycle later.

The fill shifts each ring row so that its byte 0 lands in column 0 and places
the quads in a two-entry write queue. The sub-bank grant moves only the
queue's read pointer, so a refused grant stalls the shift a cycle later. The
fill and the debug port yield to every sub-bank that the destination port's
registers may drive in the cycle, whether or not its request is taken. The
debug port is used only while the unit is idle, and the ring is never in the
destination bank, so this costs neither of them a cycle in normal operation.

The debug port registers its request ports before it uses them. A debug read
of an idle unit returns its data four cycles after the request, which is
inside the host port's debug timeout of eight cycles.

Data flow of a job
------------------

1. The job fetch reads the descriptor at the fetch index, checks it and
   offers it to the sequencer. It may prefetch the next descriptor while a
   job runs.
2. The sequencer accepts the job when it is enabled, not halted and the
   event FIFO has room. It broadcasts the job context, reads entries t and
   t+1 and the kernel and last flag of t+2, and checks them.
3. For each layer it loads the first group's weights and thresholds into a
   free slot, starts the layer once its source bank is no longer being
   written, and issues the loop nest. While a group runs, the next group's
   weights and thresholds load into the other slot. During the last group
   of a layer, the other slot loads the first group of the next layer.
4. Post-processing writes the packed map into the destination bank and, for
   a SCORE layer with candidates, queues candidate records for the DMA.
5. After the last layer's writes have committed and every candidate write
   has its response, the sequencer hands the done event to the event writer
   and the consumer index advances.
6. The event writer checks the slot, writes the entry and updates the frame
   count and the coalescing timer.

Flow control
------------

The array and post-processing never stall. The issue stage is the only place
that waits. It sends a command only when the group's weight slot is ready,
the input words or luma rows are present, post-processing has a credit for
every pixel already in flight (``POST_CREDITS``), and the bank rule allows
the layer to read its source. Stall cycles are charged to the first of these
causes that blocks, which is what the performance counters report.

A layer starts only after its source bank is released, so the bank rule
never holds a running layer. The wait for the bank falls before the start,
while the previous layer drains, and the sequencer charges it to the bank
stall in the cycles in which the next layer is already decoded and
accepted.

A binary or SCORE pixel takes one credit with its first chunk. A plane tile
takes its ``SEGS`` credits with its last plane, because its pixels reach
post-processing only after that plane, and credits taken earlier would have
to cover the longer round trip. Post-processing returns a pixel's credit
when its destination request is accepted, or when the pixel is dropped
(a masked tile pixel past the row end) or absorbed by pooling. A SCORE cell
with a candidate sends its destination request only once its record is
queued in the candidate emitter. Returns from these places can meet, so
they are counted and handed back one per cycle.

In plane mode the input condition compares the tile's row need with
``luma_rows`` from the plane fetch, which counts the rows that are in the
ring and loaded into the gather window. The count moves when the tile's last
row read starts, about four cycles before the window is complete. This is
safe because an issue that sees the new count reaches the window read only
after the last row is stored, and it keeps a new output row from waiting for
the whole window load.

The DMA issues a read burst only when its client has room for every beat,
and a write address only when it holds the burst's data. Read data therefore
never waits on a client, and W beats never wait on another unit. A read
request is split into bursts at 16 beats and at 4 KiB boundaries. The size
of a client's next burst is computed from flops in the cycle after its
grant. The client is not granted in that cycle, but it still blocks every
lower-priority client, so bursts leave in priority order.

Weight slots move through free, loading, ready and in use. A slot becomes
free when the weight buffer reads the row of its group's last command, and
threshold slots follow the same cycle in post-processing.

Post-processing
---------------

A pixel passes through post-processing in a fixed number of cycles unless
the destination port holds it back. The threshold stage compares each lane
sum with both slots' thresholds (or adds both slots' biases) and lets the
pixel's slot pick the result at the end, so the slot bit never sits in front
of the adders. Pooling ORs each 2x2 block with the help of a line buffer
that keeps the even row. The packer turns each pixel into one destination
request and queues it, and only its output register waits on the port.

Post-processing keeps its own copies of the layer mode, pitch and words per
pixel, one cycle behind the layer config. The sequencer changes the config
only while post-processing is idle, and the first pixel of a layer arrives
many cycles later. A testbench that drives the unit alone must follow the
same rule.

The request queue must hold every pixel that the credits let into flight,
because the destination port can refuse requests for as long as the
read-merge-writes of later groups last. Its RAM depth is therefore
``POST_CREDITS`` (32), and a shallower queue would need fewer credits. The
queue holds three more entries at its head, which the credits never use.

The queue is a ``sqb_ram_fifo`` with its bypass on, so a request reaches the
head one cycle after it is queued while the RAM is empty. A pop only moves
the head index, so the destination ready never reaches the wide enables of
the head entries, and the RAM reads are decided from registered counts, so
it never reaches the RAM either. Post-processing is busy while the queue's
count is not zero.

.. list-table::
   :header-rows: 1
   :widths: 22 24 54

   * - Storage
     - Default size
     - Where and why
   * - Request queue
     - 32 x 308 bits, with 3 x 308 in flops
     - Five 64x64 register files side by side, each half used, because
       ``sqb_ram_2p`` maps onto that macro alone. Every entry carries a
       full SCORE payload of 256 bits.
   * - Pooling line buffer
     - 512 x ``LANES`` bits
     - One 2048x39 macro through ``sqb_ram_1p``. One pooled row needs 320
       rows, and 512 give every 9-bit address a row of its own, so a read
       never passes the end. This also places the 8-lane build's buffer in
       a macro instead of 2,560 flops.
   * - Candidate queue
     - 4 x 278 bits
     - Flops in ``sqb_fifo``. The DMA takes a record at most every four
       cycles, so a deeper queue would not raise the candidate rate, and
       four entries are too few for a macro.
   * - Threshold slots
     - 2 x ``LANES`` x 17 bits
     - Flops, because every lane reads both of its entries in the same
       cycle.

Every branch and index in the unit gives a defined value, so the
equivalence checker compares the routed netlist with an RTL reference that
holds no unknown value. Keep it that way when you change the unit, because
the unit's equivalence run refuses a reference with unknown values.

Teardown
--------

Every abnormal end of a job (AXI error, rejected layer, abort) takes one
path in the sequencer:

1. Stop issuing and assert ``flush``.
2. Wait until the scratchpad, weight buffer, array, post-processing and the
   job's DMA traffic report idle. The DMA discards outstanding luma and
   weight data up to the last beat of each burst and completes candidate
   writes whose address was issued.
3. Restore the frame's candidate count, address and truncation flag saved
   at job start.
4. Drop the look-ahead context, free both slots and clear the bank flags.
5. Hand over the event.

An AXI error reported while a teardown already runs belongs to traffic
that the teardown discards, so it changes neither the event nor the halt.
This can happen in the first cycle of an abort teardown, because the DMA
reports an error one cycle after the response arrives.

A halt after an AXI error only blocks the next job's start. Descriptor,
event-slot and event traffic is not part of a job and is never flushed.
Soft reset reuses the same path through ``quiesce``, then resets every unit
once the AXI port is idle.

Invariants
----------

The design rests on four invariants: no accumulator leaves its bound (2,304
in binary mode), every output pixel of a layer is written exactly once, no
layer reads a bank that its predecessor is still writing, and the event
writer never overwrites a valid slot. They are checked by concurrent
assertions in bound checker modules under ``dv/checkers``, next to the
assertions on each unit's handshakes and FIFOs.
