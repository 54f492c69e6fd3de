"""Weight buffer: loads in DRAM order and rows read in step with the issue stream"""

import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

GATHER_LAT = 8
BEAT = 16


class WeightBench:
    """Weight read port model, issue driver and row checker"""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.lanes = 0
        self.vec_bits = 0
        self.rows = 0
        self.memory = {}
        self.requests = deque()
        self.beat_queue = deque()
        self.rsp_gap = 0.3
        self.load_request = None
        self.issue_queue = deque()
        self.expected_rows = {}
        self.in_flight = deque()
        self.halves = [None, None]
        self.loaded = [0, 0]
        self.released = [0, 0]
        self.expected_releases = [0, 0]
        self.rows_checked = 0
        self.flush = False
        self.flush_on_last_beat = False
        self.failures = []
        self.cycle = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.quiet_inputs()
        cocotb.start_soon(self._run())

    def quiet_inputs(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("flush", "plane_mode", "issue_valid", "issue_slot", "issue_chunk",
                     "issue_group_last", "load_valid", "load_slot", "load_addr", "load_rows",
                     "req_ready", "rsp_valid", "rsp_data", "done", "done_err", "done_resp"):
            getattr(dut, name).value = 0

    def fail(self, text):
        self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.failures.append(f"cycle {self.cycle}: {text}")

    async def reset(self):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.requests.clear()
        self.beat_queue.clear()
        self.load_request = None
        self.issue_queue.clear()
        self.in_flight.clear()
        await ClockCycles(self.dut.clk, 4)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.lanes = int(self.dut.build_lanes.value)
        self.vec_bits = int(self.dut.build_vec_bits.value)
        # The rows field is narrower than a half at the default build
        self.rows = min(int(self.dut.build_rows.value), (1 << len(self.dut.load_rows)) - 1)

    # Weights in DRAM order: chunk row, then lane, VEC_BITS/8 bytes each

    def place_group(self, address, rows):
        words = self.lanes * self.vec_bits // 8
        data = self.np_rng.integers(0, 256, size=rows * words, dtype=np.uint8).tobytes()
        for offset in range(0, len(data), BEAT):
            self.memory[address + offset] = data[offset:offset + BEAT]
        lane_bytes = self.vec_bits // 8
        table = []
        for row in range(rows):
            lanes = []
            for lane in range(self.lanes):
                start = (row * self.lanes + lane) * lane_bytes
                lanes.append(int.from_bytes(data[start:start + lane_bytes], "little"))
            table.append(lanes)
        return table

    def load(self, slot, address, rows):
        self.load_request = (slot, address, rows, self.place_group(address, rows))

    def issue(self, slot, chunk, group_last):
        self.issue_queue.append((slot, chunk, group_last))

    # Per-cycle driver and checker

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            flush_driven = self.flush
            dut.flush.value = int(flush_driven)
            offered_load = self.load_request is not None and not flush_driven
            dut.load_valid.value = int(offered_load)
            if offered_load:
                slot, address, rows, _ = self.load_request
                dut.load_slot.value = slot
                dut.load_addr.value = address
                dut.load_rows.value = rows
            issued = None
            if self.issue_queue:
                issued = self.issue_queue.popleft()
            dut.issue_valid.value = int(issued is not None)
            if issued is not None:
                dut.issue_slot.value = issued[0]
                dut.issue_chunk.value = issued[1]
                dut.issue_group_last.value = int(issued[2])
            accept_request = self.rng.random() < 0.7
            dut.req_ready.value = int(accept_request)
            send = bool(self.beat_queue) and self.rng.random() >= self.rsp_gap and not flush_driven
            dut.rsp_valid.value = int(send)
            dut.done.value = 0
            if send:
                data, last = self.beat_queue.popleft()
                dut.rsp_data.value = data
                dut.done.value = int(last)
                dut.done_err.value = 0
                if last and self.flush_on_last_beat:
                    self.flush = True
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            self._sample(offered_load, issued, accept_request, flush_driven)

    def _sample(self, offered_load, issued, accept_request, flush_driven):
        dut = self.dut
        if offered_load and int(dut.load_ready.value):
            slot, _, _, table = self.load_request
            self.halves[slot] = ("loading", table)
            self.load_request = None
        if int(dut.req_valid.value) and accept_request:
            address = int(dut.req_addr.value)
            beats = int(dut.req_beats.value)
            for index in range(beats):
                value = int.from_bytes(self.memory.get(address + BEAT * index, bytes(BEAT)), "little")
                self.beat_queue.append((value, index == beats - 1))
        for slot in range(2):
            if int(dut.loaded.value) >> slot & 1:
                self.loaded[slot] += 1
                if self.halves[slot] is None or self.halves[slot][0] != "loading":
                    self.fail(f"loaded[{slot}] without a load")
                else:
                    self.halves[slot] = ("ready", self.halves[slot][1])
            if int(dut.released.value) >> slot & 1:
                self.released[slot] += 1
        if issued is not None:
            slot, chunk, group_last = issued
            plane = int(dut.plane_mode.value)
            row = 0 if plane else chunk
            state = self.halves[slot]
            if state is None or state[0] == "loading":
                self.fail(f"issue on half {slot} before it was loaded")
                expected = None
            else:
                expected = state[1][row]
            self.in_flight.append((self.cycle + GATHER_LAT, slot, row, expected, group_last))
        while self.in_flight and self.in_flight[0][0] < self.cycle:
            self.fail("row missing from the expected cycle")
            self.in_flight.popleft()
        due = self.in_flight and self.in_flight[0][0] == self.cycle
        valid = int(dut.wrow_valid.value)
        if valid and not due:
            self.fail("row valid in a cycle with no issue GATHER_LAT cycles earlier")
        if due:
            _, slot, row, expected, group_last = self.in_flight.popleft()
            if not valid:
                self.fail(f"row {row} of half {slot} missing")
            elif expected is not None:
                self.rows_checked += 1
                seen = int(dut.wrow_data.value)
                mask = (1 << self.vec_bits) - 1
                for lane in range(self.lanes):
                    got = seen >> (lane * self.vec_bits) & mask
                    if got != expected[lane]:
                        self.fail(f"half {slot} row {row} lane {lane}: {got:x} != {expected[lane]:x}")
                        break
            if group_last:
                self.expected_releases[slot] += 1
                released = int(dut.released.value) >> slot & 1
                if not released:
                    self.fail(f"released[{slot}] missing with the group's last row")
        # Rows in flight when flush reaches the unit are dropped, as the gather drops vectors
        if flush_driven:
            self.in_flight.clear()

    # Helpers for the tests

    async def wait_loaded(self, slot, limit=5000):
        count = self.loaded[slot]
        for _ in range(limit):
            await ClockCycles(self.dut.clk, 1)
            if self.loaded[slot] > count:
                return
        self.fail(f"half {slot} never loaded")

    def run_group(self, slot, rows, shuffle=True):
        order = list(range(rows))
        if shuffle:
            self.rng.shuffle(order)
        for position, chunk in enumerate(order):
            self.issue(slot, chunk, position == len(order) - 1)

    async def settle(self):
        while self.issue_queue or self.in_flight:
            await ClockCycles(self.dut.clk, 1)
        await ClockCycles(self.dut.clk, 2)

    def free(self, slot):
        self.halves[slot] = None

    def finish(self):
        if self.released != self.expected_releases:
            self.fail(f"released {self.released}, expected {self.expected_releases}")
        assert not self.failures, f"{len(self.failures)} failures, first: {self.failures[0]}"


@cocotb.test()
async def ping_pong(dut):
    """Loads into one half while the other is read, every row checked against the DRAM layout"""
    bench = WeightBench(dut, seed=3)
    await bench.reset()
    base = 0x40000
    group_bytes = bench.rows * bench.lanes * bench.vec_bits // 8
    dut._log.info("%d lanes of %d bits, %d rows per half", bench.lanes, bench.vec_bits, bench.rows)
    rows = bench.rng.randint(1, bench.rows - 1)
    bench.load(0, base, rows)
    await bench.wait_loaded(0)
    slot = 0
    for group in range(8):
        other = 1 - slot
        next_rows = bench.rng.randint(1, bench.rows - 1)
        bench.free(other)
        bench.load(other, base + (group + 1) * group_bytes, next_rows)
        for _ in range(bench.rng.randint(1, 4)):
            bench.run_group(slot, rows)
            for _ in range(bench.rng.randint(0, 3)):
                bench.issue_queue.append(None)
        await bench.settle()
        if bench.halves[other][0] == "loading":
            await bench.wait_loaded(other)
        dut._log.info("group %d: %d rows from half %d, next %d rows in half %d", group, rows, slot,
                      next_rows, other)
        slot = other
        rows = next_rows
    await bench.settle()
    dut._log.info("%d rows checked", bench.rows_checked)
    if bench.rows_checked < 40:
        bench.fail(f"only {bench.rows_checked} rows checked")
    bench.finish()


@cocotb.test()
async def plane_mode_row_zero(dut):
    """Plane mode reads row 0 whatever the chunk field holds"""
    bench = WeightBench(dut, seed=5)
    await bench.reset()
    dut.plane_mode.value = 1
    bench.load(1, 0x1000, 1)
    await bench.wait_loaded(1)
    for tile in range(24):
        bench.issue(1, bench.rng.randrange(8), tile == 23)
    await bench.settle()
    dut.plane_mode.value = 0
    bench.finish()


@cocotb.test()
async def full_half_back_to_back(dut):
    """A full half read every cycle with no gap between groups"""
    bench = WeightBench(dut, seed=7)
    await bench.reset()
    bench.rsp_gap = 0.0
    bench.load(0, 0x8000, bench.rows)
    await bench.wait_loaded(0)
    bench.load(1, 0x20000, bench.rows)
    await bench.wait_loaded(1)
    for group in range(6):
        bench.run_group(group % 2, bench.rows, shuffle=False)
    await bench.settle()
    bench.finish()


@cocotb.test()
async def flush_abandons_load(dut):
    """Flush in mid-load: no loaded pulse, the unit goes idle, and the next load is intact"""
    bench = WeightBench(dut, seed=9)
    await bench.reset()
    bench.load(0, 0x3000, bench.rows - 1)
    for _ in range(bench.rng.randint(20, 60)):
        await FallingEdge(dut.clk)
    bench.flush = True
    bench.beat_queue.clear()
    idle = False
    for _ in range(20):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.wbuf_idle.value):
            idle = True
            break
    if not idle:
        bench.fail("wbuf_idle did not rise during flush")
    await FallingEdge(dut.clk)
    bench.flush = False
    bench.halves = [None, None]
    await ClockCycles(dut.clk, 5)
    if bench.loaded[0]:
        bench.fail("abandoned load reported loaded")
    bench.load(0, 0x9000, 3)
    await bench.wait_loaded(0)
    bench.run_group(0, 3)
    await bench.settle()
    bench.finish()


