"""HDR DMA unit: stream order, burst split, packing, record, errors and stop against the specification"""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from hdr_dma_bench import (BEAT, FILL, OUT_BEATS, PAGE, READ_STREAMS, STATS_BEATS, STREAM_CODES,
                           HdrDmaBench, make_frame, region_of, split_bursts)

PAGE_BEATS = PAGE // BEAT
from sqbtb.regs import Resp

# Widest frame of the build, and cycles from the last write response to done
MAX_WIDTH = int(os.environ.get("HDR_MAX_WIDTH", "2048"))
DONE_DELAY = 2

# Width, height, exposures, reference, row offset in the region, padding between rows
READ_CASES = [
    (16, 8, 1, False, 0x000, 0x000),
    (100, 8, 2, True, 0x020, 0x030),
    (22, 8, 1, True, 0xFF0, 0x010),
    (200, 10, 3, True, 0xF40, 0x1A0),
    (64, 8, 3, False, 0x7C0, 0x000),
    (2048, 8, 3, True, 0x040, 0x000),
]

WRITE_CASES = [
    (16, 8, 0x000, 0x000),
    (100, 8, 0x020, 0x040),
    (22, 8, 0xFF0, 0x010),
    (198, 8, 0xF40, 0x1A0),
    (640, 8, 0x000, 0x000),
    (2048, 8, 0x030, 0x000),
]


async def start(dut, seed, **kwargs):
    bench = HdrDmaBench(dut, seed=seed, **kwargs)
    await bench.reset()
    return bench


def frame_cycles(frame, streams=4):
    return 2000 + 4 * frame.width * frame.height


def prepare_read(bench, frame):
    """Fill the frame's streams and return their pixels and the first burst of the frame"""
    expected = {name: bench.fill_stream(frame, name) for name in frame.used()}
    return expected, len(bench.dram.reads)


async def check_read(bench, frame, expected, first_read):
    """Wait for every pixel of the frame and check them and the bursts that fetched them"""
    total = frame.width * frame.height
    await bench.wait_for(lambda: all(len(bench.taken[n]) >= total for n in frame.used()),
                         frame_cycles(frame), "every pixel of the frame")
    await bench.wait_for(lambda: int(bench.dut.rd_idle.value), 200, "read idle")
    for name in READ_STREAMS:
        if name not in frame.used() and int(getattr(bench.dut, f"{name}_valid").value):
            bench.fail(f"unused stream {name} presents a pixel")
    bench.check_pixels(frame, expected)
    bench.check_read_bursts(frame, bench.dram.reads[first_read:])


async def run_read(bench, frame):
    """Read one frame and check its pixels and bursts"""
    expected, first_read = prepare_read(bench, frame)
    await bench.start_read(frame)
    await check_read(bench, frame, expected, first_read)


def record_words(rng, frame_id):
    words = [rng.getrandbits(32) | rng.getrandbits(32) << 32 | rng.getrandbits(64) << 64
             for _ in range(STATS_BEATS - 1)]
    words.append(frame_id | rng.getrandbits(32) << 32 | rng.getrandbits(64) << 64)
    return words


def expected_write_bursts(frame):
    bursts = []
    for y in range(frame.height):
        bursts += split_bursts(frame.row_address("out", y), frame.row_beats)
    return bursts + [(frame.stats_base, 16), (frame.stats_base + 256, 1)]


def prepare_write(bench, frame, rng, frame_id):
    """Fill the output area and return the record and the counts before the frame"""
    bench.fill_output(frame)
    return record_words(rng, frame_id), len(bench.dram.writes), bench.credit_count


