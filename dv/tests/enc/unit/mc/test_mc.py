"""Motion compensation and reference window against the model's interpolation"""

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from encmodel.predict import chroma_prediction_inter, luma_prediction  # noqa: E402

CLOCK_NS = 2
FRAME_P = 2
BEAT_BYTES = 16
REACH_X = (-128, 127)
REACH_Y = (-96, 95)
LUMA_BASE = 0x0010_0000
CHROMA_BASE = 0x0080_0000
POISON = 0xA5
TIMEOUT_CYCLES = 20000
MAX_OUTSTANDING = 16


def pack_row(values):
    """Sample k of a row in byte k of the beat"""
    return int.from_bytes(bytes(int(v) for v in values), "little")


def random_vector(rng):
    return rng.randint(*REACH_X), rng.randint(*REACH_Y)


def phase_vector(rng, fx, fy, step):
    """A vector inside the reach whose fraction is (fx, fy) in units of 1/step"""
    x = rng.randint(REACH_X[0] // step, REACH_X[1] // step - 1) * step + fx
    y = rng.randint(REACH_Y[0] // step, REACH_Y[1] // step - 1) * step + fy
    return x, y


class Frame:
    """A reference frame in NV12 and its place in memory"""

    def __init__(self, rng, width, height):
        self.width = width
        self.height = height
        self.mb_cols = width // 16
        self.mb_rows = (height + 15) // 16
        self.stride = ((width + 63) // 64) * 64 + 64
        rows = 16 * self.mb_rows
        self.luma = np.array([[rng.randrange(256) for _ in range(width)] for _ in range(rows)], dtype=np.int64)
        self.cb = np.array([[rng.randrange(256) for _ in range(width // 2)] for _ in range(rows // 2)],
                           dtype=np.int64)
        self.cr = np.array([[rng.randrange(256) for _ in range(width // 2)] for _ in range(rows // 2)],
                           dtype=np.int64)

    def beat(self, address):
        """The 16 bytes at an address, and whether they lie inside a plane's read area"""
        offset = address - LUMA_BASE
        if 0 <= offset < self.stride * 16 * self.mb_rows:
            row, column = divmod(offset, self.stride)
            if column + BEAT_BYTES <= self.width:
                return pack_row(self.luma[row, column:column + BEAT_BYTES]), True
        offset = address - CHROMA_BASE
        if 0 <= offset < self.stride * 8 * self.mb_rows:
            row, column = divmod(offset, self.stride)
            if column + BEAT_BYTES <= self.width:
                pairs = np.empty(BEAT_BYTES, dtype=np.int64)
                pairs[0::2] = self.cb[row, column // 2:column // 2 + 8]
                pairs[1::2] = self.cr[row, column // 2:column // 2 + 8]
                return pack_row(pairs), True
        return pack_row([POISON] * BEAT_BYTES), False

    def expected(self, chroma, mx, my, vector):
        """Prediction rows from the model"""
        if not chroma:
            block = luma_prediction(self.luma, 16 * mx, 16 * my, vector)
            return [pack_row(block[row]) for row in range(16)]
        cb = chroma_prediction_inter(self.cb, 8 * mx, 8 * my, vector)
        cr = chroma_prediction_inter(self.cr, 8 * mx, 8 * my, vector)
        rows = []
        for row in range(8):
            pairs = np.empty(16, dtype=np.int64)
            pairs[0::2] = cb[row]
            pairs[1::2] = cr[row]
            rows.append(pack_row(pairs))
        return rows


class Bench:
    """Frame control, mode decision and the memory around the window and motion compensation"""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.frame = None
        self.requests = deque()
        self.expected = deque()
        self.errors = []
        self.outside = 0
        self.predictions = 0
        self.gap_percent = 30

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for name in ("rst_n", "frame_start", "frame_running", "frame_stop", "fetch_take", "fetch_retire",
                     "rd_req_ready", "rd_rsp_valid", "rd_rsp_last", "cmd_valid", "cmd_chroma"):
            getattr(dut, name).value = 0
        for name in ("frame_type", "frame_width", "frame_height", "ref_luma", "ref_chroma", "ref_stride",
                     "pos_addr", "pos_mx", "pos_my", "pos_flags", "rd_rsp_data", "cmd_mv_x", "cmd_mv_y",
                     "cmd_mx", "cmd_my"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.accept_requests())
        cocotb.start_soon(self.answer_requests())
        cocotb.start_soon(self.watch_predictions())

    async def accept_requests(self):
        """Take read requests with random ready, at most sixteen outstanding as the DMA allows"""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            room = len(self.requests) < MAX_OUTSTANDING
            dut.rd_req_ready.value = int(room and self.rng.randrange(100) >= self.gap_percent)
            await ReadOnly()
            if dut.rd_req_valid.value == 1 and dut.rd_req_ready.value == 1:
                beats = int(dut.rd_req_beats.value)
                if not 1 <= beats <= 16:
                    self.errors.append(f"read request of {beats} beats")
                self.requests.append((int(dut.rd_req_addr.value), beats))

    async def answer_requests(self):
        """Return each request's beats in order, with random gaps"""
        dut = self.dut
        beat = 0
        while True:
            await FallingEdge(dut.clk)
            if self.requests and self.rng.randrange(100) >= self.gap_percent:
                address, beats = self.requests[0]
                data, inside = self.frame.beat(address + BEAT_BYTES * beat)
                if not inside:
                    self.outside += 1
                dut.rd_rsp_valid.value = 1
                dut.rd_rsp_data.value = data
                dut.rd_rsp_last.value = int(beat == beats - 1)
                beat += 1
                if beat == beats:
                    beat = 0
                    self.requests.popleft()
            else:
                dut.rd_rsp_valid.value = 0
                dut.rd_rsp_last.value = 0

    async def watch_predictions(self):
        """Compare each prediction row with the model as it leaves the unit"""
        dut = self.dut
        row_count = 0
        while True:
            await FallingEdge(dut.clk)
            if dut.pred_valid.value != 1:
                continue
            if not self.expected:
                self.errors.append("prediction row with no command")
                continue
            command, rows = self.expected[0]
            row = int(dut.pred_row.value)
            data = int(dut.pred_data.value)
            last = int(dut.pred_last.value)
            if row != row_count:
                self.errors.append(f"{command}: row {row} where {row_count} was due")
            elif data != rows[row]:
                seen = data.to_bytes(16, "little").hex(" ")
                want = rows[row].to_bytes(16, "little").hex(" ")
                self.errors.append(f"{command}: row {row} is {seen}, expected {want}")
            if last != int(row_count == len(rows) - 1):
                self.errors.append(f"{command}: pred_last {last} on row {row_count}")
            row_count += 1
            if last or row_count == len(rows):
                self.expected.popleft()
                self.predictions += 1
                row_count = 0

    async def start_frame(self, frame):
        dut = self.dut
        self.frame = frame
        await FallingEdge(dut.clk)
        dut.frame_type.value = FRAME_P
        dut.frame_width.value = frame.width
        dut.frame_height.value = frame.height
        dut.ref_luma.value = LUMA_BASE
        dut.ref_chroma.value = CHROMA_BASE
        dut.ref_stride.value = frame.stride
        dut.frame_start.value = 1
        dut.frame_running.value = 1
        await FallingEdge(dut.clk)
        dut.frame_start.value = 0

    def set_position(self, mx, my, addr):
        dut = self.dut
        frame = self.frame
        last_column = mx == frame.mb_cols - 1
        last_row = my == frame.mb_rows - 1
        flags = [mx == 0 and my == 0, last_column and last_row, last_column and last_row,
                 mx != 0, my != 0, my != 0 and not last_column, my != 0 and mx != 0]
        dut.pos_addr.value = addr
        dut.pos_mx.value = mx
        dut.pos_my.value = my
        dut.pos_flags.value = sum(int(flag) << (6 - bit) for bit, flag in enumerate(flags))

    async def wait_for(self, signal, what):
        for _ in range(TIMEOUT_CYCLES):
            await ReadOnly()
            if signal.value == 1:
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"timed out waiting for {what}")

    async def command(self, chroma, mx, my, vector):
        """Issue one command, holding it until it is taken"""
        dut = self.dut
        dut.cmd_valid.value = 1
        dut.cmd_chroma.value = int(chroma)
        dut.cmd_mv_x.value = vector[0] & 0xFFFF
        dut.cmd_mv_y.value = vector[1] & 0xFFFF
        dut.cmd_mx.value = mx
        dut.cmd_my.value = my
        await self.wait_for(dut.cmd_ready, f"cmd_ready at MB ({mx}, {my})")
        name = f"{'chroma' if chroma else 'luma'} MB ({mx}, {my}) mv ({vector[0]}, {vector[1]})"
        self.expected.append((name, self.frame.expected(chroma, mx, my, vector)))
        await FallingEdge(dut.clk)
        dut.cmd_valid.value = 0

    async def run_frame(self, frame, commands):
        """Walk the frame in raster order as frame control does, issuing each MB's commands"""
        dut = self.dut
        await self.start_frame(frame)
        addr = 0
        self.set_position(0, 0, 0)
        for my in range(frame.mb_rows):
            for mx in range(frame.mb_cols):
                await self.wait_for(dut.fetch_present, f"fetch_present at MB ({mx}, {my})")
                await FallingEdge(dut.clk)
                dut.fetch_take.value = 1
                await FallingEdge(dut.clk)
                dut.fetch_take.value = 0
                addr += 1
                if addr < frame.mb_cols * frame.mb_rows:
                    self.set_position(addr % frame.mb_cols, addr // frame.mb_cols, addr)
                for chroma, vector in commands.get((mx, my), []):
                    await self.command(chroma, mx, my, vector)
                for _ in range(TIMEOUT_CYCLES):
                    if not self.expected:
                        break
                    await FallingEdge(dut.clk)
                assert not self.expected, f"predictions of MB ({mx}, {my}) did not arrive"
                for _ in range(self.rng.randrange(3)):
                    await FallingEdge(dut.clk)
                dut.fetch_retire.value = 1
                await FallingEdge(dut.clk)
                dut.fetch_retire.value = 0
            dut._log.info(f"MB row {my} of {frame.mb_rows} done, {self.predictions} predictions checked")
        dut.frame_running.value = 0
        await ClockCycles(dut.clk, 20)

    def finish(self):
        if self.outside:
            self.errors.append(f"{self.outside} beats read outside the REF planes' read area")
        for error in self.errors[:20]:
            self.dut._log.error(error)
        assert not self.errors, f"{len(self.errors)} mismatches"
        assert self.predictions > 0, "no prediction checked"
        self.dut._log.info(f"{self.predictions} predictions match the model")


def random_commands(rng, frame, luma=2, chroma=1):
    commands = {}
    for my in range(frame.mb_rows):
        for mx in range(frame.mb_cols):
            items = [(False, random_vector(rng)) for _ in range(luma)]
            items += [(True, random_vector(rng)) for _ in range(chroma)]
            commands[(mx, my)] = items
    return commands


def every_phase(rng):
    """All sixteen luma phases and all 64 chroma phases"""
    items = [(False, phase_vector(rng, fx, fy, 4)) for fy in range(4) for fx in range(4)]
    items += [(True, phase_vector(rng, fx, fy, 8)) for fy in range(8) for fx in range(8)]
    return items


def reach_corners():
    items = []
    for x in REACH_X:
        for y in REACH_Y:
            items += [(False, (x, y)), (True, (x, y))]
    return items


@cocotb.test()
async def test_phases_middle(dut):
    """Every luma and chroma phase at MBs away from the frame edges"""
    bench = Bench(dut, 1)
    await bench.start()
    frame = Frame(bench.rng, 64, 48)
    commands = random_commands(bench.rng, frame, 1, 1)
    commands[(1, 1)] = every_phase(bench.rng)
    commands[(2, 1)] = every_phase(bench.rng)
    await bench.run_frame(frame, commands)
    bench.finish()


@cocotb.test()
async def test_frame_edges(dut):
    """Vectors at the reach from every MB of a small frame, so that coordinates clamp on every side"""
    bench = Bench(dut, 2)
    await bench.start()
    frame = Frame(bench.rng, 48, 40)
    commands = {}
    for my in range(frame.mb_rows):
        for mx in range(frame.mb_cols):
            items = reach_corners()
            items += [(False, phase_vector(bench.rng, bench.rng.randrange(4), bench.rng.randrange(4), 4))
                      for _ in range(4)]
            items += [(True, phase_vector(bench.rng, bench.rng.randrange(8), bench.rng.randrange(8), 8))
                      for _ in range(4)]
            commands[(mx, my)] = items
    await bench.run_frame(frame, commands)
    bench.finish()


@cocotb.test()
async def test_reach(dut):
    """Vectors at and next to the window's reach at every luma phase, inside a larger frame"""
    bench = Bench(dut, 3)
    await bench.start()
    frame = Frame(bench.rng, 128, 112)
    commands = random_commands(bench.rng, frame, 1, 0)
    items = []
    for x in (-128, -127, -126, -125, 124, 125, 126, 127):
        for y in (-96, -95, -94, -93, 92, 93, 94, 95):
            items.append((False, (x, y)))
    commands[(3, 3)] = items
    commands[(4, 3)] = [(True, (x, y)) for x in (-128, -121, 120, 127) for y in (-96, -89, 88, 95)]
    await bench.run_frame(frame, commands)
    bench.finish()


@cocotb.test()
async def test_ring_wrap(dut):
    """Ten MB rows, so that the window's bank ring wraps, then a second frame"""
    bench = Bench(dut, 4)
    await bench.start()
    for index in range(2):
        frame = Frame(bench.rng, 80, 160 - 16 * index)
        await bench.run_frame(frame, random_commands(bench.rng, frame))
        dut._log.info(f"frame {index} done")
    bench.finish()


@cocotb.test()
async def test_full_width(dut):
    """A frame as wide as the 256-wide build allows, with no gaps in the memory answers"""
    bench = Bench(dut, 5)
    await bench.start()
    bench.gap_percent = 0
    width = min(256, int(dut.max_width.value))
    frame = Frame(bench.rng, width, 32)
    await bench.run_frame(frame, random_commands(bench.rng, frame, 1, 1))
    bench.finish()