@cocotb.test()
async def flush_on_last_word(dut):
    """Flush in the cycle the last lane word is written: the load is abandoned, not reported"""
    bench = WeightBench(dut, seed=11)
    await bench.reset()
    bench.rsp_gap = 0.0
    bench.flush_on_last_beat = True
    bench.load(1, 0x7000, 2)
    for _ in range(200):
        await FallingEdge(dut.clk)
        if bench.flush:
            break
    bench.flush_on_last_beat = False
    await ClockCycles(dut.clk, 4)
    await ReadOnly()
    if not int(dut.wbuf_idle.value):
        bench.fail("wbuf_idle low after the flush")
    await FallingEdge(dut.clk)
    bench.flush = False
    if bench.loaded[1]:
        bench.fail("load flushed on its last word reported loaded")
    bench.halves = [None, None]
    bench.load(1, 0x7400, 4)
    await bench.wait_loaded(1)
    bench.run_group(1, 4)
    await bench.settle()
    bench.finish()


@cocotb.test()
async def flush_drops_reads(dut):
    """Flush with rows in flight drops them in step with the gather, then reads resume"""
    bench = WeightBench(dut, seed=17)
    await bench.reset()
    bench.load(0, 0x2000, 6)
    await bench.wait_loaded(0)
    for _ in range(4):
        bench.run_group(0, 6)
    await ClockCycles(dut.clk, 10)
    await FallingEdge(dut.clk)
    bench.flush = True
    bench.issue_queue.clear()
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    bench.flush = False
    bench.halves = [None, None]
    await ClockCycles(dut.clk, GATHER_LAT + 2)
    bench.load(0, 0x2800, 5)
    await bench.wait_loaded(0)
    bench.run_group(0, 5)
    await bench.settle()
    dut._log.info("%d rows checked around the flush", bench.rows_checked)
    bench.finish()


@cocotb.test()
async def reset_mid_load(dut):
    """Reset while a load is in flight, then a load from the first cycle after reset"""
    bench = WeightBench(dut, seed=13)
    await bench.reset()
    bench.load(1, 0x5000, bench.rows - 2)
    await ClockCycles(dut.clk, 40)
    await bench.reset()
    bench.halves = [None, None]
    bench.load(1, 0x6000, 2)
    await bench.wait_loaded(1)
    bench.run_group(1, 2)
    await bench.settle()
    bench.finish()
