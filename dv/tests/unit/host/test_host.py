"""Host port unit tests against Python models of the memory port, the sequencer and the scratchpad."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, ReadOnly
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

# Register offsets and fields of the interface specification
ID = 0x000
CTRL = 0x004
STATUS = 0x008
INT_STATUS = 0x00C
INT_ENABLE = 0x010
JOB_BASE = 0x014
JOB_SIZE = 0x018
JOB_PROD = 0x01C
JOB_CONS = 0x020
JOB_FETCH = 0x024
EVQ_BASE = 0x028
EVQ_SIZE = 0x02C
EVQ_PROD = 0x030
FRAME_THRESH = 0x034
FRAME_COUNT = 0x038
COAL_TIMEOUT = 0x03C
RETRY = 0x040
WT_BASE = 0x044
CAND_THRESH = 0x048
LAST_ERROR = 0x04C
DBG_ADDR = 0x050
DBG_DATA = 0x054
BUILD = 0x058
PERF_TOTAL = 0x080
PERF_ISSUE = 0x084
PERF_STALL = [0x088, 0x08C, 0x090, 0x094]
PERF_MAX_GAP = 0x098
PERF_LAYERS = 0x09C
PERF_LAYER = 0x100
OPC_WIN = 0x1000
THR_WIN = 0x2000

CTRL_ENABLE = 1
CTRL_ABORT = 2
CTRL_EVQ_RESTART = 4
CTRL_SOFT_RESET = 8
ST_BUSY, ST_HALTED, ST_EVQ_STOPPED, ST_EVQ_OVERFLOW, ST_FRAME_OPEN, ST_SOFT_RESET = (1 << i for i in range(6))
INT_FRAME, INT_ERROR, INT_EVQ_OVERFLOW, INT_EVQ_FAULT = (1 << i for i in range(4))

OKAY = 0
SLVERR = 2
DECERR = 3
CL_SLOT = 1
CL_EVENT = 4

# Default build
LANES = 16
VEC_WORDS = 8
SPAD_DEPTH = 4096

MEM_BYTES = 1 << 20
CLOCK_NS = 10

# Cycle limit of the random event writer test
RANDOM_EVENT_CYCLES = 100_000


def val(signal):
    return int(signal.value)


def evt_word(kind, index, payload=0):
    """Bits 29:0 of an event entry."""
    return (kind << 28) | ((index & 0xFF) << 20) | (payload & 0xFFFFF)


def desc_bytes(frame_base=0x1000, width=64, height=48, stride=64, table_start=0, scale=0, frame_start=1,
               cand_base=0x8000):
    words = [frame_base, width | (height << 16), stride, table_start | (scale << 8) | (frame_start << 16),
             cand_base, 0, 0, 0]
    return b"".join(w.to_bytes(4, "little") for w in words)


class Memory:
    """Byte memory behind the DMA client ports."""

    def __init__(self):
        self.data = bytearray(MEM_BYTES)

    def read(self, addr, length):
        return bytes(self.data[addr:addr + length])

    def write(self, addr, payload):
        self.data[addr:addr + len(payload)] = payload

    def word(self, addr):
        return int.from_bytes(self.data[addr:addr + 4], "little")

    def set_word(self, addr, value):
        self.data[addr:addr + 4] = (value & 0xFFFFFFFF).to_bytes(4, "little")


class ReadPort:
    """DMA read client model: random ready, latency, in-order beats and a done pulse."""

    def __init__(self, dut, prefix, memory, rng, name):
        self.dut = dut
        self.prefix = prefix
        self.memory = memory
        self.rng = rng
        self.name = name
        self.queue = []
        self.requests = []
        self.error_addrs = {}
        self.latency = (2, 12)
        self.ready_chance = 0.7
        self.hold = False
        self.before_read = None
        self.sig("req_ready").value = 0
        self.sig("rsp_valid").value = 0
        self.sig("done").value = 0
        self.sig("done_err").value = 0
        self.sig("done_resp").value = 0

    def sig(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def reset(self):
        self.queue = []

    async def run(self):
        cycle = 0
        while True:
            await FallingEdge(self.dut.clk)
            cycle += 1
            self.sig("rsp_valid").value = 0
            self.sig("done").value = 0
            self.sig("done_err").value = 0
            if val(self.dut.rst_n) == 0 or val(self.dut.soft_reset) == 1:
                self.queue = []
                self.sig("req_ready").value = 0
                continue
            ready = (not self.hold) and self.rng.random() < self.ready_chance
            if val(self.sig("req_valid")) and ready:
                addr = val(self.sig("req_addr"))
                beats = val(self.sig("req_beats"))
                self.requests.append(addr)
                due = cycle + self.rng.randint(*self.latency)
                self.queue.append({"addr": addr, "beats": beats, "due": due, "sent": 0, "data": None})
            self.sig("req_ready").value = 1 if ready else 0
            if self.queue and self.queue[0]["due"] <= cycle:
                head = self.queue[0]
                error = self.error_addrs.get(head["addr"])
                if head["data"] is None:
                    if self.before_read:
                        self.before_read(head["addr"])
                    head["data"] = self.memory.read(head["addr"], 16 * head["beats"])
                if error is not None and head["sent"] >= error[0]:
                    self.sig("done").value = 1
                    self.sig("done_err").value = 1
                    self.sig("done_resp").value = error[1]
                    self.queue.pop(0)
                elif head["sent"] < head["beats"]:
                    if self.rng.random() < 0.8:
                        beat = head["data"][16 * head["sent"]:16 * head["sent"] + 16]
                        self.sig("rsp_data").value = int.from_bytes(beat, "little")
                        self.sig("rsp_valid").value = 1
                        head["sent"] += 1
                        if head["sent"] == head["beats"] and error is None and self.rng.random() < 0.5:
                            self.sig("done").value = 1
                            self.sig("done_resp").value = OKAY
                            self.queue.pop(0)
                else:
                    self.sig("done").value = 1
                    self.sig("done_resp").value = OKAY
                    self.queue.pop(0)


class WritePort:
    """DMA write client model for event writes."""

    def __init__(self, dut, memory, rng):
        self.dut = dut
        self.memory = memory
        self.rng = rng
        self.queue = []
        self.writes = []
        self.errors = []
        self.ready_chance = 0.7
        self.response_cycles = []
        self.cycle = 0
        dut.wr_req_ready.value = 0
        dut.wr_done.value = 0
        dut.wr_done_resp.value = 0

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.dut.wr_done.value = 0
            if val(self.dut.rst_n) == 0 or val(self.dut.soft_reset) == 1:
                self.queue = []
                self.dut.wr_req_ready.value = 0
                continue
            ready = self.rng.random() < self.ready_chance
            if val(self.dut.wr_req_valid) and ready:
                addr = val(self.dut.wr_req_addr)
                data = val(self.dut.wr_req_data).to_bytes(16, "little")
                strb = val(self.dut.wr_req_strb)
                assert val(self.dut.wr_req_beats) == 1, "event write is not one beat"
                resp = self.errors.pop(0) if self.errors else OKAY
                self.queue.append({"addr": addr, "data": data, "strb": strb, "resp": resp,
                                   "due": self.cycle + self.rng.randint(2, 10)})
            self.dut.wr_req_ready.value = 1 if ready else 0
            if self.queue and self.queue[0]["due"] <= self.cycle:
                head = self.queue.pop(0)
                if head["resp"] == OKAY:
                    for byte in range(16):
                        if head["strb"] >> byte & 1:
                            slot_addr = head["addr"] + (byte & ~3)
                            if byte % 4 == 0:
                                assert self.memory.word(slot_addr) >> 31 == 0, \
                                    f"event written over a valid slot at {slot_addr:#x}"
                            self.memory.data[head["addr"] + byte] = head["data"][byte]
                    self.writes.append(head)
                    self.response_cycles.append(self.cycle)
                self.dut.wr_done.value = 1
                self.dut.wr_done_resp.value = head["resp"]


class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = Memory()
        self.axil = None
        self.idle_inputs()
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.desc = ReadPort(dut, "desc", self.memory, self.rng, "desc")
        self.slot = ReadPort(dut, "slot", self.memory, self.rng, "slot")
        self.wr = WritePort(dut, self.memory, self.rng)
        cocotb.start_soon(self.desc.run())
        cocotb.start_soon(self.slot.run())
        cocotb.start_soon(self.wr.run())
        self.spad = {}
        self.dbg_delay = None
        self.dbg_withhold = False
        cocotb.start_soon(self.spad_model())

    def idle_inputs(self):
        dut = self.dut
        for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axil_bready", "s_axil_rready",
                     "s_axil_awaddr", "s_axil_araddr", "s_axil_wdata", "s_axil_awprot", "s_axil_arprot",
                     "job_ready", "evt_valid", "evt_data", "ctrl_busy", "ctrl_halted", "ctrl_frame_open",
                     "perf_start", "perf_run", "perf_issue", "perf_stall", "perf_layer_end", "perf_layer_index",
                     "perf_layer_cycles", "perf_gap_valid", "perf_gap", "opc_req", "opc_addr", "thr_req",
                     "thr_addr", "dbg_rvalid", "dbg_rdata"):
            getattr(dut, name).value = 0
        dut.s_axil_wstrb.value = 0xF
        dut.ctrl_axi_idle.value = 1

    def start_master(self):
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(self.dut, "s_axil"), self.dut.clk)

    async def reset(self, cycles=5):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def read(self, addr, expect_resp=OKAY):
        result = await self.axil.read(addr, 4)
        assert int(result.resp) == expect_resp, f"read {addr:#x}: resp {int(result.resp)}, expected {expect_resp}"
        return int.from_bytes(result.data, "little")

    async def write(self, addr, value, expect_resp=OKAY):
        result = await self.axil.write(addr, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        assert int(result.resp) == expect_resp, f"write {addr:#x}: resp {int(result.resp)}, expected {expect_resp}"

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        assert condition(), f"timed out waiting for {what}"

    async def spad_model(self):
        pending = []
        while True:
            await FallingEdge(self.dut.clk)
            self.dut.dbg_rvalid.value = 0
            if pending and pending[0][0] <= 0:
                _, addr = pending.pop(0)
                self.dut.dbg_rvalid.value = 1
                self.dut.dbg_rdata.value = self.spad.get(addr, 0)
            pending = [(left - 1, addr) for left, addr in pending]
            if val(self.dut.rst_n) and val(self.dut.dbg_req):
                addr = val(self.dut.dbg_addr)
                if val(self.dut.dbg_write):
                    self.spad[addr] = val(self.dut.dbg_wdata)
                elif not self.dbg_withhold:
                    delay = self.rng.randint(0, 2) if self.dbg_delay is None else self.dbg_delay
                    pending.append((delay, addr))

    async def poll(self, addr, mask, limit, what):
        for _ in range(limit):
            if await self.read(addr) & mask:
                return
        raise AssertionError(f"timed out waiting for {what}")


async def hand_event(dut, data):
    """Drive one event for exactly one handover."""
    await FallingEdge(dut.clk)
    while not val(dut.evt_space):
        await FallingEdge(dut.clk)
    dut.evt_valid.value = 1
    dut.evt_data.value = data
    while True:
        await ReadOnly()
        ready = val(dut.evt_ready)
        await FallingEdge(dut.clk)
        if ready:
            break
    dut.evt_valid.value = 0


async def setup(dut, seed=1):
    bench = Bench(dut, seed)
    await bench.reset()
    bench.start_master()
    await bench.cycles(2)
    return bench


# ---------------------------------------------------------------------------
# Registers


RW_MASKS = {
    INT_ENABLE: 0xF, JOB_BASE: 0xFFFFFFE0, JOB_SIZE: 0x1FF, JOB_PROD: 0xFF, EVQ_BASE: 0xFFFFFFF0,
    EVQ_SIZE: 0x1FFF, FRAME_THRESH: 0xFFFF, COAL_TIMEOUT: 0xFFFFFFFF, RETRY: 0xFFFF, WT_BASE: 0xFFFFFFFF,
    CAND_THRESH: 0xFFFF, DBG_ADDR: 0xFFFF,
}
RESET_NONZERO = {RETRY: 64}

# Patterns that the write guards accept, with the size written before the producer index. The
# producer index only moves on, because a step back would post more jobs than the ring holds.
LEGAL_PATTERNS = {
    JOB_SIZE: (0xFFFFFF00, 0xA5A5A402, 0x00000100),
    JOB_PROD: (0xFFFFFF00, 0xA5A5A5A5, 0xFFFFFFFF),
    EVQ_SIZE: (0xFFFFF000, 0xA5A5A002, 0x00001000),
    RETRY: (0xFFFFFFFF, 0xA5A5A5A5, 0x00010001),
}
RO_REGS = [ID, STATUS, JOB_CONS, JOB_FETCH, EVQ_PROD, FRAME_COUNT, BUILD, PERF_TOTAL, PERF_ISSUE, *PERF_STALL,
           PERF_MAX_GAP, PERF_LAYERS]
UNMAPPED = [0x05C, 0x060, 0x07C, 0x0A0, 0x0FC, 0x200, 0x800, 0xFFC, 0x1400, 0x1800, 0x1FFC, 0x4000, 0x8000,
            0xFFFC]


@cocotb.test()
async def test_register_reset_and_access(dut):
    """Reset values, read-write masks, read-only registers and SLVERR on unmapped addresses."""
    bench = await setup(dut)
    dut._log.info("checking reset values")
    expected_build = (SPAD_DEPTH << 16) | (VEC_WORDS << 8) | LANES
    assert await bench.read(ID) == 0x53514231
    assert await bench.read(BUILD) == expected_build
    for addr in [CTRL, STATUS, INT_STATUS, *RW_MASKS.keys(), *RO_REGS[2:6], LAST_ERROR, *RO_REGS[7:]]:
        want = RESET_NONZERO.get(addr, 0)
        assert await bench.read(addr) == want, f"register {addr:#x} does not reset to {want:#x}"
    for index in range(0, 64, 9):
        assert await bench.read(PERF_LAYER + 4 * index) == 0

    dut._log.info("checking read-write masks")
    for addr, mask in RW_MASKS.items():
        for pattern in LEGAL_PATTERNS.get(addr, (0xFFFFFFFF, 0xA5A5A5A5, 0)):
            await bench.write(addr, pattern)
            got = await bench.read(addr)
            assert got == pattern & mask, f"{addr:#x}: wrote {pattern:#x}, read {got:#x}"
    await bench.write(CTRL, 0xFFFFFFF7)
    assert await bench.read(CTRL) == 1, "CTRL reads back more than ENABLE"
    await bench.write(CTRL, 0)

    dut._log.info("checking read-only registers ignore writes")
    for addr in RO_REGS:
        before = await bench.read(addr)
        await bench.write(addr, 0x12345678)
        assert await bench.read(addr) == before, f"read-only {addr:#x} changed"
    await bench.write(PERF_LAYER + 8, 0x55)
    assert await bench.read(PERF_LAYER + 8) == 0

    dut._log.info("checking SLVERR on unmapped addresses")
    for addr in UNMAPPED:
        await bench.read(addr, expect_resp=SLVERR)
        await bench.write(addr, 0xDEADBEEF, expect_resp=SLVERR)
    assert await bench.read(WT_BASE) == 0


@cocotb.test()
async def test_ctrl_pulses_and_irq(dut):
    """Abort pulse, ENABLE kept, write-1-to-clear status and the irq level."""
    bench = await setup(dut)
    pulses = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if val(dut.ctrl_abort):
                pulses.append(1)

    cocotb.start_soon(watch())
    await size_queues(bench)
    await bench.write(CTRL, CTRL_ENABLE | CTRL_ABORT)
    await bench.cycles(4)
    assert len(pulses) == 1, f"abort pulsed {len(pulses)} cycles"
    assert val(dut.ctrl_enable) == 1
    assert await bench.read(CTRL) == CTRL_ENABLE

    dut._log.info("raising the error interrupt through an error event")
    await bench.write(INT_ENABLE, 0)
    await hand_event(dut, evt_word(1, 3, 0x4))
    await bench.cycles(2)
    assert await bench.read(INT_STATUS) == INT_ERROR
    assert val(dut.irq) == 0, "irq raised while disabled"
    await bench.write(INT_ENABLE, INT_ERROR)
    await bench.cycles(1)
    assert val(dut.irq) == 1
    await bench.write(INT_STATUS, INT_FRAME)
    assert await bench.read(INT_STATUS) == INT_ERROR, "W1C cleared the wrong bit"
    await bench.write(INT_STATUS, INT_ERROR)
    await bench.cycles(1)
    assert await bench.read(INT_STATUS) == 0
    assert val(dut.irq) == 0

    dut._log.info("done and aborted events raise no error interrupt, rejected does")
    await hand_event(dut, evt_word(0, 4, 12))
    await hand_event(dut, evt_word(2, 5))
    await bench.cycles(2)
    assert await bench.read(INT_STATUS) & INT_ERROR == 0
    await hand_event(dut, evt_word(3, 6, 0x0105))
    await bench.cycles(2)
    assert await bench.read(INT_STATUS) & INT_ERROR


# ---------------------------------------------------------------------------
# Reset behaviour


async def raw_read(dut, addr, first_edge_check=False):
    """Drive one AXI4-Lite read by hand and return (rdata, rresp)."""
    dut.s_axil_araddr.value = addr
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    await ReadOnly()
    if first_edge_check:
        assert val(dut.s_axil_arready) == 1, "read address not accepted in the first cycle after reset"
    while True:
        accepted = val(dut.s_axil_arready)
        await FallingEdge(dut.clk)
        if accepted:
            break
        await ReadOnly()
    dut.s_axil_arvalid.value = 0
    for _ in range(50):
        await ReadOnly()
        if val(dut.s_axil_rvalid):
            data, resp = val(dut.s_axil_rdata), val(dut.s_axil_rresp)
            await FallingEdge(dut.clk)
            dut.s_axil_rready.value = 0
            return data, resp
        await FallingEdge(dut.clk)
    raise AssertionError("no read response")


async def raw_write(dut, addr, value, first_edge_check=False):
    dut.s_axil_awaddr.value = addr
    dut.s_axil_wdata.value = value
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    await ReadOnly()
    if first_edge_check:
        assert val(dut.s_axil_awready) == 1 and val(dut.s_axil_wready) == 1, \
            "write not accepted in the first cycle after reset"
    aw_done = w_done = False
    while True:
        aw_now = val(dut.s_axil_awready) and not aw_done
        w_now = val(dut.s_axil_wready) and not w_done
        await FallingEdge(dut.clk)
        if aw_now:
            aw_done = True
            dut.s_axil_awvalid.value = 0
        if w_now:
            w_done = True
            dut.s_axil_wvalid.value = 0
        if aw_done and w_done:
            break
        await ReadOnly()
    for _ in range(50):
        await ReadOnly()
        if val(dut.s_axil_bvalid):
            resp = val(dut.s_axil_bresp)
            await FallingEdge(dut.clk)
            dut.s_axil_bready.value = 0
            return resp
        await FallingEdge(dut.clk)
    raise AssertionError("no write response")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Ready low in reset, reset during a write and fetch, accesses in the first cycle after reset."""
    bench = Bench(dut, 2)
    dut.rst_n.value = 0
    await bench.cycles(3)
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    await bench.cycles(3)
    await ReadOnly()
    assert val(dut.s_axil_awready) == 0 and val(dut.s_axil_wready) == 0 and val(dut.s_axil_arready) == 0, \
        "ready high while in reset"
    await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0

    dut._log.info("first access after reset is accepted at once")
    dut.rst_n.value = 1
    data, resp = await raw_read(dut, ID, first_edge_check=True)
    assert (data, resp) == (0x53514231, OKAY)

    dut._log.info("reset during descriptor fetch and a half-sent write")
    for index in range(4):
        bench.memory.write(0x4000 + 32 * index, desc_bytes(width=10 + index))
    assert await raw_write(dut, JOB_BASE, 0x4000) == OKAY
    assert await raw_write(dut, JOB_SIZE, 4) == OKAY
    bench.desc.latency = (30, 40)
    assert await raw_write(dut, JOB_PROD, 3) == OKAY
    assert await raw_write(dut, EVQ_BASE, 0xF0000) == OKAY
    assert await raw_write(dut, EVQ_SIZE, 64) == OKAY
    assert await raw_write(dut, CTRL, CTRL_ENABLE) == OKAY
    await bench.wait_for(lambda: len(bench.desc.requests) == 1, 100, "descriptor read")
    dut.s_axil_awaddr.value = JOB_PROD
    dut.s_axil_awvalid.value = 1
    await bench.cycles(3)
    dut.s_axil_awvalid.value = 0
    dut.rst_n.value = 0
    await bench.cycles(2)
    await ReadOnly()
    assert val(dut.desc_req_valid) == 0 and val(dut.job_valid) == 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    resp = await raw_write(dut, JOB_SIZE, 2, first_edge_check=True)
    assert resp == OKAY
    for addr in (CTRL, JOB_PROD, JOB_CONS, JOB_FETCH, JOB_BASE):
        data, resp = await raw_read(dut, addr)
        assert data == 0 and resp == OKAY, f"{addr:#x} not reset: {data:#x}"
    await bench.cycles(60)
    assert val(dut.job_valid) == 0, "a descriptor read from before reset was delivered"
    assert val(dut.s_axil_bvalid) == 0, "stale write response after reset"


