"""Statistics unit tests against a record built from the specification's layout."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

BINS = 64
BEATS = 17
BIN_SHIFT = 6
RECORD_TIMEOUT = 200


def record_beats(frame_id, pixels, saturated, dark):
    """The 17 beats of the statistics record, each a 128-bit integer."""
    bins = [0] * BINS
    for pixel in pixels:
        bins[pixel >> BIN_SHIFT] += 1
    beats = []
    for beat in range(BEATS - 1):
        word = 0
        for lane in range(4):
            word |= bins[4 * beat + lane] << (32 * lane)
        beats.append(word)
    beats.append(frame_id | saturated << 32 | dark << 64 | len(pixels) << 96)
    return beats


def run_pixels(rng, count, style):
    """Output pixels in runs of equal bins."""
    pixels = []
    while len(pixels) < count:
        if style == "alternate":
            first, second = rng.randrange(BINS), rng.randrange(BINS)
            for index in range(rng.randrange(2, 10)):
                chosen = first if index % 2 == 0 else second
                pixels.append((chosen << BIN_SHIFT) | rng.randrange(1 << BIN_SHIFT))
        else:
            chosen = rng.choice([0, BINS - 1, rng.randrange(BINS)])
            for _ in range(rng.randrange(1, 13)):
                pixels.append((chosen << BIN_SHIFT) | rng.randrange(1 << BIN_SHIFT))
    return pixels[:count]


class StatsBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.errors = 0
        self.beats_checked = 0
        self.records = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.start.value = 0
        dut.width.value = 16
        dut.height.value = 8
        dut.frame_id.value = 0
        dut.stats_ready.value = 0
        self.idle()
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    def idle(self):
        dut = self.dut
        dut.out_valid.value = 0
        dut.count_valid.value = 0
        dut.out_x.value = self.rng.randrange(0, 64)
        dut.out_y.value = self.rng.randrange(0, 64)
        dut.out_pixel.value = self.rng.randrange(0, 4096)
        dut.count_saturated.value = self.rng.randrange(0, 2)
        dut.count_dark.value = self.rng.randrange(0, 2)

    def fail(self, message):
        self.errors += 1
        if self.errors <= 10:
            self.dut._log.error(message)

    async def reset(self, cycles=2):
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def begin_frame(self, width, height, frame_id):
        dut = self.dut
        dut.width.value = width
        dut.height.value = height
        dut.frame_id.value = frame_id
        dut.start.value = 1
        await FallingEdge(dut.clk)
        dut.start.value = 0

    async def send(self, width, pixels, gap, count_rate=0.9):
        """Send output pixels in raster order with counts beside them."""
        dut = self.dut
        saturated = dark = 0
        index = 0
        while index < len(pixels):
            self.idle()
            if self.rng.random() < count_rate:
                flag_saturated, flag_dark = self.rng.randrange(0, 2), self.rng.randrange(0, 2)
                dut.count_valid.value = 1
                dut.count_saturated.value = flag_saturated
                dut.count_dark.value = flag_dark
                saturated += flag_saturated
                dark += flag_dark
            if self.rng.random() >= gap:
                dut.out_valid.value = 1
                dut.out_x.value = index % width
                dut.out_y.value = index // width
                dut.out_pixel.value = pixels[index]
                index += 1
            await FallingEdge(dut.clk)
            if int(dut.stats_valid.value):
                self.fail(f"record presented after {index} of {len(pixels)} pixels")
        self.idle()
        return saturated, dark

    async def take_record(self, expected, stall=0.3):
        """Accept the record with random stalls and compare every beat."""
        dut = self.dut
        beat = 0
        waited = 0
        while beat < BEATS and waited < RECORD_TIMEOUT:
            # Read the beat on offer before the edge that may take it
            ready = int(self.rng.random() >= stall)
            dut.stats_ready.value = ready
            if ready and int(dut.stats_valid.value):
                data = int(dut.stats_data.value)
                last = int(dut.stats_last.value)
                if data != expected[beat]:
                    self.fail(f"beat {beat}: got {data:#034x}, expected {expected[beat]:#034x}")
                if last != int(beat == BEATS - 1):
                    self.fail(f"beat {beat}: last {last}")
                beat += 1
                self.beats_checked += 1
            await FallingEdge(dut.clk)
            waited += 1
        if beat < BEATS:
            self.fail(f"record stopped at beat {beat}")
        dut.stats_ready.value = 0
        await FallingEdge(dut.clk)
        if int(dut.stats_valid.value):
            self.fail("record still presented after its last beat")
        self.records += 1

    def finish(self):
        self.dut._log.info(f"checked {self.records} records, {self.beats_checked} beats")
        assert self.errors == 0, f"{self.errors} mismatches"
        assert self.beats_checked >= BEATS, "no record checked"


@cocotb.test()
async def test_frames(dut):
    """Frames of runs of equal bins, full rate and with gaps, records taken with stalls"""
    rng = random.Random(11)
    bench = StatsBench(dut, rng)
    await bench.start()
    shapes = [(16, 8, "runs", 0.0), (18, 10, "runs", 0.3), (32, 8, "alternate", 0.0),
              (16, 12, "alternate", 0.4), (20, 8, "runs", 0.1)]
    for frame_id, (width, height, style, gap) in enumerate(shapes):
        pixels = run_pixels(rng, width * height, style)
        identifier = rng.randrange(0, 1 << 16)
        dut._log.info(f"frame {frame_id}: {width}x{height}, {style} bins, gap {gap}, id {identifier:#06x}")
        await bench.begin_frame(width, height, identifier)
        saturated, dark = await bench.send(width, pixels, gap)
        await bench.take_record(record_beats(identifier, pixels, saturated, dark))
    bench.finish()


@cocotb.test()
async def test_single_bin(dut):
    """Every pixel in one bin at full rate, so each one takes the forwarded count"""
    rng = random.Random(12)
    bench = StatsBench(dut, rng)
    await bench.start()
    for chosen in (0, 37, 63):
        pixels = [(chosen << BIN_SHIFT) | rng.randrange(1 << BIN_SHIFT) for _ in range(16 * 8)]
        await bench.begin_frame(16, 8, chosen)
        saturated, dark = await bench.send(16, pixels, 0.0, count_rate=1.0)
        await bench.take_record(record_beats(chosen, pixels, saturated, dark), stall=0.0)
    bench.finish()


@cocotb.test()
async def test_start_drops_record(dut):
    """A frame start drops a record not taken and an unfinished frame"""
    rng = random.Random(13)
    bench = StatsBench(dut, rng)
    await bench.start()

    # Leave a finished frame's record untaken
    pixels = run_pixels(rng, 16 * 8, "runs")
    await bench.begin_frame(16, 8, 1)
    await bench.send(16, pixels, 0.2)
    for _ in range(5):
        await FallingEdge(dut.clk)
    if not int(dut.stats_valid.value):
        bench.fail("no record after the last pixel")
    await bench.begin_frame(16, 8, 2)
    if int(dut.stats_valid.value):
        bench.fail("record still presented after a frame start")

    # Stop a frame halfway, then run a whole one
    await bench.send(16, run_pixels(rng, 16 * 4, "runs"), 0.2)
    await bench.begin_frame(18, 8, 3)
    pixels = run_pixels(rng, 18 * 8, "alternate")
    saturated, dark = await bench.send(18, pixels, 0.2)
    await bench.take_record(record_beats(3, pixels, saturated, dark))

    # Take part of a record, then start again
    pixels = run_pixels(rng, 16 * 8, "runs")
    await bench.begin_frame(16, 8, 4)
    await bench.send(16, pixels, 0.0)
    for _ in range(6):
        dut.stats_ready.value = 1
        await FallingEdge(dut.clk)
    dut.stats_ready.value = 0
    await bench.begin_frame(16, 8, 5)
    if int(dut.stats_valid.value):
        bench.fail("partly taken record still presented after a frame start")
    pixels = run_pixels(rng, 16 * 8, "runs")
    saturated, dark = await bench.send(16, pixels, 0.1)
    await bench.take_record(record_beats(5, pixels, saturated, dark))
    bench.finish()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-frame and under a presented record, then a frame started in the next cycle"""
    rng = random.Random(14)
    bench = StatsBench(dut, rng)
    await bench.start()

    # Reset halfway through a frame
    await bench.begin_frame(16, 8, 1)
    await bench.send(16, run_pixels(rng, 16 * 5, "runs"), 0.0)
    await bench.reset()
    pixels = run_pixels(rng, 16 * 8, "runs")
    await bench.begin_frame(16, 8, 2)
    saturated, dark = await bench.send(16, pixels, 0.1)
    await bench.take_record(record_beats(2, pixels, saturated, dark))

    # Reset while the record is presented
    await bench.begin_frame(16, 8, 3)
    await bench.send(16, run_pixels(rng, 16 * 8, "runs"), 0.1)
    for _ in range(5):
        await FallingEdge(dut.clk)
    if not int(dut.stats_valid.value):
        bench.fail("no record after the last pixel")
    await bench.reset()
    if int(dut.stats_valid.value):
        bench.fail("record still presented after reset")
    pixels = run_pixels(rng, 16 * 8, "alternate")
    await bench.begin_frame(16, 8, 4)
    saturated, dark = await bench.send(16, pixels, 0.0)
    await bench.take_record(record_beats(4, pixels, saturated, dark))
    bench.finish()