async def check_write(bench, frame, record, first_write, credits_before):
    """Wait for done and check memory, bursts, credits and the timing of done"""
    await bench.wait_for(lambda: bench.done_cycles, frame_cycles(frame), "write done")
    await ClockCycles(bench.dut.clk, 20)
    await FallingEdge(bench.dut.clk)

    # Done once, after the last response
    if len(bench.done_cycles) != 1:
        bench.fail(f"done pulsed {len(bench.done_cycles)} times")
    elif not bench.b_cycles or not 0 < bench.done_cycles[0] - bench.b_cycles[-1] <= DONE_DELAY:
        bench.fail(f"done at cycle {bench.done_cycles[0]}, last response at "
                   f"{bench.b_cycles[-1] if bench.b_cycles else None}")
    else:
        bench.log.info("  done %d cycles after the last response", bench.done_cycles[0] - bench.b_cycles[-1])
    if not int(bench.dut.wr_idle.value):
        bench.fail("write side not idle after done")

    # Bursts in order, the record's two last
    seen = [(b.address, b.beats) for b in bench.dram.writes[first_write:]]
    want = expected_write_bursts(frame)
    if seen != want:
        bench.fail(f"write bursts {seen[:4]} ... {seen[-3:]} ({len(seen)}) differ from "
                   f"{want[:4]} ... {want[-3:]} ({len(want)})")

    # Memory contents
    bench.check_output(frame)
    got = bench.dram.fetch(frame.stats_base, BEAT * STATS_BEATS)
    want_record = b"".join(word.to_bytes(BEAT, "little") for word in record)
    if got != want_record:
        bench.fail("statistics record differs")
    if bench.dram.fetch(frame.stats_base + BEAT * STATS_BEATS, BEAT) != bytes([FILL]) * BEAT:
        bench.fail("bytes past the statistics record were written")

    # Every credit back, one per output beat
    beats = frame.row_beats * frame.height
    if bench.credit_count - credits_before != beats or bench.credits != OUT_BEATS:
        bench.fail(f"{bench.credit_count - credits_before} credits returned for {beats} beats, "
                   f"{bench.credits} held")


async def run_write(bench, frame, rng, frame_id=0):
    """Write one frame and its record and check them"""
    record, first_write, credits_before = prepare_write(bench, frame, rng, frame_id)
    await bench.start_write(frame, record)
    await check_write(bench, frame, record, first_write, credits_before)


@cocotb.test()
async def read_frames(dut):
    """Every used stream in raster order for widths on and off a beat, padded strides and rows
    across 4 KiB"""
    bench = await start(dut, seed=3)
    for width, height, exposures, ref_enable, offset, padding in READ_CASES:
        if width > MAX_WIDTH:
            dut._log.info("skip width %d, above this build's %d", width, MAX_WIDTH)
            continue
        frame = make_frame(width, height, exposures, ref_enable, offset, padding)
        dut._log.info("read %dx%d, %d exposures, reference %s, offset 0x%x, stride 0x%x", width,
                      height, exposures, ref_enable, offset, frame.stride["e0"])
        await run_read(bench, frame)
        dut._log.info("  %d bursts, peak %d outstanding", len(bench.dram.reads), bench.max_outstanding)
    if bench.max_outstanding > 8:
        bench.fail(f"{bench.max_outstanding} reads outstanding")
    bench.finish()