@cocotb.test()
async def test_register_guards(dut):
    """Writes that would break the ring, the queue or a running job get SLVERR and change nothing."""
    bench = await setup(dut, 17)

    async def refused(addr, value, keep):
        await bench.write(addr, value, expect_resp=SLVERR)
        got = await bench.read(addr)
        assert got == keep, f"{addr:#x} holds {got:#x} after a refused write of {value:#x}, expected {keep:#x}"

    dut._log.info("ENABLE with the ring and the queue sizes at their reset value")
    for value in (CTRL_ENABLE, CTRL_ENABLE | CTRL_ABORT, CTRL_ENABLE | CTRL_EVQ_RESTART):
        await refused(CTRL, value, 0)

    dut._log.info("ring sizes out of range, and a producer index with no ring")
    for value in (0, 1, 257, 0x1FF):
        await refused(JOB_SIZE, value, 0)
    await refused(JOB_PROD, 0, 0)
    await bench.write(JOB_BASE, 0x10000)
    await bench.write(JOB_SIZE, 8)
    for value in (8, 9, 200, 255):
        await refused(JOB_PROD, value, 0)

    dut._log.info("ENABLE with a ring and no event queue")
    await refused(CTRL, CTRL_ENABLE, 0)
    await setup_queue(bench, 0xA0000, 8)

    dut._log.info("ring base and size while enabled, busy or not empty")
    await bench.write(CTRL, CTRL_ENABLE)
    await refused(JOB_BASE, 0x20000, 0x10000)
    await refused(JOB_SIZE, 16, 8)
    await bench.write(CTRL, 0)
    dut.ctrl_busy.value = 1
    await bench.cycles(2)
    await refused(JOB_BASE, 0x20000, 0x10000)
    await refused(JOB_SIZE, 16, 8)
    dut.ctrl_busy.value = 0
    await bench.cycles(2)
    await bench.write(JOB_PROD, 3)
    await refused(JOB_BASE, 0x20000, 0x10000)
    await refused(JOB_SIZE, 16, 8)

    dut._log.info("a ring size at or below the indices")
    for index in range(3):
        bench.memory.write(0x10000 + 32 * index, desc_bytes(width=20 + index))
    seq = Sequencer(bench, run_cycles=(1, 5))
    cocotb.start_soon(seq.run())
    await bench.write(CTRL, CTRL_ENABLE)
    await bench.wait_for(lambda: len(seq.jobs) == 3, 2000, "three jobs")
    await bench.write(CTRL, 0)
    await bench.wait_for(lambda: val(dut.job_valid) == 0, 200, "empty ring")
    await bench.cycles(100)
    assert await bench.read(JOB_CONS) == 3
    for value in (2, 3):
        await refused(JOB_SIZE, value, 8)
    await bench.write(JOB_SIZE, 4)
    await bench.write(JOB_BASE, 0x20000)
    assert await bench.read(JOB_BASE) == 0x20000

    dut._log.info("soft reset, then queue sizes out of range")
    await bench.write(CTRL, CTRL_SOFT_RESET)
    await bench.wait_for(lambda: val(dut.soft_reset) == 1, 100, "soft reset")
    await bench.wait_for(lambda: val(dut.soft_reset) == 0, 100, "soft reset end")
    writes = len(bench.wr.writes)
    for value in (0, 1, 4097, 0x1FFF):
        await refused(EVQ_SIZE, value, 0)
    await setup_queue(bench, 0x90000, 4)

    dut._log.info("ENABLE with a queue and no ring")
    await refused(CTRL, CTRL_ENABLE, 0)
    await bench.write(JOB_SIZE, 2)

    dut._log.info("queue base and size while enabled, busy or holding an event")
    await bench.write(CTRL, CTRL_ENABLE)
    await refused(EVQ_BASE, 0x91000, 0x90000)
    await refused(EVQ_SIZE, 16, 4)
    await bench.write(CTRL, 0)
    dut.ctrl_busy.value = 1
    await bench.cycles(2)
    await refused(EVQ_BASE, 0x91000, 0x90000)
    dut.ctrl_busy.value = 0
    bench.memory.set_word(0x90000 + 4 * 3, 0x80000000)
    for number in range(4):
        await hand_event(dut, evt_word(0, number))
    await bench.poll(STATUS, ST_EVQ_OVERFLOW, 100, "the writer waiting on a valid slot")
    assert await bench.read(EVQ_PROD) == 3
    await refused(EVQ_BASE, 0x91000, 0x90000)
    await refused(EVQ_SIZE, 16, 4)
    bench.memory.set_word(0x90000 + 4 * 3, 0)
    await bench.wait_for(lambda: len(bench.wr.writes) == writes + 4, 500, "the waiting event")
    await bench.cycles(5)

    dut._log.info("a queue size at or below EVQ_PROD, then accepted while stopped")
    assert await bench.read(EVQ_PROD) == 0
    for number in range(3):
        bench.memory.set_word(0x90000 + 4 * number, 0)
    for number in range(3):
        await hand_event(dut, evt_word(0, 8 + number))
    await bench.wait_for(lambda: len(bench.wr.writes) == writes + 7, 500, "three more writes")
    await bench.cycles(5)
    assert await bench.read(EVQ_PROD) == 3
    for value in (2, 3):
        await refused(EVQ_SIZE, value, 4)
    bench.slot.error_addrs[0x90000] = (0, SLVERR)
    await hand_event(dut, evt_word(0, 12))
    await bench.poll(STATUS, ST_EVQ_STOPPED, 100, "the writer stop")
    bench.slot.error_addrs.clear()
    await refused(EVQ_SIZE, 1, 4)
    await bench.write(EVQ_SIZE, 2)
    await bench.write(EVQ_BASE, 0x91000)
    bench.memory.write(0x91000, bytes(8))
    await bench.write(CTRL, CTRL_EVQ_RESTART)
    await bench.wait_for(lambda: len(bench.wr.writes) == writes + 8, 500, "the kept event")
    await bench.cycles(5)
    assert bench.memory.word(0x91000) == 0x80000000 | evt_word(0, 12)

    dut._log.info("RETRY of 0, WT_BASE and CAND_THRESH while busy")
    await bench.write(RETRY, 9)
    await refused(RETRY, 0, 9)
    await refused(RETRY, 0xFFFF0000, 9)
    await bench.write(WT_BASE, 0x4440)
    await bench.write(CAND_THRESH, 0x7F)
    dut.ctrl_busy.value = 1
    await bench.cycles(2)
    await refused(WT_BASE, 0x5550, 0x4440)
    await refused(CAND_THRESH, 0x80, 0x7F)
    dut.ctrl_busy.value = 0
    await bench.cycles(2)
    await bench.write(WT_BASE, 0x5550)
    await bench.write(CAND_THRESH, 0x80)
    assert await bench.read(WT_BASE) == 0x5550 and await bench.read(CAND_THRESH) == 0x80


