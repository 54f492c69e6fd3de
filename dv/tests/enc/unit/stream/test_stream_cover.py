"""Stream writer overflow with the stream buffer full."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from test_stream import OP_CODE, OP_FRAME_END, OP_SLICE_END, OP_SLICE_START, StreamBench, expected_stream, frame_cfg

SETTLE_CYCLES = 40
BEAT_LIMIT = 200


async def settle(dut):
    for _ in range(SETTLE_CYCLES):
        await FallingEdge(dut.clk)


async def release_one_beat(bench):
    """Let exactly one beat leave the buffer, then hold the output again"""
    taken = len(bench.beats)
    bench.hold_ready = False
    while len(bench.beats) == taken:
        await RisingEdge(bench.dut.clk)
        await ReadOnly()
    bench.hold_ready = True


@cocotb.test()
async def test_overflow_buffer_full(dut):
    """OUT_SIZE is reached while the buffer is full: the last beat waits for room, then the overflow."""
    rng = random.Random(31)
    bench = StreamBench(dut, rng, ready_rate=1.0)
    await bench.start()
    frame = frame_cfg(rng, "P")
    items = [(OP_SLICE_START, 0, 0, 0)] + [(OP_CODE, rng.getrandbits(32), 32, 0) for _ in range(800)]
    items += [(OP_SLICE_END, 0, 0, 0), (OP_FRAME_END, 0, 0, 0)]
    want = expected_stream(frame, items)
    out_size = 16 * 75 + 7
    assert len(want) > out_size

    # Fill the buffer with the output held
    bench.hold_ready = True
    await bench.begin_frame(frame, out_size)
    sender = cocotb.start_soon(bench.send(items, gap_rate=0.0))
    full = -1
    while int(dut.out_level.value) != full:
        full = int(dut.out_level.value)
        await settle(dut)
    dut._log.info(f"buffer full at {full} beats")
    assert full >= 64, f"the buffer holds {full} beats with the output held"

    # Drain one beat at a time until the limit is reached
    for _ in range(BEAT_LIMIT):
        await release_one_beat(bench)
        await settle(dut)
        if int(dut.overflow.value):
            break
    assert int(dut.overflow.value), f"no overflow after {len(bench.beats)} beats"
    level = int(dut.out_level.value)
    dut._log.info(f"overflow after {len(bench.beats)} beats with {level} beats buffered")
    assert level == full, f"the buffer held {level} beats at the overflow, {full} when full"

    # Drain and check that exactly OUT_SIZE bytes were written
    bench.hold_ready = False
    await sender
    got = await bench.finish(expect_flushed=False)
    assert got == want[:out_size], f"{len(got)} bytes written, OUT_SIZE {out_size}"
    assert int(dut.stream_bytes.value) == out_size
    assert bench.beats[-1][2] == 1, "the bytes before the limit end without a last beat"
    dut._log.info(f"exactly {out_size} bytes written")