@cocotb.test()
async def read_throughput(dut):
    """Three exposures and the reference, taken together every cycle, against 120-cycle reads with
    30 % R stalls"""
    bench = await start(dut, seed=7, channel_stall=0)
    bench.lockstep = True
    frame = make_frame(min(640, MAX_WIDTH), 8, 3, True)
    samples = []

    async def sample_outstanding():
        while True:
            await FallingEdge(dut.clk)
            samples.append(bench.outstanding)

    sampler = cocotb.start_soon(sample_outstanding())
    first_read = len(bench.dram.reads)
    await run_read(bench, frame)
    sampler.cancel()

    # Streams taken together free room together, so the stream furthest behind can always go
    # first; it may only be passed while it sizes its next burst, so no stream gets more than
    # two bursts ahead of another
    requested = {name: 0 for name in frame.used()}
    spread = 0
    for burst in bench.dram.reads[first_read:]:
        requested[region_of(burst.address)] += burst.beats
        spread = max(spread, max(requested.values()) - min(requested.values()))
    dut._log.info("streams at most %d beats apart in beats requested", spread)
    if spread > 2 * 16:
        bench.fail(f"streams {spread} beats apart in beats requested, more than two bursts")
    pixels = frame.width * frame.height
    span = bench.last_take - bench.first_take + 1
    rate = pixels / span
    busy = [s for s in samples if s]
    dut._log.info("%d pixels in %d cycles from the first take: %.3f pixels a cycle", pixels, span, rate)
    dut._log.info("first pixel %d cycles after start, peak %d reads outstanding, mean %.2f while busy",
                  bench.first_take, bench.max_outstanding, sum(busy) / max(1, len(busy)))
    if rate < 0.95:
        bench.fail(f"{rate:.3f} pixels a cycle, below 0.95")
    if bench.max_outstanding != 8:
        bench.fail(f"peak {bench.max_outstanding} reads outstanding, expected 8")

    # Narrow rows give short bursts, so eight of them cover less than the latency; the design
    # notes give these rates
    for width in (128, 64, 32):
        narrow = make_frame(width, 16, 3, True)
        await run_read(bench, narrow)
        narrow_rate = width * 16 / (bench.last_take - bench.first_take + 1)
        dut._log.info("width %d: %.3f pixels a cycle", width, narrow_rate)
    bench.finish()


@cocotb.test()
async def unpack_rate(dut):
    """Rows whose last beat holds two or six pixels unpack at one pixel a cycle from a fast memory"""
    bench = await start(dut, seed=31, r_stall=0, channel_stall=0)
    bench.dram.read_latency = 8
    bench.lockstep = True
    for width in (18, 22, 34):
        frame = make_frame(width, 8, 3, True)
        await run_read(bench, frame)
        pixels = frame.width * frame.height
        span = bench.last_take - bench.first_take + 1
        dut._log.info("width %d: %d pixels in %d cycles from the first take", width, pixels, span)
        if span != pixels:
            bench.fail(f"width {width}: {pixels} pixels took {span} cycles")
    bench.finish()


@cocotb.test()
async def write_frames(dut):
    """Output rows with their strobes, the record in two bursts, credits and done"""
    bench = await start(dut, seed=5)
    rng = random.Random(5)
    for index, (width, height, offset, padding) in enumerate(WRITE_CASES):
        if width > MAX_WIDTH:
            dut._log.info("skip width %d, above this build's %d", width, MAX_WIDTH)
            continue
        frame = make_frame(width, height, offset=offset, padding=padding, stats_offset=0x200 * index)
        dut._log.info("write %dx%d, offset 0x%x, stride 0x%x", width, height, offset, frame.stride["out"])
        await run_write(bench, frame, rng, frame_id=index)
    bench.finish()


@cocotb.test()
async def read_and_write(dut):
    """Both sides of one frame at once on a shared port"""
    bench = await start(dut, seed=9)
    rng = random.Random(9)
    frame = make_frame(120, 8, 3, True, offset=0xE00, padding=0x20)
    write = cocotb.start_soon(run_write(bench, frame, rng, frame_id=9))
    await run_read(bench, frame)
    await write
    bench.finish()


@cocotb.test()
async def read_errors(dut):
    """An error on each read stream: one report, stop, drain to idle, then a clean frame"""
    bench = await start(dut, seed=11)
    frame = make_frame(64, 8, 3, True, offset=0x100, padding=0x40)
    for index, name in enumerate(READ_STREAMS):
        resp = Resp.SLVERR if index % 2 == 0 else Resp.DECERR
        for stream in frame.used():
            bench.fill_stream(frame, stream)
        row = frame.row_address(name, 3)
        rule = bench.dram.inject(row, row + BEAT, resp, reads=True)
        dut._log.info("%s error on %s row 3", resp.name, name)
        await bench.start_read(frame)
        await bench.wait_for(lambda: bench.rd_errors, frame_cycles(frame), "read error")
        await ClockCycles(dut.clk, 3)
        ar_before = bench.ar_count
        await bench.stop(read=True, write=False)
        await bench.wait_for(lambda: int(dut.rd_idle.value), 1000, "read idle after stop")
        await ClockCycles(dut.clk, 50)
        if [e[1:] for e in bench.rd_errors] != [(STREAM_CODES[name], int(resp))]:
            bench.fail(f"errors {bench.rd_errors}, expected one on {name} with {resp.name}")
        if bench.ar_count - ar_before > 1:
            bench.fail(f"{bench.ar_count - ar_before} reads issued after the stop")
        if bench.outstanding:
            bench.fail(f"{bench.outstanding} reads outstanding at idle")
        if rule.hits == 0:
            bench.fail("error range never read")
        bench.dram.clear_errors()

        # The next frame starts clean
        clean = make_frame(40, 8, 3, True, offset=0x300, padding=0x10)
        await run_read(bench, clean)
    bench.finish()