# ---------------------------------------------------------------------------
# Tables


@cocotb.test()
async def test_table_windows(dut):
    """Opcode and threshold windows: write, read back, merge of 32-bit words."""
    bench = await setup(dut, 3)
    rng = bench.rng
    opc = {}
    for entry in rng.sample(range(64), 12):
        for word in rng.sample(range(4), 4):
            value = rng.getrandbits(32)
            await bench.write(OPC_WIN + 16 * entry + 4 * word, value)
            opc[(entry, word)] = value
    for (entry, word), value in opc.items():
        assert await bench.read(OPC_WIN + 16 * entry + 4 * word) == value, f"opcode {entry}.{word}"

    thr = {}
    for index in rng.sample(range(2048), 20) + [0, 2047]:
        value = rng.getrandbits(32)
        await bench.write(THR_WIN + 4 * index, value)
        thr[index] = value & 0x1FFFF
    for index, value in thr.items():
        assert await bench.read(THR_WIN + 4 * index) == value, f"threshold {index}"


@cocotb.test()
async def test_table_core_priority(dut):
    """Core reads every cycle return in exactly two cycles while host accesses wait."""
    bench = await setup(dut, 4)
    rng = bench.rng
    opc = {}
    thr = {}
    for entry in range(0, 64, 4):
        value = rng.getrandbits(128)
        opc[entry] = value
        for word in range(4):
            await bench.write(OPC_WIN + 16 * entry + 4 * word, (value >> (32 * word)) & 0xFFFFFFFF)
    for index in range(0, 2048, 97):
        thr[index] = rng.getrandbits(17)
        await bench.write(THR_WIN + 4 * index, thr[index])

    state = {"run": True, "checked": 0, "saturate": False}

    async def core():
        history = []
        while state["run"]:
            await FallingEdge(dut.clk)
            if len(history) >= 2 and history[-2] is not None:
                opc_addr, thr_addr = history[-2]
                if opc_addr is not None:
                    assert val(dut.opc_rvalid) == 1, "opcode read not returned in two cycles"
                    assert val(dut.opc_rdata) == opc[opc_addr], f"opcode entry {opc_addr} wrong"
                    state["checked"] += 1
                if thr_addr is not None:
                    assert val(dut.thr_rvalid) == 1, "threshold read not returned in two cycles"
                    assert val(dut.thr_rdata) == thr[thr_addr], f"threshold {thr_addr} wrong"
                    state["checked"] += 1
            elif len(history) >= 2:
                assert val(dut.opc_rvalid) == 0 and val(dut.thr_rvalid) == 0
            busy = state["saturate"] or rng.random() < 0.6
            opc_addr = rng.choice(list(opc)) if busy else None
            thr_addr = rng.choice(list(thr)) if busy else None
            dut.opc_req.value = 1 if opc_addr is not None else 0
            dut.opc_addr.value = opc_addr or 0
            dut.thr_req.value = 1 if thr_addr is not None else 0
            dut.thr_addr.value = thr_addr or 0
            history.append((opc_addr, thr_addr) if busy else None)
        dut.opc_req.value = 0
        dut.thr_req.value = 0

    task = cocotb.start_soon(core())
    dut._log.info("host writes entries the core does not read while the core reads")
    for _ in range(20):
        entry = rng.choice([e for e in range(64) if e % 4])
        word = rng.randrange(4)
        value = rng.getrandbits(32)
        await bench.write(OPC_WIN + 16 * entry + 4 * word, value)
        assert await bench.read(OPC_WIN + 16 * entry + 4 * word) == value
        index = rng.choice([i for i in range(2048) if i % 97])
        await bench.write(THR_WIN + 4 * index, value)
        assert await bench.read(THR_WIN + 4 * index) == value & 0x1FFFF

    dut._log.info("host access waits while the core reads every cycle")
    state["saturate"] = True
    await bench.cycles(3)
    done = []

    async def host_read():
        done.append(await bench.read(OPC_WIN + 16 * 8 + 4))

    cocotb.start_soon(host_read())
    await bench.cycles(60)
    assert not done, "host table read completed while the core read every cycle"
    state["saturate"] = False
    await bench.wait_for(lambda: done, 200, "host read after the core released the table")
    assert done[0] == (opc[8] >> 32) & 0xFFFFFFFF
    state["run"] = False
    await task
    assert state["checked"] > 100


