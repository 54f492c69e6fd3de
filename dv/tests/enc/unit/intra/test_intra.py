"""Intra prediction and neighbour records against the model's predictors"""

import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from encmodel.predict import (EDGE_CORNER, chroma_prediction, intra4x4_modes_available,  # noqa: E402
                              intra4x4_predictions, intra16x16_prediction)

CLOCK_NS = 2
FRAME_I = 1
PRED_I16, PRED_CHROMA, PRED_I4 = 0, 1, 2
KIND_I4X4, KIND_I16, KIND_PCM, KIND_INTER, KIND_SKIP = 0, 1, 2, 3, 4
I4_DC = 2
TIMEOUT_CYCLES = 2000


def pack_row(values):
    """Sample k in byte k"""
    return int.from_bytes(bytes(int(v) for v in values), "little")


def block_origin(block):
    """Top-left sample of a 4x4 block from its luma4x4BlkIdx"""
    x = 8 * ((block >> 2) & 1) + 4 * (block & 1)
    y = 8 * (block >> 3) + 4 * ((block >> 1) & 1)
    return x, y


def block_index(x, y):
    """luma4x4BlkIdx of the block holding sample (x, y) of the MB"""
    return 8 * (y // 8) + 4 * (x // 8) + 2 * ((y % 8) // 4) + (x % 8) // 4


def field(bits, low, width):
    """A field of a binary string, most significant bit first; None when it holds X or Z"""
    text = bits[len(bits) - low - width:len(bits) - low]
    return int(text, 2) if all(bit in "01" for bit in text) else None


def signed16(value):
    return None if value is None else value - ((value & 0x8000) << 1)


def unpack_neighbour(bits):
    """Fields of nb_info_t: avail, kind, mv (y, x) and four edge modes"""
    return {"avail": field(bits, 51, 1), "kind": field(bits, 48, 3),
            "mv": (signed16(field(bits, 16, 16)), signed16(field(bits, 32, 16))),
            "modes": [field(bits, 4 * index, 4) for index in range(4)]}


class Coded:
    """What mode decision committed for one MB"""

    def __init__(self, rng):
        self.kind = rng.choice([KIND_I4X4, KIND_I4X4, KIND_I16, KIND_PCM, KIND_INTER, KIND_SKIP])
        if self.kind == KIND_I4X4:
            self.modes = [rng.randrange(9) for _ in range(16)]
        else:
            self.modes = [I4_DC] * 16
        if self.kind in (KIND_INTER, KIND_SKIP):
            self.mv = (rng.randint(-128, 127), rng.randint(-96, 95))
        else:
            self.mv = (0, 0)

    def right_modes(self):
        return [self.modes[block_index(12, 4 * row)] for row in range(4)]

    def bottom_modes(self):
        return [self.modes[block_index(4 * column, 12)] for column in range(4)]


class Bench:
    """Mode decision around the intra unit, with the frame's reconstruction kept beside it"""

    def __init__(self, dut, seed, width, height, slice_rows=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.width = width
        self.height = height
        self.mb_cols = width // 16
        self.mb_rows = (height + 15) // 16
        self.slice_rows = slice_rows
        self.rec_y = np.zeros((16 * self.mb_rows, width), dtype=np.int64)
        self.rec_c = np.zeros((2, 8 * self.mb_rows, width // 2), dtype=np.int64)
        self.coded = {}
        self.errors = []
        self.checked = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for name in ("rst_n", "frame_start", "frame_running", "mb_start", "req_valid", "blk_valid",
                     "commit_valid", "rec_wr_valid", "rec_wr_chroma", "rec_commit", "frame_type",
                     "frame_width", "frame_height", "frame_slice_rows", "pos_addr", "pos_mx", "pos_my",
                     "pos_flags", "req_kind", "req_mode", "req_block", "blk_index", "blk_data", "commit_kind",
                     "commit_mv_x", "commit_mv_y", "commit_modes", "rec_wr_row", "rec_wr_mx", "rec_wr_data"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        dut.frame_type.value = FRAME_I
        dut.frame_width.value = self.width
        dut.frame_height.value = self.height
        dut.frame_slice_rows.value = self.slice_rows
        dut.frame_start.value = 1
        dut.frame_running.value = 1
        await FallingEdge(dut.clk)
        dut.frame_start.value = 0

    # Neighbour availability, as frame control gives it

    def slice_of(self, my):
        rows = self.slice_rows
        return 0 if rows == 0 or rows >= self.mb_rows else my // rows

    def availability(self, mx, my):
        a = mx > 0
        b = my > 0 and self.slice_of(my - 1) == self.slice_of(my)
        c = b and mx < self.mb_cols - 1
        d = a and b
        return a, b, c, d

    def check(self, what, seen, expected):
        self.checked += 1
        if seen != expected:
            self.errors.append(f"{what}: seen {seen}, expected {expected}")

    async def wait_for(self, signal, what):
        for _ in range(TIMEOUT_CYCLES):
            await ReadOnly()
            if signal.value == 1:
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"timed out waiting for {what}")

    async def request(self, kind, mode, block=0):
        """One prediction request; returns its rows and availability flags"""
        dut = self.dut
        dut.req_valid.value = 1
        dut.req_kind.value = kind
        dut.req_mode.value = mode
        dut.req_block.value = block
        await self.wait_for(dut.req_ready, f"req_ready for kind {kind} mode {mode}")
        await FallingEdge(dut.clk)
        dut.req_valid.value = 0
        rows = []
        flags = []
        for _ in range(TIMEOUT_CYCLES):
            await ReadOnly()
            if dut.pred_valid.value == 1:
                if int(dut.pred_row.value) != len(rows):
                    self.errors.append(f"kind {kind} mode {mode}: row {int(dut.pred_row.value)} "
                                       f"where {len(rows)} was due")
                rows.append(field(str(dut.pred_data.value), 0, 128))
                flags.append(field(str(dut.pred_avail.value), 0, 1))
                if dut.pred_last.value == 1:
                    await FallingEdge(dut.clk)
                    return rows, flags
            await FallingEdge(dut.clk)
        raise AssertionError(f"no prediction for kind {kind} mode {mode}")

    def check_prediction(self, what, rows, flags, expected, available, row_count):
        if len(rows) != row_count:
            self.errors.append(f"{what}: {len(rows)} rows where {row_count} were due")
            return
        self.check(f"{what} pred_avail", flags[0], int(available))
        if available:
            for row, data in enumerate(rows):
                seen = "unknown" if data is None else data.to_bytes(16, "little").hex(" ")
                self.check(f"{what} row {row}", seen, expected[row].to_bytes(16, "little").hex(" "))

    def luma_edges(self, mx, my):
        _, b, _, _ = self.availability(mx, my)
        x0, y0 = 16 * mx, 16 * my
        top = self.rec_y[y0 - 1, x0:x0 + 16] if b else None
        left = self.rec_y[y0:y0 + 16, x0 - 1] if mx > 0 else None
        corner = int(self.rec_y[y0 - 1, x0 - 1]) if b and mx > 0 else None
        return top, left, corner

    def chroma_edges(self, mx, my, component):
        _, b, _, _ = self.availability(mx, my)
        x0, y0 = 8 * mx, 8 * my
        plane = self.rec_c[component]
        top = plane[y0 - 1, x0:x0 + 8] if b else None
        left = plane[y0:y0 + 8, x0 - 1] if mx > 0 else None
        corner = int(plane[y0 - 1, x0 - 1]) if b and mx > 0 else None
        return top, left, corner

    async def check_i16(self, mx, my):
        top, left, corner = self.luma_edges(mx, my)
        needs = {0: top is not None, 1: left is not None, 2: True,
                 3: top is not None and left is not None and corner is not None}
        for mode in range(4):
            rows, flags = await self.request(PRED_I16, mode)
            expected = None
            if needs[mode]:
                block = intra16x16_prediction(mode, top, left, corner)
                expected = [pack_row(block[row]) for row in range(16)]
            self.check_prediction(f"MB ({mx}, {my}) I16 mode {mode}", rows, flags, expected, needs[mode], 16)

    async def check_chroma(self, mx, my):
        edges = [self.chroma_edges(mx, my, component) for component in range(2)]
        top, left, corner = edges[0]
        needs = {0: True, 1: left is not None, 2: top is not None,
                 3: top is not None and left is not None and corner is not None}
        for mode in range(4):
            rows, flags = await self.request(PRED_CHROMA, mode)
            expected = None
            if needs[mode]:
                cb, cr = (chroma_prediction(mode, *edges[component]) for component in range(2))
                expected = []
                for row in range(8):
                    pairs = np.empty(16, dtype=np.int64)
                    pairs[0::2] = cb[row]
                    pairs[1::2] = cr[row]
                    expected.append(pack_row(pairs))
            self.check_prediction(f"MB ({mx}, {my}) chroma mode {mode}", rows, flags, expected, needs[mode], 8)

    async def check_i4(self, mx, my):
        """Every mode of every block, writing a random reconstruction of each block after it"""
        dut = self.dut
        a, b, c, _ = self.availability(mx, my)
        x0, y0 = 16 * mx, 16 * my

        # Set up the work area: row above with above right, left column, corner
        work = np.zeros((17, 25), dtype=np.int64)
        if b:
            work[0, 1:17] = self.rec_y[y0 - 1, x0:x0 + 16]
        if c:
            work[0, 17:25] = self.rec_y[y0 - 1, x0 + 16:x0 + 24]
        if a:
            work[1:17, 0] = self.rec_y[y0:y0 + 16, x0 - 1]
            if b:
                work[0, 0] = self.rec_y[y0 - 1, x0 - 1]

        for block in range(16):
            x, y = block_origin(block)
            top = y > 0 or b
            left = x > 0 or a
            corner = (x > 0 or a) and (y > 0 or b)
            if y == 0:
                top_right = b if x + 4 < 16 else c
            elif x + 4 >= 16:
                top_right = False
            else:
                top_right = block_index(x + 4, y - 1) < block

            # Gather the edge, replacing an unavailable top right by p[3, -1]
            edge = np.empty(13, dtype=np.int64)
            edge[:EDGE_CORNER] = work[y + 4:y:-1, x]
            edge[EDGE_CORNER] = work[y, x]
            edge[EDGE_CORNER + 1:EDGE_CORNER + 5] = work[y, x + 1:x + 5]
            edge[EDGE_CORNER + 5:] = work[y, x + 5:x + 9] if top_right else work[y, x + 4]
            predictions = intra4x4_predictions(edge, top, left)
            available = intra4x4_modes_available(top, left, corner)

            for mode in range(9):
                rows, flags = await self.request(PRED_I4, mode, block)
                expected = [pack_row(predictions[mode].reshape(16))]
                self.check_prediction(f"MB ({mx}, {my}) I4 block {block} mode {mode}", rows, flags, expected,
                                      bool(available[mode]), 1)

            # Write the block's reconstruction
            samples = np.array([self.rng.randrange(256) for _ in range(16)], dtype=np.int64).reshape(4, 4)
            work[y + 1:y + 5, x + 1:x + 5] = samples
            dut.blk_valid.value = 1
            dut.blk_index.value = block
            dut.blk_data.value = pack_row(samples.reshape(16))
            await FallingEdge(dut.clk)
            dut.blk_valid.value = 0

    def check_neighbours(self, mx, my):
        dut = self.dut
        a, b, c, d = self.availability(mx, my)
        records = {"a": (a, (mx - 1, my), "right"), "b": (b, (mx, my - 1), "bottom"),
                   "c": (c, (mx + 1, my - 1), "bottom"), "d": (d, (mx - 1, my - 1), "bottom")}
        for name, (avail, where, edge) in records.items():
            seen = unpack_neighbour(str(getattr(dut, f"nb_{name}").value))
            self.check(f"MB ({mx}, {my}) nb_{name}.avail", seen["avail"], int(avail))
            if not avail:
                continue
            coded = self.coded[where]
            modes = coded.right_modes() if edge == "right" else coded.bottom_modes()
            self.check(f"MB ({mx}, {my}) nb_{name} of MB {where}",
                       (seen["kind"], seen["mv"], seen["modes"]), (coded.kind, coded.mv, modes))

    async def code_mb(self, mx, my, full=True):
        dut = self.dut
        a, b, c, d = self.availability(mx, my)
        last_column = mx == self.mb_cols - 1
        last_row = my == self.mb_rows - 1
        first_in_slice = mx == 0 and (my == 0 or not b)
        flags = [first_in_slice, last_column and (last_row or self.slice_of(my + 1) != self.slice_of(my)),
                 last_column and last_row, a, b, c, d]

        # Start the MB and wait for its neighbours
        dut.mb_start.value = 1
        dut.pos_addr.value = my * self.mb_cols + mx
        dut.pos_mx.value = mx
        dut.pos_my.value = my
        dut.pos_flags.value = sum(int(flag) << (6 - bit) for bit, flag in enumerate(flags))
        await FallingEdge(dut.clk)
        dut.mb_start.value = 0
        await self.wait_for(dut.nb_valid, f"nb_valid at MB ({mx}, {my})")
        self.check_neighbours(mx, my)
        await FallingEdge(dut.clk)

        # Evaluate the predictions
        await self.check_i16(mx, my)
        if full:
            await self.check_i4(mx, my)
        await self.check_chroma(mx, my)

        # Write the final reconstruction rows, then commit
        x0, y0 = 16 * mx, 16 * my
        luma = np.array([[self.rng.randrange(256) for _ in range(16)] for _ in range(16)], dtype=np.int64)
        chroma = np.array([[[self.rng.randrange(256) for _ in range(8)] for _ in range(8)] for _ in range(2)],
                          dtype=np.int64)
        self.rec_y[y0:y0 + 16, x0:x0 + 16] = luma
        self.rec_c[:, y0 // 2:y0 // 2 + 8, x0 // 2:x0 // 2 + 8] = chroma
        dut.rec_wr_mx.value = mx
        for row in range(24):
            dut.rec_wr_valid.value = 1
            dut.rec_wr_chroma.value = int(row >= 16)
            dut.rec_wr_row.value = row if row < 16 else row - 16
            if row < 16:
                dut.rec_wr_data.value = pack_row(luma[row])
            else:
                pairs = np.empty(16, dtype=np.int64)
                pairs[0::2] = chroma[0, row - 16]
                pairs[1::2] = chroma[1, row - 16]
                dut.rec_wr_data.value = pack_row(pairs)
            await FallingEdge(dut.clk)
        dut.rec_wr_valid.value = 0

        coded = Coded(self.rng)
        self.coded[(mx, my)] = coded
        dut.commit_valid.value = 1
        dut.rec_commit.value = 1
        dut.commit_kind.value = coded.kind
        dut.commit_mv_x.value = coded.mv[0] & 0xFFFF
        dut.commit_mv_y.value = coded.mv[1] & 0xFFFF
        dut.commit_modes.value = sum(mode << (4 * block) for block, mode in enumerate(coded.modes))
        await FallingEdge(dut.clk)
        dut.commit_valid.value = 0
        dut.rec_commit.value = 0
        for _ in range(self.rng.randrange(3)):
            await FallingEdge(dut.clk)

    async def run(self, full=lambda mx, my: True):
        await self.start()
        for my in range(self.mb_rows):
            for mx in range(self.mb_cols):
                await self.code_mb(mx, my, full(mx, my))
            self.dut._log.info(f"MB row {my} of {self.mb_rows} done, {self.checked} checks")
        for error in self.errors[:20]:
            self.dut._log.error(error)
        assert not self.errors, f"{len(self.errors)} mismatches"
        assert self.checked > 0, "nothing checked"
        self.dut._log.info(f"{self.checked} checks match the model")


@cocotb.test()
async def test_corners_and_edges(dut):
    """Every mode of every predictor at each MB of a 3x3 frame: corners, edges and the middle"""
    await Bench(dut, 1, 48, 48).run()


@cocotb.test()
async def test_slice_rows(dut):
    """Two-row slices, so that rows 2 and 4 start a slice and lose B, C and D"""
    await Bench(dut, 2, 64, 80, slice_rows=2).run(lambda mx, my: mx in (0, 1, 3))


@cocotb.test()
async def test_full_width(dut):
    """A frame as wide as the 256-wide build allows, so that the line store fills"""
    width = min(256, int(dut.max_width.value))
    await Bench(dut, 3, width, 48).run(lambda mx, my: mx in (0, 7, width // 16 - 1))