@cocotb.test()
async def write_errors(dut):
    """Errors on an output row and on the record: one report, no done, idle, then a clean frame"""
    bench = await start(dut, seed=13)
    rng = random.Random(13)
    frame = make_frame(96, 8, offset=0x80, padding=0x20, stats_offset=0x400)
    cases = [("out", frame.row_address("out", 2), Resp.SLVERR),
             ("stats", frame.stats_base + 256, Resp.DECERR)]
    for name, address, resp in cases:
        bench.fill_output(frame)
        rule = bench.dram.inject(address, address + BEAT, resp, reads=False, writes=True)
        dut._log.info("%s error on %s at 0x%x", resp.name, name, address)
        await bench.start_write(frame, record_words(rng, 1))
        await bench.wait_for(lambda: bench.wr_errors, frame_cycles(frame), "write error")
        await ClockCycles(dut.clk, 3)
        await bench.stop(read=False, write=True)
        await bench.wait_for(lambda: int(dut.wr_idle.value), 2000, "write idle after stop")
        await ClockCycles(dut.clk, 50)
        if [e[1:] for e in bench.wr_errors] != [(STREAM_CODES[name], int(resp))]:
            bench.fail(f"errors {bench.wr_errors}, expected one on {name} with {resp.name}")
        if bench.done_cycles:
            bench.fail("done after an error")
        if name == "out":
            stats_writes = [b for b in bench.dram.writes if region_of(b.address) == "stats"
                            and b.address >= frame.stats_base]
            if stats_writes:
                bench.fail("record written after an output error")
        if rule.hits == 0:
            bench.fail("error range never written")
        bench.dram.clear_errors()
        await run_write(bench, make_frame(48, 8, offset=0x600, stats_offset=0x800), rng, frame_id=2)
    bench.finish()


@cocotb.test()
async def stop_mid_frame(dut):
    """A stop with reads and writes in flight drains both sides, and the next frame is exact"""
    bench = await start(dut, seed=17)
    rng = random.Random(17)
    for delay in (150, 400, 900):
        frame = make_frame(160, 8, 3, True, offset=0x20)
        for stream in frame.used():
            bench.fill_stream(frame, stream)
        bench.fill_output(frame)
        first_write = len(bench.dram.writes)
        await bench.start_read(frame)
        await bench.start_write(frame, record_words(rng, 3))
        await ClockCycles(dut.clk, delay)
        busy = bench.outstanding
        await bench.stop()
        await bench.wait_for(lambda: int(dut.rd_idle.value) and int(dut.wr_idle.value), 2000,
                             "idle after stop")
        dut._log.info("stop after %d cycles with %d reads outstanding, %d write bursts done", delay,
                      busy, len(bench.dram.writes) - first_write)
        await ClockCycles(dut.clk, 50)
        if bench.done_cycles or bench.rd_errors or bench.wr_errors:
            bench.fail("done or error after a stop")
        if any(region_of(b.address) == "stats" for b in bench.dram.writes[first_write:]):
            bench.fail("record written after a stop")

        # The next frame runs exactly
        clean = make_frame(56, 8, 2, True, offset=0x500, padding=0x30, stats_offset=0x200)
        write = cocotb.start_soon(run_write(bench, clean, rng, frame_id=4))
        await run_read(bench, clean)
        await write
    bench.finish()