# ---------------------------------------------------------------------------
# Job fetch


class Sequencer:
    """Accepts jobs and hands one done event back per job after a random run time."""

    def __init__(self, bench, run_cycles=(5, 40)):
        self.bench = bench
        self.dut = bench.dut
        self.jobs = []
        self.run_cycles = run_cycles
        self.active = True
        self.max_ahead = 0

    async def run(self):
        dut = self.dut
        rng = self.bench.rng
        while True:
            await FallingEdge(dut.clk)
            if not self.active or not val(dut.evt_space) or not val(dut.ctrl_enable):
                dut.job_ready.value = 0
                continue
            await ReadOnly()
            offered = val(dut.job_valid)
            await FallingEdge(dut.clk)
            if not offered:
                continue
            job = {name: val(getattr(dut, f"job_{name}")) for name in
                   ("index", "width", "height", "table_start", "cand_base", "frame_base", "line_stride",
                    "scale", "frame_start", "read_err", "resp", "fault")}
            dut.job_ready.value = 1
            await FallingEdge(dut.clk)
            dut.job_ready.value = 0
            self.jobs.append(job)
            await self.bench.cycles(rng.randint(*self.run_cycles))
            fetch = await self.bench.read(JOB_FETCH)
            cons = await self.bench.read(JOB_CONS)
            size = await self.bench.read(JOB_SIZE) or 256
            self.max_ahead = max(self.max_ahead, (fetch - cons) % size)
            await hand_event(dut, evt_word(0, job["index"], len(self.jobs)))


