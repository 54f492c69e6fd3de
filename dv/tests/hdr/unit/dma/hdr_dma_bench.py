"""Frame control stand-in, pixel consumers, output producer and DRAM for the HDR DMA testbench"""

import logging
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotbext.axi import AxiBus

from sqbtb.dram import Dram, random_pauses

BEAT = 16
PAGE = 4096
MAX_BURST = 16
MAX_OUTSTANDING = 8
OUT_BEATS = 64
STATS_BEATS = 17
READ_STREAMS = ("e0", "e1", "e2", "ref")
STREAM_CODES = {"e0": 0, "e1": 1, "e2": 2, "ref": 3, "out": 4, "stats": 5}
FILL = 0xA5

# One region of memory per stream
REGIONS = {
    "e0": 0x100000,
    "e1": 0x200000,
    "e2": 0x300000,
    "ref": 0x400000,
    "out": 0x500000,
    "stats": 0x600000,
}
REGION_SIZE = 0x100000


def region_of(address):
    for name, low in REGIONS.items():
        if low <= address < low + REGION_SIZE:
            return name
    return None


def split_bursts(address, beats):
    """Bursts of one row: at most 16 beats, never across 4 KiB"""
    bursts = []
    while beats:
        size = min(beats, MAX_BURST, (PAGE - address % PAGE) // BEAT)
        bursts.append((address, size))
        address += BEAT * size
        beats -= size
    return bursts


@dataclass
class Frame:
    width: int
    height: int
    exposures: int = 3
    ref_enable: bool = True
    base: dict = field(default_factory=dict)
    stride: dict = field(default_factory=dict)
    stats_base: int = REGIONS["stats"]

    @property
    def row_beats(self):
        return (self.width + 7) // 8

    def used(self):
        streams = ["e0"]
        if self.exposures >= 2:
            streams.append("e1")
        if self.exposures == 3:
            streams.append("e2")
        if self.ref_enable:
            streams.append("ref")
        return streams

    def row_address(self, stream, y):
        return self.base[stream] + y * self.stride[stream]

    def expected_bursts(self, stream):
        bursts = []
        for y in range(self.height):
            bursts += split_bursts(self.row_address(stream, y), self.row_beats)
        return bursts


def make_frame(width, height, exposures=3, ref_enable=True, offset=0, padding=0, stats_offset=0):
    """A frame whose rows start offset bytes into each region, padding bytes apart"""
    frame = Frame(width, height, exposures, ref_enable)
    row_bytes = BEAT * frame.row_beats
    for name in READ_STREAMS + ("out",):
        frame.base[name] = REGIONS[name] + offset
        frame.stride[name] = row_bytes + padding
    frame.stats_base = REGIONS["stats"] + stats_offset
    return frame


class HdrDmaBench:
    """Drives inputs at the falling edge and samples handshakes at the read-only phase after it"""

    def __init__(self, dut, seed=1, r_stall=0.3, b_stall=0.3, channel_stall=0.2):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.idle_inputs()
        self.dram = Dram(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, read_latency=120,
                         r_stall=r_stall, b_stall=b_stall, seed=seed, size=1 << 24)
        self.dram.read_if.log.setLevel(logging.WARNING)
        self.dram.write_if.log.setLevel(logging.WARNING)
        if channel_stall > 0:
            self.dram.read_if.ar_channel.set_pause_generator(random_pauses(self.rng, channel_stall))
            self.dram.write_if.aw_channel.set_pause_generator(random_pauses(self.rng, channel_stall))
            self.dram.write_if.w_channel.set_pause_generator(random_pauses(self.rng, channel_stall))
        self.cycle = 0
        self.failures = []

        # Read side
        self.taken = {name: [] for name in READ_STREAMS}
        self.take_gap = 0.3
        self.taking = {name: False for name in READ_STREAMS}
        self.lockstep = False
        self.first_take = None
        self.last_take = None
        self.outstanding = 0
        self.max_outstanding = 0
        self.ar_count = 0
        self.rd_errors = []

        # Write side
        self.out_queue = []
        self.out_gap = 0.3
        self.credits = OUT_BEATS
        self.stats_queue = []
        self.stats_gap = 0.3
        self.stats_index = 0
        self.wr_errors = []
        self.done_cycles = []
        self.b_cycles = []
        self.credit_count = 0
        cocotb.start_soon(self._run())

    def fail(self, text):
        self.log.error(text)
        self.failures.append(text)

    def finish(self):
        if self.dram.violations:
            self.fail(f"{len(self.dram.violations)} AXI violations, first: {self.dram.violations[0]}")
        assert not self.failures, f"{len(self.failures)} failures, first: {self.failures[0]}"

    def idle_inputs(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("rd_start", "rd_stop", "wr_start", "wr_stop", "out_valid", "stats_valid",
                     "stats_last", "e0_take", "e1_take", "e2_take", "ref_take"):
            getattr(dut, name).value = 0
        for name in ("frame_width", "frame_height", "frame_exposures", "frame_ref_enable", "out_x",
                     "out_y", "out_pixel", "stats_data", "stats_base"):
            getattr(dut, name).value = 0
        for name in READ_STREAMS + ("out",):
            getattr(dut, f"{name}_base").value = 0
            getattr(dut, f"{name}_stride").value = 0

    async def reset(self, cycles=8):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 2)

    # Memory images

    def fill_stream(self, frame, stream):
        """Random 16-bit words over every row, padding included, and the pixels they hold"""
        span = frame.stride[stream] * frame.height
        data = bytes(self.rng.getrandbits(8) for _ in range(span))
        self.dram.load(frame.base[stream], data)
        pixels = []
        for y in range(frame.height):
            row = frame.row_address(stream, y) - frame.base[stream]
            for x in range(frame.width):
                word = data[row + 2 * x] | data[row + 2 * x + 1] << 8
                pixels.append(word & 0xFFF)
        return pixels

    def fill_output(self, frame):
        span = frame.stride["out"] * (frame.height + 1) + 2 * BEAT
        self.dram.load(frame.base["out"] - BEAT, bytes([FILL]) * span)
        self.dram.load(frame.stats_base - BEAT, bytes([FILL]) * (2 * BEAT + BEAT * STATS_BEATS))

    # Frame control

    def set_frame(self, frame):
        dut = self.dut
        dut.frame_width.value = frame.width
        dut.frame_height.value = frame.height
        dut.frame_exposures.value = frame.exposures
        dut.frame_ref_enable.value = int(frame.ref_enable)
        for name in READ_STREAMS + ("out",):
            getattr(dut, f"{name}_base").value = frame.base[name]
            getattr(dut, f"{name}_stride").value = frame.stride[name]
        dut.stats_base.value = frame.stats_base

    async def start_frame(self, frame, record=None, read=True, write=True, release_reset=False):
        """Pulse the start of either side, optionally in the first cycle out of reset"""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.set_frame(frame)
        if read:
            for name in READ_STREAMS:
                self.taken[name] = []
            self.first_take = None
            self.last_take = None
            self.rd_errors = []
        if write:
            self.credits = OUT_BEATS
            self.wr_errors = []
            self.done_cycles = []
            self.b_cycles = []
            self.stats_queue = []
            self.stats_index = 0
        if release_reset:
            dut.rst_n.value = 1
            self.outstanding = 0
        if read:
            dut.rd_start.value = 1
        if write:
            dut.wr_start.value = 1
        await FallingEdge(dut.clk)
        if read:
            dut.rd_start.value = 0
        if write:
            dut.wr_start.value = 0
        if read:
            for name in READ_STREAMS:
                self.taking[name] = name in frame.used()
        if write:
            self.out_queue = [(x, y) for y in range(frame.height) for x in range(frame.width)]
            self.out_queue.reverse()
            self.stats_queue = list(record)

    async def start_read(self, frame):
        await self.start_frame(frame, read=True, write=False)

    async def start_write(self, frame, record):
        await self.start_frame(frame, record, read=False, write=True)

    def quiet(self):
        """Frame control stops taking and sending"""
        for name in READ_STREAMS:
            self.taking[name] = False
        self.out_queue = []
        self.stats_queue = []

    async def stop(self, read=True, write=True):
        await FallingEdge(self.dut.clk)
        self.quiet()
        self.dut.rd_stop.value = int(read)
        self.dut.wr_stop.value = int(write)
        await FallingEdge(self.dut.clk)
        self.dut.rd_stop.value = 0
        self.dut.wr_stop.value = 0

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return True
            await FallingEdge(self.dut.clk)
        self.fail(f"timed out after {limit} cycles waiting for {what}")
        return False

    # Per-cycle drivers and monitors

    def pixel_of(self, x, y):
        return (x * 7 + y * 131 + (x >> 3) * 29) & 0xFFF

    async def _run(self):
        dut = self.dut
        clock_fall = FallingEdge(dut.clk)
        read_only = ReadOnly()
        stats_valid = False
        while True:
            await clock_fall
            self.cycle += 1

            # Take pixels, each head on its own or all together
            heads = {name: (int(getattr(dut, f"{name}_valid").value), getattr(dut, f"{name}_data"))
                     for name in READ_STREAMS}
            active = [name for name in READ_STREAMS if self.taking[name]]
            together = (self.lockstep and active and all(heads[n][0] for n in active))
            for name in READ_STREAMS:
                valid, data = heads[name]
                take = False
                if self.taking[name] and valid:
                    if self.lockstep:
                        take = together
                    else:
                        take = self.rng.random() >= self.take_gap
                if take:
                    self.taken[name].append(int(data.value))
                    if self.first_take is None:
                        self.first_take = self.cycle
                    self.last_take = self.cycle
                getattr(dut, f"{name}_take").value = int(take)

            # Send an output pixel, taking a credit at the first pixel of each beat
            send = False
            if self.out_queue and self.rng.random() >= self.out_gap:
                x, y = self.out_queue[-1]
                if x % 8 != 0:
                    send = True
                elif self.credits > 0:
                    self.credits -= 1
                    send = True
                if send:
                    self.out_queue.pop()
                    dut.out_x.value = x
                    dut.out_y.value = y
                    dut.out_pixel.value = self.pixel_of(x, y)
            dut.out_valid.value = int(send)

            # Offer the record once every pixel is out, holding each beat until it is taken
            if not stats_valid and self.stats_index < len(self.stats_queue) and not self.out_queue:
                stats_valid = self.rng.random() >= self.stats_gap
            if self.stats_index >= len(self.stats_queue):
                stats_valid = False
            if stats_valid:
                dut.stats_data.value = self.stats_queue[self.stats_index]
                dut.stats_last.value = int(self.stats_index == len(self.stats_queue) - 1)
            dut.stats_valid.value = int(stats_valid)

            # Sample the handshakes of the coming edge, none while in reset
            await read_only
            if not int(dut.rst_n.value):
                continue
            if stats_valid and int(dut.stats_ready.value):
                self.stats_index += 1
                stats_valid = False
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.outstanding += 1
                self.ar_count += 1
                self.max_outstanding = max(self.max_outstanding, self.outstanding)
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
                self.outstanding -= 1
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.b_cycles.append(self.cycle)
            if int(dut.rd_error.value):
                self.rd_errors.append((self.cycle, int(dut.rd_error_stream.value), int(dut.rd_error_resp.value)))
            if int(dut.wr_error.value):
                self.wr_errors.append((self.cycle, int(dut.wr_error_stream.value), int(dut.wr_error_resp.value)))
            if int(dut.wr_done.value):
                self.done_cycles.append(self.cycle)
            if int(dut.wr_credit.value):
                self.credits += 1
                self.credit_count += 1
                if self.credits > OUT_BEATS:
                    self.fail(f"credit {self.credits} above {OUT_BEATS} at cycle {self.cycle}")

    # Checks

    def check_pixels(self, frame, expected):
        for name in frame.used():
            got = self.taken[name]
            want = expected[name]
            if got != want:
                mismatch = next((i for i, (a, b) in enumerate(zip(got, want)) if a != b), min(len(got), len(want)))
                self.fail(f"{name}: {len(got)} pixels taken, {len(want)} expected, first difference at "
                          f"pixel {mismatch} (x {mismatch % frame.width}, y {mismatch // frame.width})")

    def check_read_bursts(self, frame, reads):
        for name in READ_STREAMS:
            seen = [(b.address, b.beats) for b in reads if region_of(b.address) == name]
            want = frame.expected_bursts(name) if name in frame.used() else []
            if seen != want:
                self.fail(f"{name}: bursts {seen[:4]} ... ({len(seen)}) differ from {want[:4]} ... ({len(want)})")

    def expected_row(self, y, width):
        data = bytearray()
        for x in range(width):
            data += self.pixel_of(x, y).to_bytes(2, "little")
        return bytes(data)

    def check_output(self, frame):
        for y in range(frame.height):
            address = frame.row_address("out", y)
            got = self.dram.fetch(address, 2 * frame.width)
            want = self.expected_row(y, frame.width)
            if got != want:
                byte = next(i for i, (a, b) in enumerate(zip(got, want)) if a != b)
                self.fail(f"output row {y} at 0x{address:08x} differs from pixel {byte // 2}: "
                          f"{got[byte:byte + 8].hex()} written, {want[byte:byte + 8].hex()} expected")
            gap = frame.stride["out"] - 2 * frame.width
            if self.dram.fetch(address + 2 * frame.width, gap) != bytes([FILL]) * gap:
                self.fail(f"bytes past output row {y} were written")
        if self.dram.fetch(frame.base["out"] - BEAT, BEAT) != bytes([FILL]) * BEAT:
            self.fail("bytes before the output frame were written")
