"""Transform unit tests against the integer reference of ITU-T H.264."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import tq_reference as ref

LVL_LATENCY = 8
REC_LATENCY = 12
DC_ROWS = (ref.ROW_LUMA_DC, ref.ROW_CHROMA_DC)
LIVE_KINDS = (ref.TQ_I4, ref.TQ_INTER_LUMA)
DRAIN_CYCLES = 120
CYCLES_PER_BLOCK = 4


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


def unpack(word, width, count, signed):
    values = []
    for index in range(count):
        value = (word >> (width * index)) & ((1 << width) - 1)
        if signed and value >> (width - 1):
            value -= 1 << width
        values.append(value)
    return values


def make_block(rng, style):
    """Source and prediction of one 4x4 block, returned as residual and prediction."""
    if style == "uniform":
        source = [rng.randint(0, 255) for _ in range(16)]
        pred = [rng.randint(0, 255) for _ in range(16)]
    elif style == "plus":
        source, pred = [255] * 16, [0] * 16
    elif style == "minus":
        source, pred = [0] * 16, [255] * 16
    elif style == "checker":
        source = [255 if (p // 4 + p % 4) % 2 else 0 for p in range(16)]
        pred = [255 - s for s in source]
    elif style == "stripes":
        source = [255 if (p % 4) in (0, 3) else 0 for p in range(16)]
        pred = [255 - s for s in source]
    else:
        pred = [rng.randint(20, 235) for _ in range(16)]
        source = [min(255, max(0, p + rng.randint(-6, 6))) for p in pred]
    return [s - p for s, p in zip(source, pred)], pred


STYLES = ["uniform", "plus", "minus", "checker", "stripes", "noise"]


class Pass:
    def __init__(self, kind, qp, offset, blocks):
        self.kind = kind
        self.qp = qp
        self.offset = offset
        self.blocks = blocks
        self.rows, self.recs = ref.run_pass(kind, blocks, qp, offset)
        self.ac_rows_seen = 0
        self.dc_row_seen = False


def make_pass(rng, kind, qp, offset, style=None, block=None):
    if kind == ref.TQ_I4:
        numbers = [block if block is not None else rng.randrange(16)]
    elif kind in ref.CHROMA_KINDS:
        numbers = list(range(16, 24))
    else:
        numbers = list(range(16))
    blocks = []
    for number in numbers:
        residual, pred = make_block(rng, style or rng.choice(STYLES))
        blocks.append((number, residual, pred))
    return Pass(kind, qp, offset, blocks)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.queue = deque()
        self.offset = 0
        self.gap_chance = 0.0
        self.rng = random.Random(1)
        self.reset_expectations()
        self.errors = []
        self.clamped = 0
        self.checked_rows = 0
        self.checked_recs = 0

    def reset_expectations(self):
        self.lvl_expected = deque()
        self.dc_expected = deque()
        self.live_expected = deque()
        self.held_expected = deque()

    def fail(self, message):
        if len(self.errors) < 20:
            self.dut._log.error(message)
        self.errors.append(message)

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, "ns").start())
        self.idle_inputs()
        self.dut.chroma_qp_offset.value = 0
        self.dut.rst_n.value = 0
        cocotb.start_soon(self.count_cycles())
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self.drive())
        cocotb.start_soon(self.monitor())

    def idle_inputs(self):
        self.dut.in_valid.value = 0
        self.dut.in_kind.value = 0
        self.dut.in_block.value = 0
        self.dut.in_last.value = 0
        self.dut.in_qp.value = 0
        self.dut.in_residual.value = 0
        self.dut.in_pred.value = 0

    async def count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    def send(self, item):
        for index, (number, residual, pred) in enumerate(item.blocks):
            self.queue.append((item, number, residual, pred, index == len(item.blocks) - 1))

    async def drive(self):
        offering = False
        while True:
            await FallingEdge(self.dut.clk)
            if not self.queue or (not offering and self.rng.random() < self.gap_chance):
                self.idle_inputs()
                offering = False
                continue
            offering = True
            item, number, residual, pred, last = self.queue[0]
            self.dut.chroma_qp_offset.value = item.offset & 0x1F
            self.dut.in_valid.value = 1
            self.dut.in_kind.value = item.kind
            self.dut.in_block.value = number
            self.dut.in_last.value = int(last)
            self.dut.in_qp.value = item.qp
            self.dut.in_residual.value = pack(residual, 9)
            self.dut.in_pred.value = pack(pred, 8)
            await ReadOnly()
            if int(self.dut.rst_n.value) and int(self.dut.in_ready.value):
                self.queue.popleft()
                self.accepted(item, number, last, self.cycle)
                offering = False

    def accepted(self, item, number, last, cycle):
        row = (ref.ROW_CB + number - 16) if item.kind in ref.CHROMA_KINDS else ref.ROW_LUMA + number
        self.lvl_expected.append((item, row, cycle))
        rec = (item, number, last, cycle)
        if item.kind in LIVE_KINDS:
            self.live_expected.append(rec)
        else:
            self.held_expected.append(rec)
            if last:
                self.dc_expected.append(item)

    async def monitor(self):
        while True:
            await FallingEdge(self.dut.clk)
            if not int(self.dut.rst_n.value):
                continue
            if int(self.dut.lvl_valid.value):
                self.check_lvl()
            if int(self.dut.rec_valid.value):
                self.check_rec()

    def check_lvl(self):
        row = int(self.dut.lvl_row.value)
        data = unpack(int(self.dut.lvl_data.value), 16, 16, True)
        count = int(self.dut.lvl_count.value)
        if row in DC_ROWS:
            if not self.dc_expected:
                self.fail(f"cycle {self.cycle}: DC row {row} with none expected")
                return
            item = self.dc_expected.popleft()
            if item.ac_rows_seen != len(item.blocks):
                self.fail(f"cycle {self.cycle}: DC row {row} before its {len(item.blocks)} AC rows")
            item.dc_row_seen = True
        else:
            if not self.lvl_expected:
                self.fail(f"cycle {self.cycle}: row {row} with none expected")
                return
            item, expected_row, accepted = self.lvl_expected.popleft()
            item.ac_rows_seen += 1
            if self.cycle - accepted != LVL_LATENCY:
                self.fail(f"cycle {self.cycle}: row {row} after {self.cycle - accepted} cycles")
            if row != expected_row:
                self.fail(f"cycle {self.cycle}: row {row}, expected {expected_row}")
                return
        levels, expected_count = item.rows[row]
        self.clamped += sum(1 for v in levels if abs(v) == ref.LEVEL_LIMIT)
        self.checked_rows += 1
        if data != levels or count != expected_count:
            self.fail(f"cycle {self.cycle}: kind {item.kind} QP {item.qp} offset {item.offset} row {row}: "
                      f"levels {data} count {count}, expected {levels} count {expected_count}")

    def check_rec(self):
        number = int(self.dut.rec_block.value)
        samples = unpack(int(self.dut.rec_data.value), 8, 16, False)
        last = int(self.dut.rec_last.value)
        held = self.held_expected and self.held_expected[0][0].dc_row_seen and (
            not self.live_expected or self.live_expected[0][3] + REC_LATENCY != self.cycle)
        if held:
            item, expected_number, expected_last, _ = self.held_expected.popleft()
        elif self.live_expected:
            item, expected_number, expected_last, accepted = self.live_expected.popleft()
            if self.cycle - accepted != REC_LATENCY:
                self.fail(f"cycle {self.cycle}: block {number} back after {self.cycle - accepted} cycles")
        else:
            self.fail(f"cycle {self.cycle}: block {number} with none expected")
            return
        self.checked_recs += 1
        if number != expected_number or last != int(expected_last):
            self.fail(f"cycle {self.cycle}: block {number} last {last}, expected {expected_number} "
                      f"last {int(expected_last)}")
            return
        if samples != item.recs[number]:
            self.fail(f"cycle {self.cycle}: kind {item.kind} QP {item.qp} offset {item.offset} "
                      f"block {number}: {samples}, expected {item.recs[number]}")

    async def drain(self):
        """Wait for the queue to empty within a bound, then for the pipeline to empty."""
        limit = CYCLES_PER_BLOCK * len(self.queue) + DRAIN_CYCLES
        waited = 0
        while self.queue and waited < limit:
            await RisingEdge(self.dut.clk)
            waited += 1
        if self.queue:
            self.fail(f"{len(self.queue)} blocks still refused after {limit} cycles")
            self.queue.clear()
        for _ in range(DRAIN_CYCLES):
            await RisingEdge(self.dut.clk)

    def finish(self, name):
        pending = (len(self.lvl_expected) + len(self.dc_expected) + len(self.live_expected) +
                   len(self.held_expected))
        if pending:
            self.fail(f"{pending} expected beats never came")
        self.dut._log.info(f"{name}: {self.checked_rows} rows and {self.checked_recs} blocks checked, "
                           f"{self.clamped} clamped levels, {len(self.errors)} errors")
        assert self.checked_rows > 0 and self.checked_recs > 0, "nothing was checked"
        assert not self.errors, self.errors[0]


async def wait_for_rec(bench, item):
    """Wait until every block of a pass is back, as the I4x4 loop does."""
    for _ in range(DRAIN_CYCLES):
        if not bench.queue and not any(entry[0] is item for entry in bench.live_expected):
            return
        await RisingEdge(bench.dut.clk)
    bench.fail("an I4x4 block did not come back")


@cocotb.test()
async def test_i4_latency(dut):
    """I4x4 blocks one at a time and back to back at every QP, with exact latencies"""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(11)
    for qp in range(52):
        if qp % 13 == 0:
            dut._log.info(f"I4x4 blocks at QP {qp}")
        for block in range(4):
            item = make_pass(rng, ref.TQ_I4, qp, 0, block=rng.randrange(16))
            bench.send(item)
            await wait_for_rec(bench, item)
        for block in range(16):
            bench.send(make_pass(rng, ref.TQ_I4, qp, 0, block=block))
    await bench.drain()
    bench.finish("test_i4_latency")


@cocotb.test()
async def test_final_passes(dut):
    """Intra and inter final passes of whole MBs at every QP and random chroma offsets"""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(12)
    for qp in range(52):
        offset = rng.randint(-12, 12)
        if qp % 13 == 0:
            dut._log.info(f"final passes at QP {qp}")
        bench.send(make_pass(rng, ref.TQ_I16_LUMA, qp, offset))
        bench.send(make_pass(rng, ref.TQ_INTRA_CHROMA, qp, offset))
        bench.send(make_pass(rng, ref.TQ_INTER_LUMA, qp, offset))
        bench.send(make_pass(rng, ref.TQ_INTER_CHROMA, qp, offset))
    await bench.drain()
    bench.finish("test_final_passes")


@cocotb.test()
async def test_extremes(dut):
    """Residuals of +-255, checkerboards and stripes on every pass kind, hitting the level clamp"""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(13)
    kinds = [ref.TQ_I4, ref.TQ_INTER_LUMA, ref.TQ_I16_LUMA, ref.TQ_INTRA_CHROMA, ref.TQ_INTER_CHROMA]
    for qp in list(range(0, 52, 3)) + [51]:
        if qp % 12 == 0:
            dut._log.info(f"extreme residuals at QP {qp}")
        for style in ("plus", "minus", "checker", "stripes"):
            for kind in kinds:
                bench.send(make_pass(rng, kind, qp, rng.choice([-12, 0, 12]), style=style))
    await bench.drain()
    bench.finish("test_extremes")
    assert bench.clamped > 0, "no level reached the clamp"


@cocotb.test()
async def test_random_streams(dut):
    """Random mixes of passes with idle gaps, overlapping MBs and the DC group stall"""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(14)
    bench.gap_chance = 0.2
    kinds = [ref.TQ_I4, ref.TQ_INTER_LUMA, ref.TQ_I16_LUMA, ref.TQ_INTRA_CHROMA, ref.TQ_INTER_CHROMA]
    for index in range(120):
        if index % 40 == 0:
            dut._log.info(f"random pass {index}")
        bench.send(make_pass(rng, rng.choice(kinds), rng.randrange(52), rng.randint(-12, 12)))
    await bench.drain()
    bench.finish("test_random_streams")


@cocotb.test()
async def test_reset_mid_pass(dut):
    """Reset in the middle of a pass, then a block offered in the first cycle after reset"""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(15)
    bench.send(make_pass(rng, ref.TQ_I16_LUMA, 20, 0))
    bench.send(make_pass(rng, ref.TQ_INTER_CHROMA, 20, 0))
    for _ in range(14):
        await RisingEdge(dut.clk)
    dut._log.info("reset with a pass half sent")
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    bench.queue.clear()
    bench.reset_expectations()
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.in_ready.value) or int(dut.lvl_valid.value) or int(dut.rec_valid.value):
            bench.fail("ready or output valid during reset")
    await FallingEdge(dut.clk)
    bench.send(make_pass(rng, ref.TQ_I16_LUMA, 30, 3))
    bench.send(make_pass(rng, ref.TQ_INTRA_CHROMA, 30, 3))
    bench.send(make_pass(rng, ref.TQ_I4, 30, 3))
    dut.rst_n.value = 1
    await bench.drain()
    bench.finish("test_reset_mid_pass")