def posted_checker(bench, base, size, posted):
    """Fail if a descriptor is read from a slot that firmware has not posted."""

    def check(addr):
        index = (addr - base) // 32
        assert 0 <= index < size, f"descriptor read outside the ring at {addr:#x}"
        assert posted[index] > 0, f"descriptor {index} read before it was posted"
        posted[index] -= 1

    bench.desc.before_read = check


@cocotb.test()
async def test_job_fetch_ring(dut):
    """Ring wrap, producer writes during a fetch, one-descriptor prefetch, disable and enable."""
    bench = await setup(dut, 5)
    rng = bench.rng
    base, size = 0x10000, 5
    await bench.write(JOB_BASE, base)
    await bench.write(JOB_SIZE, size)
    seq = Sequencer(bench)
    cocotb.start_soon(seq.run())
    bench.desc.latency = (5, 25)
    posted = [0] * size
    posted_checker(bench, base, size, posted)
    await size_queues(bench)
    await bench.write(CTRL, CTRL_ENABLE)

    expected = []
    prod = 0
    total = 17
    dut._log.info(f"posting {total} jobs on a ring of {size}")
    while len(expected) < total:
        cons = await bench.read(JOB_CONS)
        free = (cons - prod - 1) % size
        if free == 0:
            await bench.cycles(rng.randint(5, 30))
            continue
        batch = min(free, rng.randint(1, 3), total - len(expected))
        for _ in range(batch):
            width = rng.randint(1, 640)
            bench.memory.write(base + 32 * prod, desc_bytes(width=width, height=rng.randint(1, 1023),
                                                             table_start=rng.randint(0, 63),
                                                             cand_base=0x40 * rng.randint(0, 99),
                                                             scale=len(expected)))
            expected.append((prod, width, len(expected)))
            posted[prod] += 1
            prod = (prod + 1) % size
        await bench.write(JOB_PROD, prod)
        if len(expected) == 9:
            dut._log.info("disabling for a while")
            await bench.write(CTRL, 0)
            await bench.cycles(100)
            reads = len(bench.desc.requests)
            await bench.cycles(100)
            assert len(bench.desc.requests) == reads, "descriptor read while disabled"
            await bench.write(CTRL, CTRL_ENABLE)
    await bench.wait_for(lambda: len(seq.jobs) == total, 6000, "all jobs")
    await bench.cycles(80)
    for job, (index, width, scale) in zip(seq.jobs, expected):
        assert job["index"] == index and job["width"] == width and job["scale"] == scale, \
            f"job {scale}: got index {job['index']} width {job['width']}"
        assert job["read_err"] == 0 and job["fault"] == 0
    assert await bench.read(JOB_CONS) == prod
    assert await bench.read(JOB_FETCH) == prod
    assert seq.max_ahead <= 2, f"fetch ran {seq.max_ahead} slots ahead of the consumer"
    assert len(bench.desc.requests) == total