@cocotb.test()
async def reset_mid_frame(dut):
    """A reset with reads outstanding and a write burst under way, then a frame that starts in the
    first cycle after it"""
    bench = await start(dut, seed=19)
    rng = random.Random(19)
    for delay in (200, 700):
        frame = make_frame(160, 8, 3, True, offset=0x40)
        for stream in frame.used():
            bench.fill_stream(frame, stream)
        bench.fill_output(frame)
        await bench.start_read(frame)
        await bench.start_write(frame, record_words(rng, 5))
        await ClockCycles(dut.clk, delay)
        await bench.wait_for(lambda: int(dut.m_axi_wvalid.value) and not int(dut.m_axi_wlast.value),
                             2000, "a write burst under way")
        await ClockCycles(dut.clk, 2)
        await FallingEdge(dut.clk)
        dut._log.info("reset after %d cycles with %d reads outstanding, wvalid %d", delay,
                      bench.outstanding, int(dut.m_axi_wvalid.value))
        bench.quiet()
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        for name in ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_rready", "m_axi_bready",
                     "rd_error", "wr_error", "wr_done", "wr_credit"):
            if int(getattr(dut, name).value):
                bench.fail(f"{name} high in reset")
        for name in READ_STREAMS:
            if int(getattr(dut, f"{name}_valid").value):
                bench.fail(f"{name} presents a pixel in reset")

        # Start both sides in the first cycle out of reset
        clean = make_frame(72, 8, 3, True, offset=0x900, padding=0x10, stats_offset=0x600)
        expected, first_read = prepare_read(bench, clean)
        record, first_write, credits_before = prepare_write(bench, clean, rng, 6)
        await bench.start_frame(clean, record, release_reset=True)
        write = cocotb.start_soon(check_write(bench, clean, record, first_write, credits_before))
        await check_read(bench, clean, expected, first_read)
        await write
    bench.finish()


@cocotb.test()
async def random_frames(dut):
    """Random legal frames on both sides at once, on a fixed seed"""
    bench = await start(dut, seed=23)
    rng = random.Random(23)
    for index in range(8):
        width = 2 * rng.randint(8, min(MAX_WIDTH, 400) // 2)
        height = 2 * rng.randint(4, 6)
        exposures = rng.randint(1, 3)
        ref_enable = rng.random() < 0.5
        offset = BEAT * rng.randrange(PAGE_BEATS)
        padding = BEAT * rng.randint(0, 20)
        frame = make_frame(width, height, exposures, ref_enable, offset, padding,
                           stats_offset=0x200 * rng.randrange(64))
        bench.take_gap = rng.choice([0.0, 0.3, 0.7])
        bench.out_gap = rng.choice([0.0, 0.3])
        dut._log.info("frame %d: %dx%d, %d exposures, reference %s, offset 0x%x, stride 0x%x", index,
                      width, height, exposures, ref_enable, offset, frame.stride["e0"])
        write = cocotb.start_soon(run_write(bench, frame, rng, frame_id=index))
        await run_read(bench, frame)
        await write
    bench.finish()


@cocotb.test()
async def write_backpressure(dut):
    """Slow W and B fill the output buffer to its 64 beats, and the record waits for room"""
    bench = await start(dut, seed=29, b_stall=0.8, channel_stall=0.95)
    bench.out_gap = 0.0
    bench.stats_gap = 0.0
    rng = random.Random(29)
    peak = 0

    async def watch_buffer():
        nonlocal peak
        while True:
            await FallingEdge(dut.clk)
            peak = max(peak, int(dut.u_dma_wr.held.value))

    watcher = cocotb.start_soon(watch_buffer())
    frame = make_frame(256, 8, offset=0xF80, padding=0x40)
    await run_write(bench, frame, rng, frame_id=7)
    watcher.cancel()
    dut._log.info("output buffer peak %d beats", peak)
    if peak != OUT_BEATS:
        bench.fail(f"output buffer peak {peak} beats, expected {OUT_BEATS}")
    bench.finish()