@cocotb.test()
async def test_descriptor_checks(dut):
    """Width, height, table start and candidate alignment, in priority order."""
    bench = await setup(dut, 6)
    base = 0x20000
    cases = [
        (dict(width=0), 1), (dict(width=641), 1), (dict(width=640, height=1023, table_start=63), 0),
        (dict(width=1, height=1), 0), (dict(height=0), 2), (dict(height=1024), 2),
        (dict(table_start=64), 3), (dict(table_start=255), 3), (dict(cand_base=0x8020), 4),
        (dict(cand_base=0x8001), 4), (dict(width=0, height=0, table_start=64, cand_base=3), 1),
        (dict(height=2000, table_start=70, cand_base=3), 2), (dict(table_start=64, cand_base=0x10), 3),
        (dict(width=0xFFFF), 1),
    ]
    await bench.write(JOB_BASE, base)
    await bench.write(JOB_SIZE, 256)
    for index, (fields, _) in enumerate(cases):
        bench.memory.write(base + 32 * index, desc_bytes(**fields))
    seq = Sequencer(bench, run_cycles=(1, 5))
    cocotb.start_soon(seq.run())
    await size_queues(bench)
    await bench.write(CTRL, CTRL_ENABLE)
    await bench.write(JOB_PROD, len(cases))
    await bench.wait_for(lambda: len(seq.jobs) == len(cases), 3000, "checked jobs")
    for job, (fields, fault) in zip(seq.jobs, cases):
        assert job["fault"] == fault, f"{fields}: fault {job['fault']}, expected {fault}"
        assert job["read_err"] == 0


@cocotb.test()
async def test_held_descriptor_error(dut):
    """A prefetched descriptor's read error waits until that job is offered."""
    bench = await setup(dut, 7)
    base = 0x30000
    await bench.write(JOB_BASE, base)
    await bench.write(JOB_SIZE, 8)
    for index in range(4):
        bench.memory.write(base + 32 * index, desc_bytes(width=100 + index))
    bench.desc.error_addrs[base + 32] = (1, SLVERR)
    bench.desc.error_addrs[base + 64] = (0, DECERR)
    seq = Sequencer(bench, run_cycles=(150, 150))
    cocotb.start_soon(seq.run())
    await size_queues(bench)
    await bench.write(CTRL, CTRL_ENABLE)
    await bench.write(JOB_PROD, 4)
    await bench.wait_for(lambda: len(seq.jobs) == 1, 500, "first job")
    await bench.cycles(60)
    dut._log.info("second descriptor failed while the first job runs")
    assert len(bench.desc.requests) == 2, "prefetch did not happen during the first job"
    assert val(dut.job_valid) == 1 and val(dut.job_read_err) == 1
    assert len(seq.jobs) == 1, "the failed prefetch disturbed the running job"
    await bench.wait_for(lambda: len(seq.jobs) == 4, 3000, "remaining jobs")
    first, second, third, fourth = seq.jobs
    assert first["read_err"] == 0 and first["width"] == 100
    assert (second["read_err"], second["resp"], second["fault"], second["index"]) == (1, SLVERR, 0, 1)
    assert (third["read_err"], third["resp"], third["fault"], third["index"]) == (1, DECERR, 0, 2)
    assert fourth["read_err"] == 0 and fourth["width"] == 103


# ---------------------------------------------------------------------------
# Event writer


class Firmware:
    """Consumes the event queue: reads valid slots in order, records and clears them."""

    def __init__(self, bench, base, size):
        self.bench = bench
        self.base = base
        self.size = size
        self.position = 0
        self.seen = []
        self.active = True

    async def run(self, chance=0.05, delay=0):
        rng = self.bench.rng
        await self.bench.cycles(delay)
        while True:
            await FallingEdge(self.bench.dut.clk)
            if not self.active or rng.random() > chance:
                continue
            addr = self.base + 4 * self.position
            word = self.bench.memory.word(addr)
            if word >> 31:
                self.seen.append((self.position, word))
                self.bench.memory.set_word(addr, word & 0x7FFFFFFF)
                self.position = (self.position + 1) % self.size


async def setup_queue(bench, base, size, retry=5):
    await bench.write(EVQ_BASE, base)
    await bench.write(EVQ_SIZE, size)
    await bench.write(RETRY, retry)


async def size_queues(bench, job_size=2, evq_base=0xF0000, evq_size=64):
    """Give the ring and the event queue legal sizes, which a CTRL.ENABLE write needs."""
    if await bench.read(JOB_SIZE) < 2:
        await bench.write(JOB_SIZE, job_size)
    if await bench.read(EVQ_SIZE) < 2:
        await setup_queue(bench, evq_base, evq_size, retry=64)


@cocotb.test(timeout_time=RANDOM_EVENT_CYCLES * CLOCK_NS, timeout_unit="ns")
async def test_event_writer_random(dut):
    """Random valid slots cleared by firmware while the writer runs, with wrap and retry."""
    bench = await setup(dut, 8)
    rng = bench.rng
    for base, size, count in ((0x40000, 7, 40), (0x41000, 4, 25), (0x42000, 2, 6)):
        dut._log.info(f"queue at {base:#x} with {size} slots")
        await bench.write(CTRL, CTRL_SOFT_RESET)
        await bench.wait_for(lambda: val(dut.soft_reset) == 1, 100, "soft reset")
        await bench.wait_for(lambda: val(dut.soft_reset) == 0, 100, "soft reset end")
        await setup_queue(bench, base, size, retry=rng.randint(1, 20))
        firmware = Firmware(bench, base, size)
        # Leave the last lap's entries from the firmware position to the end unconsumed
        start = rng.choice([0, 0, rng.randrange(size)])
        firmware.position = start
        stale = size - start
        for slot in range(start):
            bench.memory.set_word(base + 4 * slot, rng.getrandbits(31))
        for slot in range(start, size):
            bench.memory.set_word(base + 4 * slot, 0x80000000 | slot)
        events = [evt_word(rng.randint(0, 3), index, rng.getrandbits(20)) for index in range(count)]
        writes_before = len(bench.wr.writes)
        task = cocotb.start_soon(firmware.run(chance=rng.choice([0.02, 0.1, 0.5]), delay=40))
        for event in events:
            await hand_event(dut, event)
            if rng.random() < 0.3:
                await bench.cycles(rng.randint(1, 40))
        await bench.wait_for(lambda: len(firmware.seen) == count + stale, 20000, "all events consumed")
        task.cancel()
        got = firmware.seen[stale:]
        for number, ((slot, word), event) in enumerate(zip(got, events)):
            assert word & 0x3FFFFFFF == event, f"event {number}: {word:#x}, expected {event:#x}"
            assert word >> 30 & 1 == (1 if slot == size - 1 else 0), f"wrap bit wrong in slot {slot}"
        assert len(bench.wr.writes) - writes_before == count, "an event was written more than once"
        assert await bench.read(EVQ_PROD) == count % size
        if start == 0:
            assert await bench.read(INT_STATUS) & INT_EVQ_OVERFLOW, "overflow interrupt missing"
        assert await bench.read(STATUS) & ST_EVQ_OVERFLOW == 0


@cocotb.test()
async def test_full_queue_coalescing(dut):
    """The coalescing timeout fires while the writer waits on a full queue; no event is lost."""
    bench = await setup(dut, 9)
    base, size, timeout = 0x50000, 4, 300
    await setup_queue(bench, base, size, retry=10)
    await bench.write(FRAME_THRESH, 5)
    await bench.write(COAL_TIMEOUT, timeout)
    await bench.write(INT_ENABLE, INT_FRAME | INT_EVQ_OVERFLOW)
    bench.memory.set_word(base + 8, 0x80000000)
    bench.memory.set_word(base + 12, 0x80000000)
    events = [evt_word(0, i, i) for i in range(3)]
    for event in events:
        await hand_event(dut, event)
    await bench.wait_for(lambda: len(bench.wr.writes) == 2, 500, "two writes")
    first_response = bench.wr.response_cycles[0]
    await bench.wait_for(lambda: val(dut.irq) == 1, 500, "overflow interrupt")
    assert await bench.read(STATUS) & ST_EVQ_OVERFLOW
    assert await bench.read(FRAME_COUNT) == 3
    await bench.write(INT_STATUS, INT_EVQ_OVERFLOW)
    await bench.write(INT_ENABLE, INT_FRAME)
    await bench.wait_for(lambda: val(dut.irq) == 1, timeout + 100, "coalescing timeout")
    fired = bench.wr.cycle - first_response
    assert timeout - 2 <= fired <= timeout + 4, f"coalescing fired after {fired} cycles, expected {timeout}"
    assert len(bench.wr.writes) == 2, "the waiting event was written over a valid slot"
    assert await bench.read(FRAME_COUNT) == 5, "timeout did not reload the count"
    assert await bench.read(STATUS) & ST_EVQ_OVERFLOW
    dut._log.info("freeing the slot")
    bench.memory.set_word(base + 8, 0)
    await bench.wait_for(lambda: len(bench.wr.writes) == 3, 500, "third write")
    await bench.cycles(5)
    assert bench.memory.word(base + 8) == 0x80000000 | events[2]
    assert await bench.read(FRAME_COUNT) == 4
    assert await bench.read(STATUS) & ST_EVQ_OVERFLOW == 0


@cocotb.test()
async def test_frame_count_interrupt(dut):
    """The frame interrupt fires after every FRAME_THRESH events written."""
    bench = await setup(dut, 10)
    base, size = 0x60000, 16
    await setup_queue(bench, base, size)
    await bench.write(FRAME_THRESH, 3)
    assert await bench.read(FRAME_COUNT) == 3
    for number in range(1, 8):
        await hand_event(dut, evt_word(0, number))
        await bench.wait_for(lambda: len(bench.wr.writes) == number, 300, "event write")
        await bench.cycles(3)
        status = await bench.read(INT_STATUS)
        expect_count = 3 - number % 3
        assert await bench.read(FRAME_COUNT) == expect_count, f"after event {number}"
        assert bool(status & INT_FRAME) == (number % 3 == 0), f"frame interrupt after event {number}"
        await bench.write(INT_STATUS, INT_FRAME)
    await bench.write(FRAME_THRESH, 0)
    for number in range(8, 12):
        await hand_event(dut, evt_word(0, number))
    await bench.wait_for(lambda: len(bench.wr.writes) == 11, 1000, "event writes")
    await bench.cycles(5)
    assert await bench.read(INT_STATUS) & INT_FRAME == 0, "frame interrupt with the count disabled"
    assert await bench.read(FRAME_COUNT) == 0


@cocotb.test()
async def test_event_error_restart(dut):
    """An error on a slot read or event write stops the writer with the event kept; restart resumes at 0."""
    bench = await setup(dut, 11)
    base, size = 0x70000, 6
    await setup_queue(bench, base, size)
    await size_queues(bench)
    for number in range(2):
        await hand_event(dut, evt_word(0, number))
    await bench.wait_for(lambda: len(bench.wr.writes) == 2, 500, "two writes")

    dut._log.info("slot read error")
    bench.slot.error_addrs[base] = (0, SLVERR)
    await hand_event(dut, evt_word(0, 0x42))
    await bench.wait_for(lambda: val(dut.slot_req_valid) == 0 and len(bench.slot.requests) >= 3, 200, "slot read")
    await bench.cycles(30)
    assert await bench.read(STATUS) & ST_EVQ_STOPPED
    assert await bench.read(INT_STATUS) & INT_EVQ_FAULT
    assert await bench.read(LAST_ERROR) == (1 << 31) | (SLVERR << 12) | (CL_SLOT << 8) | 0x42
    await bench.write(LAST_ERROR, 0x1234)
    assert await bench.read(LAST_ERROR) == 0

    dut._log.info("queue fills while stopped; restart without stop has no effect later")
    for number in range(7):
        await hand_event(dut, evt_word(0, 0x50 + number))
    await bench.cycles(5)
    assert val(dut.evt_space) == 0, "eight events queued but room reported"
    assert len(bench.wr.writes) == 2
    bench.slot.error_addrs.clear()
    bench.memory.write(base, bytes(4 * size))
    bench.wr.errors = [OKAY, OKAY, DECERR]
    await bench.write(CTRL, CTRL_EVQ_RESTART)
    await bench.wait_for(lambda: len(bench.wr.writes) == 4, 1000, "writes after restart")
    await bench.cycles(5)
    assert bench.memory.word(base) == 0x80000000 | evt_word(0, 0x42), "kept event not written to slot 0"
    assert bench.memory.word(base + 4) == 0x80000000 | evt_word(0, 0x50)

    dut._log.info("event write error")
    await bench.poll(STATUS, ST_EVQ_STOPPED, 100, "writer stop after the write error")
    assert await bench.read(EVQ_PROD) == 2
    assert await bench.read(LAST_ERROR) == (1 << 31) | (DECERR << 12) | (CL_EVENT << 8) | 0x51
    assert len(bench.wr.writes) == 4
    bench.memory.write(base, bytes(4 * size))
    await bench.write(CTRL, CTRL_ENABLE | CTRL_EVQ_RESTART)
    firmware = Firmware(bench, base, size)
    task = cocotb.start_soon(firmware.run(chance=0.3))
    await bench.wait_for(lambda: len(firmware.seen) == 6, 4000, "remaining events")
    task.cancel()
    got = [word & 0x3FFFFFFF for _, word in firmware.seen]
    assert got == [evt_word(0, 0x51 + n) for n in range(6)], f"events after restart {got}"
    assert await bench.read(STATUS) & ST_EVQ_STOPPED == 0
    prod = await bench.read(EVQ_PROD)
    await bench.write(CTRL, CTRL_EVQ_RESTART)
    assert await bench.read(EVQ_PROD) == prod, "restart acted while the writer was running"


# ---------------------------------------------------------------------------
# Soft reset, debug window, performance counters


@cocotb.test()
async def test_soft_reset(dut):
    """Quiesce until idle, a four-cycle pulse, registers reset, tables kept, access right after."""
    bench = await setup(dut, 12)
    await bench.write(OPC_WIN + 16 * 5 + 8, 0xCAFEF00D)
    await bench.write(THR_WIN + 4 * 77, 0x1ABCD)
    await bench.write(WT_BASE, 0x1230)
    await setup_queue(bench, 0x80000, 8)
    await size_queues(bench)
    await bench.write(CTRL, CTRL_ENABLE)
    dut.ctrl_busy.value = 1
    dut.ctrl_axi_idle.value = 0
    for index in range(3):
        await hand_event(dut, evt_word(0, index))
    await bench.cycles(60)
    await bench.write(CTRL, CTRL_SOFT_RESET | CTRL_ABORT)
    await bench.cycles(2)
    assert val(dut.ctrl_quiesce) == 1
    assert val(dut.ctrl_abort) == 0
    status = await bench.read(STATUS)
    assert status & ST_SOFT_RESET and status & ST_BUSY
    assert await bench.read(CTRL) == CTRL_ENABLE
    await bench.cycles(50)
    assert val(dut.soft_reset) == 0, "soft reset pulsed while busy"
    dut.ctrl_busy.value = 0
    await bench.cycles(20)
    assert val(dut.soft_reset) == 0, "soft reset pulsed with the memory port busy"
    writes = len(bench.wr.writes)
    dut.ctrl_axi_idle.value = 1
    pulse = 0
    while pulse == 0 or val(dut.soft_reset):
        await ReadOnly()
        if val(dut.soft_reset):
            assert val(dut.s_axil_awready) == 0 and val(dut.s_axil_arready) == 0
            pulse += 1
        await FallingEdge(dut.clk)
    assert pulse == 4, f"soft reset lasted {pulse} cycles"
    assert val(dut.ctrl_quiesce) == 0
    data = await bench.read(ID)
    assert data == 0x53514231
    for addr in (CTRL, WT_BASE, EVQ_BASE, STATUS, EVQ_PROD):
        assert await bench.read(addr) == 0, f"{addr:#x} not reset by the soft reset"
    assert await bench.read(OPC_WIN + 16 * 5 + 8) == 0xCAFEF00D
    assert await bench.read(THR_WIN + 4 * 77) == 0x1ABCD
    assert len(bench.wr.writes) == writes
    assert val(dut.evt_space) == 1


@cocotb.test()
async def test_soft_reset_first_cycle(dut):
    """A read offered during the pulse is accepted in the first cycle after it ends."""
    bench = Bench(dut, 13)
    await bench.reset()
    assert await raw_write(dut, WT_BASE, 0x5550) == OKAY
    assert await raw_write(dut, CTRL, CTRL_SOFT_RESET) == OKAY
    await bench.wait_for(lambda: val(dut.soft_reset) == 1, 50, "soft reset pulse")
    dut.s_axil_araddr.value = WT_BASE
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    cycles_low = 0
    while True:
        await ReadOnly()
        in_pulse = val(dut.soft_reset)
        ready = val(dut.s_axil_arready)
        if in_pulse:
            assert not ready, "ready high during the soft reset pulse"
            cycles_low += 1
        else:
            assert ready, "read not accepted in the first cycle after the soft reset"
            break
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    await bench.wait_for(lambda: val(dut.s_axil_rvalid) == 1, 20, "read response")
    assert val(dut.s_axil_rdata) == 0 and val(dut.s_axil_rresp) == OKAY
    assert cycles_low == 4


@cocotb.test()
async def test_debug_window(dut):
    """Auto-increment, SLVERR while busy without increment, and wrap of DBG_ADDR."""
    bench = await setup(dut, 14)
    rng = bench.rng
    start = 0x7FFC
    await bench.write(DBG_ADDR, start)
    values = [rng.getrandbits(32) for _ in range(8)]
    for value in values:
        await bench.write(DBG_DATA, value)
    assert await bench.read(DBG_ADDR) == start + 8
    for offset, value in enumerate(values):
        assert bench.spad.get(start + offset) == value, f"spad word {start + offset:#x}"
    await bench.write(DBG_ADDR, start)
    for value in values:
        assert await bench.read(DBG_DATA) == value
    assert await bench.read(DBG_ADDR) == start + 8

    dut._log.info("busy: SLVERR and no increment")
    dut.ctrl_busy.value = 1
    await bench.read(DBG_DATA, expect_resp=SLVERR)
    await bench.write(DBG_DATA, 1, expect_resp=SLVERR)
    assert await bench.read(DBG_ADDR) == start + 8
    assert bench.spad.get(start + 8) is None
    dut.ctrl_busy.value = 0
    dut.ctrl_halted.value = 1
    bench.spad[0] = 0x13579BDF
    await bench.write(DBG_ADDR, 0xFFFF)
    await bench.write(DBG_DATA, 0x2468)
    assert await bench.read(DBG_ADDR) == 0, "DBG_ADDR did not wrap"
    assert await bench.read(DBG_DATA) == 0x13579BDF
    assert bench.spad[0xFFFF] == 0x2468


@cocotb.test()
async def test_debug_read_timeout(dut):
    """A debug read that the scratchpad never answers completes with SLVERR and keeps DBG_ADDR."""
    bench = await setup(dut, 16)
    start = 0x0120
    bench.spad[start] = 0x0BADF00D
    bench.spad[start + 1] = 0x600DCAFE

    dut._log.info("a slow answer within 8 cycles completes normally")
    bench.dbg_delay = 5
    await bench.write(DBG_ADDR, start)
    assert await bench.read(DBG_DATA) == 0x0BADF00D
    assert await bench.read(DBG_ADDR) == start + 1
    bench.dbg_delay = None

    dut._log.info("withholding the answer")
    bench.dbg_withhold = True
    await bench.write(DBG_ADDR, start)
    for _ in range(3):
        begin = bench.wr.cycle
        await bench.read(DBG_DATA, expect_resp=SLVERR)
        dut._log.info("timed-out read took %d cycles", bench.wr.cycle - begin)
        assert await bench.read(DBG_ADDR) == start, "DBG_ADDR moved on a timed-out read"

    dut._log.info("answers resume")
    bench.dbg_withhold = False
    assert await bench.read(DBG_DATA) == 0x0BADF00D
    assert await bench.read(DBG_DATA) == 0x600DCAFE
    assert await bench.read(DBG_ADDR) == start + 2


@cocotb.test()
async def test_perf_counters(dut):
    """Counters clear at job start, count while the job runs and hold after it."""
    bench = await setup(dut, 15)
    rng = bench.rng
    for job in range(2):
        totals = {"total": 0, "issue": 0, "stall": [0] * 4, "gap": 0, "layers": 0, "layer": {}}
        await FallingEdge(dut.clk)
        dut._log.info(f"job {job}")
        dut.perf_start.value = 1
        dut.perf_run.value = 1
        for cycle in range(rng.randint(300, 500)):
            issue = rng.random() < 0.6
            stall = 0 if issue else (1 << rng.randrange(4)) if rng.random() < 0.8 else 0
            dut.perf_issue.value = int(issue)
            dut.perf_stall.value = stall
            totals["total"] += 1
            totals["issue"] += int(issue)
            for cause in range(4):
                totals["stall"][cause] += stall >> cause & 1
            end = cycle > 0 and rng.random() < 0.03
            dut.perf_layer_end.value = int(end)
            if end:
                index = rng.randrange(64)
                cycles = rng.getrandbits(20)
                dut.perf_layer_index.value = index
                dut.perf_layer_cycles.value = cycles
                totals["layer"][index] = cycles
                totals["layers"] += 1
            gap = cycle > 0 and rng.random() < 0.03
            dut.perf_gap_valid.value = int(gap)
            if gap:
                value = rng.randint(1, 500)
                dut.perf_gap.value = value
                totals["gap"] = max(totals["gap"], value)
            await FallingEdge(dut.clk)
            dut.perf_start.value = 0
        for name in ("perf_run", "perf_issue", "perf_stall", "perf_layer_end", "perf_gap_valid"):
            getattr(dut, name).value = 0
        await bench.cycles(20)
        assert await bench.read(PERF_TOTAL) == totals["total"]
        assert await bench.read(PERF_ISSUE) == totals["issue"]
        for cause in range(4):
            assert await bench.read(PERF_STALL[cause]) == totals["stall"][cause], f"stall cause {cause}"
        assert await bench.read(PERF_MAX_GAP) == totals["gap"]
        assert await bench.read(PERF_LAYERS) == totals["layers"]
        for index in range(64):
            assert await bench.read(PERF_LAYER + 4 * index) == totals["layer"].get(index, 0), f"layer {index}"
