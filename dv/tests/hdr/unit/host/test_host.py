"""HDR host port unit tests: register map, push checks, frame queue, curve banks and interrupts."""

import logging
import os
import random
import warnings

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

# Register offsets of the interface specification
ID = 0x000
CONFIG = 0x004
CTRL = 0x008
STATUS = 0x00C
INT_STATUS = 0x010
INT_ENABLE = 0x014
PUSH = 0x018
PUSH_STATUS = 0x01C
ERR_STATUS = 0x020
DONE_STATUS = 0x024
PERF_CYCLES = 0x030
PERF_WAIT = [0x034, 0x038, 0x03C, 0x040]
PERF_WAIT_OUT = 0x044
FRAME_WIDTH = 0x100
FRAME_HEIGHT = 0x104
FRAME_MODE = 0x108
FRAME_ID = 0x10C
E0, E1, E2, REF, OUT = range(5)
BASE = [0x110, 0x118, 0x120, 0x128, 0x130]
STRIDE = [0x114, 0x11C, 0x124, 0x12C, 0x134]
STATS_BASE = 0x138
E1_RATIO = 0x13C
E2_RATIO = 0x140
BLACK = [0x200, 0x204, 0x208, 0x20C]
SAT_LEVEL = 0x210
DARK_LEVEL = 0x214
SIGMA_K = 0x218

ID_VALUE = 0x51484452
STREAM_BEATS = 64
MAX_WIDTH = int(os.environ.get("HDR_MAX_WIDTH", "2048"))

# Width of the frames that pass the checks in either build
FRAME_W = min(640, MAX_WIDTH - 16)

CTRL_ENABLE, CTRL_ABORT, CTRL_RESUME = 1, 2, 4
INT_FRAME_DONE, INT_FRAME_ERROR, INT_PUSH_REFUSED, INT_ABORT_DONE = 1, 2, 4, 8

# Push reasons
OK, FULL, WIDTH, HEIGHT, EXPOSURES, RATIO, ALIGN, SHORT = range(8)

# Curves: name, offset in bank, knots, stored field mask, clamp
CURVES = [
    ("weight", 0x000, 17, 0x1FF, 256),
    ("ghost", 0x080, 17, 0xFFF, None),
    ("tone", 0x100, 74, 0xFFF, None),
    ("sigma", 0x300, 33, 0xFFFF0FFF, None),
    ("motion", 0x400, 17, 0x7F, 64),
]

OKAY = 0
SLVERR = 2

# The AXI master library still uses calls that cocotb 2 marks as deprecated
warnings.filterwarnings("ignore", category=DeprecationWarning)
CLOCK_NS = 10

# Read-write registers: reset value and writable bits
RW_REGS = {
    CTRL: (0, 0x1),
    INT_ENABLE: (0, 0xF),
    FRAME_WIDTH: (0, 0x1FFF),
    FRAME_HEIGHT: (0, 0x1FFF),
    FRAME_MODE: (0, 0x1173),
    FRAME_ID: (0, 0xFFFF),
    **{addr: (0, 0xFFFFFFFF) for addr in BASE + STRIDE},
    STATS_BASE: (0, 0xFFFFFFFF),
    E1_RATIO: (0x100, 0xFFFF),
    E2_RATIO: (0x100, 0xFFFF),
    **{addr: (0, 0xFFF) for addr in BLACK},
    SAT_LEVEL: (0xFFF, 0xFFF),
    DARK_LEVEL: (0, 0xFFF),
    SIGMA_K: (0x20, 0xFF),
}

# Read-only registers and their reset values with the frame control inputs at 0
RO_REGS = {
    ID: ID_VALUE,
    CONFIG: MAX_WIDTH | (STREAM_BEATS << 16),
    STATUS: 0,
    INT_STATUS: 0,
    PUSH: 0,
    PUSH_STATUS: 0,
    ERR_STATUS: 0,
    DONE_STATUS: 0,
    PERF_CYCLES: 0,
    **{addr: 0 for addr in PERF_WAIT},
    PERF_WAIT_OUT: 0,
}

UNMAPPED = [0x028, 0x02C, 0x048, 0x04C, 0x080, 0x0FC, 0x144, 0x148, 0x1FC, 0x21C, 0x220, 0x300, 0x800,
            0xFFC, 0x3000, 0x3FFC, 0x4000, 0x8000, 0xF000, 0xFFFC]
UNLISTED_CURVE = [0x044, 0x048, 0x07C, 0x0C4, 0x0FC, 0x228, 0x22C, 0x2FC, 0x384, 0x3FC, 0x444, 0x480, 0x800,
                  0xFFC]


def val(signal):
    return int(signal.value)


def bank_addr(bank, offset):
    return 0x1000 * (bank + 1) + offset


def store_value(curve, value):
    """The value a curve word reads back after a write, from the curve table of the specification."""
    name, _, _, mask, clamp = curve
    value &= mask
    if clamp is not None and value > clamp:
        value = clamp
    return value


def default_frame():
    return {
        "width": FRAME_W, "height": 360, "cfa": 1, "exposures": 3, "ref_enable": 1, "bank": 1, "frame_id": 0x1234,
        "base": [0x10000000, 0x11000000, 0x12000000, 0x13000000, 0x14000000],
        "stride": [2 * FRAME_W, 2 * FRAME_W, 2 * FRAME_W + 16, 2048, 2 * FRAME_W],
        "stats_base": 0x15000000, "ratio": [0x0800, 0x4000],
    }


def default_globals():
    return {"black": [64, 65, 66, 67], "sat_level": 4000, "dark_level": 80, "sigma_k": 0x28}


def mode_word(frame):
    return frame["cfa"] | (frame["exposures"] << 4) | (frame["ref_enable"] << 8) | (frame["bank"] << 12)


def push_reason(frame, level):
    """Push check of the specification, first failing reason in table order."""
    width, height, exposures = frame["width"], frame["height"], frame["exposures"]
    if level >= 2:
        return FULL
    if width % 2 or width < 16 or width > MAX_WIDTH:
        return WIDTH
    if height % 2 or height < 8 or height > 4096:
        return HEIGHT
    if exposures == 0 or exposures > 3:
        return EXPOSURES
    used = [True, exposures >= 2, exposures == 3, bool(frame["ref_enable"]), True]
    if (used[E1] and frame["ratio"][0] < 0x100) or (used[E2] and frame["ratio"][1] < 0x100):
        return RATIO
    for stream in range(5):
        if used[stream] and (frame["base"][stream] % 16 or frame["stride"][stream] % 16):
            return ALIGN
    if frame["stats_base"] % 512:
        return ALIGN
    for stream in range(5):
        if used[stream] and frame["stride"][stream] < 2 * width:
            return SHORT
    return OK


class Bench:
    def __init__(self, dut, seed=1, master=True):
        self.dut = dut
        self.rng = random.Random(seed)
        for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axil_bready", "s_axil_rready",
                     "s_axil_awaddr", "s_axil_araddr", "s_axil_wdata", "s_axil_awprot", "s_axil_arprot",
                     "queue_ready", "ctl_busy", "ctl_halted", "ctl_aborting", "ctl_run_valid", "ctl_run_bank",
                     "ctl_done", "ctl_done_id", "ctl_error", "ctl_error_stream", "ctl_error_resp", "ctl_error_id",
                     "ctl_abort_done", "ctl_perf_cycles", "ctl_perf_wait_stream", "ctl_perf_wait_out",
                     "cfg_bank"):
            getattr(dut, name).value = 0
        dut.s_axil_wstrb.value = 0xF
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.axil = None
        if master:
            self.start_master()

    def start_master(self):
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(self.dut, "s_axil"), self.dut.clk, self.dut.rst_n,
                                  reset_active_level=False)
        self.axil.write_if.log.setLevel(logging.WARNING)
        self.axil.read_if.log.setLevel(logging.WARNING)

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
        assert int(result.resp) == expect_resp, \
            f"read {addr:#06x}: response {int(result.resp)}, expected {expect_resp}"
        return int.from_bytes(result.data, "little")

    async def write(self, addr, value, expect_resp=OKAY):
        result = await self.axil.write(addr, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        assert int(result.resp) == expect_resp, \
            f"write {addr:#06x}: response {int(result.resp)}, expected {expect_resp}"

    async def pulse(self, **signals):
        """Drive frame control inputs for exactly one cycle."""
        await FallingEdge(self.dut.clk)
        for name, value in signals.items():
            getattr(self.dut, name).value = value
        await FallingEdge(self.dut.clk)
        for name in signals:
            if name in ("ctl_done", "ctl_error", "ctl_abort_done", "queue_ready"):
                getattr(self.dut, name).value = 0

    async def write_at_commit(self, addr, value, expect_resp=OKAY, **signals):
        """Write a register and hold inputs high in exactly the cycle in which the write commits."""
        seen = []

        async def watch():
            while True:
                await FallingEdge(self.dut.clk)
                if val(self.dut.u_regs.write_commit):
                    for name, level in signals.items():
                        getattr(self.dut, name).value = level
                    seen.append(True)
                    await FallingEdge(self.dut.clk)
                    for name in signals:
                        getattr(self.dut, name).value = 0
                    return

        watcher = cocotb.start_soon(watch())
        await self.write(addr, value, expect_resp)
        await self.cycles(2)
        watcher.cancel()
        assert seen, "the write never reached its commit cycle"

    async def write_frame(self, frame, globals_=None):
        await self.write(FRAME_WIDTH, frame["width"])
        await self.write(FRAME_HEIGHT, frame["height"])
        await self.write(FRAME_MODE, mode_word(frame))
        await self.write(FRAME_ID, frame["frame_id"])
        for stream in range(5):
            await self.write(BASE[stream], frame["base"][stream])
            await self.write(STRIDE[stream], frame["stride"][stream])
        await self.write(STATS_BASE, frame["stats_base"])
        await self.write(E1_RATIO, frame["ratio"][0])
        await self.write(E2_RATIO, frame["ratio"][1])
        if globals_ is not None:
            await self.write_globals(globals_)

    async def write_globals(self, globals_):
        for channel in range(4):
            await self.write(BLACK[channel], globals_["black"][channel])
        await self.write(SAT_LEVEL, globals_["sat_level"])
        await self.write(DARK_LEVEL, globals_["dark_level"])
        await self.write(SIGMA_K, globals_["sigma_k"])

    async def push(self):
        await self.write(PUSH, 1)
        status = await self.read(PUSH_STATUS)
        return status & 0xF

    async def level(self):
        return (await self.read(STATUS) >> 4) & 3

    async def take(self):
        """Take the queue head as frame control does."""
        assert val(self.dut.queue_valid), "take from an empty queue"
        await self.pulse(queue_ready=1)

    def head(self):
        """Read the queue head from the harness ports."""
        dut = self.dut
        base = val(dut.queue_base)
        stride = val(dut.queue_stride)
        ratio = val(dut.queue_ratio)
        black = val(dut.queue_black)
        frame = {
            "width": val(dut.queue_width), "height": val(dut.queue_height), "cfa": val(dut.queue_cfa),
            "exposures": val(dut.queue_exposures), "ref_enable": val(dut.queue_ref_enable),
            "bank": val(dut.queue_bank), "frame_id": val(dut.queue_frame_id),
            "base": [(base >> (32 * s)) & 0xFFFFFFFF for s in range(5)],
            "stride": [(stride >> (32 * s)) & 0xFFFFFFFF for s in range(5)],
            "stats_base": val(dut.queue_stats_base), "ratio": [ratio & 0xFFFF, ratio >> 16],
        }
        globals_ = {
            "black": [(black >> (12 * c)) & 0xFFF for c in range(4)], "sat_level": val(dut.queue_sat_level),
            "dark_level": val(dut.queue_dark_level), "sigma_k": val(dut.queue_sigma_k),
        }
        return frame, globals_

    def check_head(self, frame, globals_, what):
        got_frame, got_globals = self.head()
        assert got_frame == frame, f"{what}: queue head frame {got_frame}, expected {frame}"
        assert got_globals == globals_, f"{what}: queue head globals {got_globals}, expected {globals_}"


async def setup(dut, seed=1):
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value, read-write fields keep their bits, read-only ignore writes."""
    bench = await setup(dut)
    dut._log.info("checking reset values of %d registers", len(RW_REGS) + len(RO_REGS))
    for addr, (reset, _) in RW_REGS.items():
        got = await bench.read(addr)
        assert got == reset, f"{addr:#05x} resets to {got:#x}, expected {reset:#x}"
    for addr, reset in RO_REGS.items():
        got = await bench.read(addr)
        assert got == reset, f"{addr:#05x} resets to {got:#x}, expected {reset:#x}"
    assert val(dut.queue_valid) == 0 and val(dut.irq) == 0 and val(dut.ctl_enable) == 0

    dut._log.info("checking writable bits")
    for addr, (_, mask) in RW_REGS.items():
        for pattern in (0xFFFFFFFF, 0x5A5A5A5A, 0xA5A5A5A5, 0):
            await bench.write(addr, pattern)
            got = await bench.read(addr)
            assert got == pattern & mask, f"{addr:#05x}: wrote {pattern:#x}, read {got:#x}"

    dut._log.info("checking that read-only registers ignore writes with OKAY")
    for addr, reset in RO_REGS.items():
        if addr == PUSH:
            continue
        await bench.write(addr, 0xFFFFFFFF)
        got = await bench.read(addr)
        assert got == reset, f"read-only {addr:#05x} changed to {got:#x}"


@cocotb.test()
async def test_unmapped(dut):
    """Unmapped offsets and unlisted curve offsets complete with SLVERR, read 0 and change nothing."""
    bench = await setup(dut)
    frame = default_frame()
    await bench.write_frame(frame, default_globals())
    await bench.write(INT_ENABLE, 0x5)
    for addr in UNMAPPED + [bank_addr(b, o) for b in (0, 1) for o in UNLISTED_CURVE]:
        dut._log.info("unmapped %#06x", addr)
        assert await bench.read(addr, expect_resp=SLVERR) == 0, f"{addr:#06x} reads nonzero data"
        await bench.write(addr, 0xFFFFFFFF, expect_resp=SLVERR)
    assert await bench.read(FRAME_WIDTH) == frame["width"]
    assert await bench.read(STRIDE[E0]) == frame["stride"][E0]
    assert await bench.read(INT_ENABLE) == 0x5
    assert await bench.read(INT_STATUS) == 0
    assert await bench.read(SIGMA_K) == default_globals()["sigma_k"]


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """Ready stays low in reset, and a write and a read in the first cycle after reset complete."""
    bench = Bench(dut, master=False)
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert val(dut.s_axil_awready) == 0 and val(dut.s_axil_wready) == 0 and val(dut.s_axil_arready) == 0
        assert val(dut.s_axil_bvalid) == 0 and val(dut.s_axil_rvalid) == 0

    dut._log.info("driving a write and a read in the cycle in which reset ends")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.s_axil_awaddr.value = FRAME_ID
    dut.s_axil_wdata.value = 0x0BAD
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    dut.s_axil_araddr.value = ID
    dut.s_axil_arvalid.value = 1
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    await ReadOnly()
    assert val(dut.s_axil_awready) == 1 and val(dut.s_axil_wready) == 1 and val(dut.s_axil_arready) == 1, \
        "the first cycle after reset does not accept an access"
    await FallingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_axil_arvalid.value = 0
    bresp = rresp = rdata = None
    for _ in range(20):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if val(dut.s_axil_bvalid) and bresp is None:
            bresp = val(dut.s_axil_bresp)
        if val(dut.s_axil_rvalid) and rresp is None:
            rresp, rdata = val(dut.s_axil_rresp), val(dut.s_axil_rdata)
    await FallingEdge(dut.clk)
    dut.s_axil_bready.value = 0
    dut.s_axil_rready.value = 0
    assert bresp == OKAY, f"first write response {bresp}"
    assert rresp == OKAY and rdata == ID_VALUE, f"first read {rresp} {rdata}"
    bench.start_master()
    assert await bench.read(FRAME_ID) == 0x0BAD


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset with a queue, interrupts and an access in flight returns every register to its reset value."""
    bench = await setup(dut)
    frame = default_frame()
    await bench.write_frame(frame, default_globals())
    assert await bench.push() == OK
    await bench.write(INT_ENABLE, 0xF)
    await bench.pulse(ctl_done=1, ctl_done_id=7)
    assert val(dut.irq) == 1

    dut._log.info("resetting with a read and a write in flight")
    cocotb.start_soon(bench.axil.write(FRAME_WIDTH, (100).to_bytes(4, "little")))
    cocotb.start_soon(bench.axil.read(ID, 4))
    await bench.cycles(2)
    await bench.reset()
    for addr, (reset, _) in RW_REGS.items():
        got = await bench.read(addr)
        assert got == reset, f"{addr:#05x} reads {got:#x} after reset, expected {reset:#x}"
    for addr, reset in RO_REGS.items():
        got = await bench.read(addr)
        assert got == reset, f"{addr:#05x} reads {got:#x} after reset, expected {reset:#x}"
    assert val(dut.queue_valid) == 0 and val(dut.irq) == 0


@cocotb.test()
async def test_push_reasons(dut):
    """Each refusal reason, the check order and what a refused push leaves unchanged."""
    bench = await setup(dut)
    await bench.write(INT_ENABLE, INT_PUSH_REFUSED)

    cases = []

    def case(name, **changes):
        frame = default_frame()
        for key, value in changes.items():
            if key.startswith("base_") or key.startswith("stride_"):
                field, stream = key.split("_")
                frame[field][int(stream)] = value
            elif key.startswith("ratio_"):
                frame["ratio"][int(key[-1])] = value
            else:
                frame[key] = value
        cases.append((name, frame))

    # One reason at a time
    case("accepted")
    case("odd width", width=641)
    case("narrow", width=14)
    case("zero width", width=0)
    case("too wide", width=MAX_WIDTH + 2)
    case("widest", width=MAX_WIDTH, stride_0=4 * MAX_WIDTH, stride_1=4 * MAX_WIDTH, stride_2=4 * MAX_WIDTH,
         stride_3=4 * MAX_WIDTH, stride_4=4 * MAX_WIDTH)
    case("narrowest", width=16)
    case("odd height", height=361)
    case("short", height=6)
    case("too tall", height=4098)
    case("tallest", height=4096)
    case("lowest", height=8)
    case("no exposures", exposures=0)
    case("four exposures", exposures=4)
    case("seven exposures", exposures=7)
    case("E1 ratio below one", ratio_0=0xFF)
    case("E2 ratio below one", ratio_1=0xFF)
    case("E1 ratio one", ratio_0=0x100, ratio_1=0x100)
    case("unused E2 ratio", exposures=2, ratio_1=0)
    case("unused E1 ratio", exposures=1, ratio_0=0, ratio_1=0)
    case("E0 base", base_0=0x10000008)
    case("E1 stride", stride_1=2 * FRAME_W + 8)
    case("OUT base", base_4=0x14000004)
    case("REF stride", stride_3=2 * FRAME_W + 24)
    case("stats base", stats_base=0x15000100)
    case("unused E2 base", exposures=2, base_2=0x3, stride_2=5)
    case("unused REF", ref_enable=0, base_3=0x1, stride_3=0)
    case("E0 stride short", stride_0=2 * FRAME_W - 16)
    case("OUT stride short", stride_4=16)
    case("REF stride short", stride_3=2 * FRAME_W - 16)
    case("E2 stride short", stride_2=2 * FRAME_W - 16)
    case("stride equal", stride_0=2 * FRAME_W)
    case("stride over 32 bits of width", stride_0=0xFFFFFFF0)

    # Two reasons, the first in table order wins
    case("width and height", width=15, height=7)
    case("height and exposures", height=7, exposures=0)
    case("exposures and ratio", exposures=0, ratio_0=0)
    case("ratio and align", ratio_1=0x80, base_1=0x3)
    case("align and stride", base_0=0x8, stride_4=16)
    case("width and stride", width=4000)

    for name, frame in cases:
        expected = push_reason(frame, 0)
        await bench.write_frame(frame)
        await bench.write(INT_STATUS, 0xF)
        got = await bench.push()
        dut._log.info("push %-28s reason %d, expected %d", name, got, expected)
        assert got == expected, f"{name}: reason {got}, expected {expected}"
        status = await bench.read(PUSH_STATUS)
        assert status >> 16 == frame["frame_id"], f"{name}: PUSH_STATUS.FRAME_ID {status >> 16:#x}"
        refused = expected != OK
        assert (await bench.read(INT_STATUS) & INT_PUSH_REFUSED) == (INT_PUSH_REFUSED if refused else 0)
        assert val(dut.irq) == int(refused)
        assert await bench.level() == (0 if refused else 1), f"{name}: queue level"
        if not refused:
            await bench.take()
            assert await bench.level() == 0

    dut._log.info("a write of 0 to PUSH does nothing")
    frame = default_frame()
    frame["width"] = 3
    await bench.write_frame(frame)
    assert await bench.push() == WIDTH
    await bench.write(INT_STATUS, 0xF)
    frame["width"] = FRAME_W
    frame["frame_id"] = 0x77
    await bench.write_frame(frame)
    await bench.write(PUSH, 0xFFFFFFFE)
    assert await bench.read(PUSH_STATUS) == (WIDTH | (0x1234 << 16))
    assert await bench.read(INT_STATUS) == 0
    assert await bench.level() == 0


@cocotb.test()
async def test_queue_full_and_take(dut):
    """Two entries, FULL on the third push, the head and its contents, and takes in order."""
    bench = await setup(dut)
    globals_ = default_globals()
    await bench.write_globals(globals_)
    frames = []
    for index in range(3):
        frame = default_frame()
        frame["frame_id"] = 0x100 + index
        frame["width"] = FRAME_W - 16 * index
        frame["stride"] = [2048] * 5
        frame["bank"] = index & 1
        frame["cfa"] = index
        frame["exposures"] = 1 + index
        frames.append(frame)

    dut._log.info("pushing two frames")
    for index in range(2):
        await bench.write_frame(frames[index])
        assert await bench.push() == OK
        assert await bench.level() == index + 1
        bench.check_head(frames[0], globals_, "first frame at the head")
    await bench.write_frame(frames[2])
    assert await bench.push() == FULL, "third push not refused as FULL"
    assert await bench.read(PUSH_STATUS) == FULL | (0x102 << 16)
    assert await bench.level() == 2
    bench.check_head(frames[0], globals_, "head after a refused push")

    dut._log.info("an invalid frame into a full queue reports FULL first")
    bad = dict(frames[2], width=3)
    await bench.write_frame(bad)
    assert await bench.push() == FULL

    dut._log.info("taking both frames")
    await bench.take()
    assert await bench.level() == 1
    bench.check_head(frames[1], globals_, "second frame after a take")
    await bench.take()
    assert await bench.level() == 0
    assert val(dut.queue_valid) == 0

    dut._log.info("push in the cycle of a take: level 2 refuses, level 1 accepts")
    for index in range(2):
        await bench.write_frame(frames[index])
        assert await bench.push() == OK
    await bench.write_frame(frames[2])
    await bench.write_at_commit(PUSH, 1, queue_ready=1)
    assert await bench.read(PUSH_STATUS) & 0xF == FULL
    assert await bench.level() == 1
    bench.check_head(frames[1], globals_, "head after a take that met a refused push")
    await bench.write_at_commit(PUSH, 1, queue_ready=1)
    assert await bench.read(PUSH_STATUS) & 0xF == OK
    assert await bench.level() == 1
    bench.check_head(frames[2], globals_, "pushed frame after a take in the same cycle")
    await bench.take()
    assert await bench.level() == 0

    dut._log.info("push in the cycle of a take from one entry into an empty queue")
    await bench.write_frame(frames[0])
    assert await bench.push() == OK
    await bench.write_frame(frames[1])
    assert await bench.push() == OK
    await bench.take()
    bench.check_head(frames[1], globals_, "head after one take")
    await bench.write_frame(frames[2])
    assert await bench.push() == OK
    bench.check_head(frames[1], globals_, "head unchanged by a push behind it")
    await bench.take()
    bench.check_head(frames[2], globals_, "third frame")
    await bench.take()
    assert await bench.level() == 0


@cocotb.test()
async def test_globals_copied_at_push(dut):
    """Global settings written while a frame is queued do not change the queued entry."""
    bench = await setup(dut)
    first = default_frame()
    first_globals = default_globals()
    await bench.write_frame(first, first_globals)
    assert await bench.push() == OK
    bench.check_head(first, first_globals, "queued frame")

    dut._log.info("rewriting every global setting and frame register while the frame is queued")
    second = default_frame()
    second.update(width=FRAME_W - 64, height=240, frame_id=0x4321, bank=0, cfa=3, stride=[2 * FRAME_W] * 5)
    second_globals = {"black": [1, 2, 3, 4], "sat_level": 0x800, "dark_level": 5, "sigma_k": 0x11}
    await bench.write_globals(second_globals)
    bench.check_head(first, first_globals, "queued frame after a global write")
    await bench.write_frame(second)
    bench.check_head(first, first_globals, "queued frame after frame register writes")
    assert await bench.push() == OK
    bench.check_head(first, first_globals, "head after the second push")
    await bench.take()
    bench.check_head(second, second_globals, "second frame with the new settings")
    await bench.take()


@cocotb.test()
async def test_curves(dut):
    """Every knot of both banks is written and read back, with clamping, and drives the curve outputs."""
    bench = await setup(dut, seed=3)
    rng = bench.rng
    expected = {}
    for bank in (0, 1):
        for curve in CURVES:
            name, offset, knots, mask, clamp = curve
            for knot in range(knots):
                value = rng.getrandbits(32)
                await bench.write(bank_addr(bank, offset + 4 * knot), value)
                expected[bank, name, knot] = store_value(curve, value)
    dut._log.info("wrote %d knots", len(expected))
    for (bank, name, knot), value in expected.items():
        offset = next(c[1] for c in CURVES if c[0] == name)
        got = await bench.read(bank_addr(bank, offset + 4 * knot))
        assert got == value, f"bank {bank} {name}[{knot}] reads {got:#x}, expected {value:#x}"

    for bank in (0, 1):
        dut.cfg_bank.value = bank
        await bench.cycles(1)
        outputs = {
            "weight": (val(dut.curve_weight), 9, 17), "ghost": (val(dut.curve_ghost), 12, 17),
            "tone": (val(dut.curve_tone), 12, 74), "sigma": (val(dut.curve_sigma), 12, 33),
            "inv_sigma": (val(dut.curve_inv_sigma), 16, 33), "motion": (val(dut.curve_motion), 7, 17),
        }
        for name, (word, width, knots) in outputs.items():
            for knot in range(knots):
                got = (word >> (width * knot)) & ((1 << width) - 1)
                if name == "sigma":
                    want = expected[bank, "sigma", knot] & 0xFFF
                elif name == "inv_sigma":
                    want = expected[bank, "sigma", knot] >> 16
                else:
                    want = expected[bank, name, knot]
                assert got == want, f"bank {bank} output {name}[{knot}] {got:#x}, expected {want:#x}"
        dut._log.info("bank %d drives its curves", bank)

    dut._log.info("checking the clamps")
    clamp_cases = [
        ("weight", 0, 0), ("weight", 255, 255), ("weight", 256, 256), ("weight", 257, 256),
        ("weight", 0x1FF, 256), ("weight", 0x200, 0), ("weight", 0xFFFFFF00, 256),
        ("motion", 63, 63), ("motion", 64, 64), ("motion", 65, 64), ("motion", 0x7F, 64), ("motion", 0x80, 0),
        ("ghost", 0xFFFFFFFF, 0xFFF), ("tone", 0x12345, 0x345), ("sigma", 0xABCD1234, 0xABCD0234),
    ]
    for name, value, want in clamp_cases:
        offset = next(c[1] for c in CURVES if c[0] == name)
        await bench.write(bank_addr(1, offset + 8), value)
        got = await bench.read(bank_addr(1, offset + 8))
        assert got == want, f"{name} write {value:#x} reads {got:#x}, expected {want:#x}"


@cocotb.test()
async def test_bank_guard(dut):
    """Curve writes into the running bank or a queued bank are refused, reads are always allowed."""
    bench = await setup(dut)
    tone0 = bank_addr(0, 0x100)
    tone1 = bank_addr(1, 0x100)
    await bench.write(tone0, 0x100)
    await bench.write(tone1, 0x101)

    async def expect(bank0_resp, bank1_resp, what):
        dut._log.info("%s", what)
        for bank, addr, resp in ((0, tone0, bank0_resp), (1, tone1, bank1_resp)):
            before = await bench.read(addr)
            value = before ^ 0x0F0
            await bench.write(addr, value, expect_resp=resp)
            after = await bench.read(addr)
            if resp == OKAY:
                assert after == value, f"{what}: free bank {bank} not written"
            else:
                assert after == before, f"{what}: refused write changed bank {bank}"

    await expect(OKAY, OKAY, "no frame: both banks free")

    dut.ctl_run_valid.value = 1
    dut.ctl_run_bank.value = 0
    await expect(SLVERR, OKAY, "running frame on bank 0")
    dut.ctl_run_bank.value = 1
    await expect(OKAY, SLVERR, "running frame on bank 1")
    dut.ctl_run_valid.value = 0

    frame = default_frame()
    frame["bank"] = 1
    await bench.write_frame(frame)
    assert await bench.push() == OK
    await expect(OKAY, SLVERR, "frame on bank 1 queued")
    frame["bank"] = 0
    await bench.write_frame(frame)
    assert await bench.push() == OK
    await expect(SLVERR, SLVERR, "frames on banks 1 and 0 queued")
    await bench.take()
    await expect(SLVERR, OKAY, "frame on bank 0 queued behind a taken one")

    dut._log.info("a write into the queued bank in the cycle in which the frame is taken")
    before = await bench.read(tone0)
    await bench.write_at_commit(tone0, 0xABC, expect_resp=SLVERR, queue_ready=1)
    dut.ctl_run_valid.value = 1
    dut.ctl_run_bank.value = 0
    assert await bench.read(tone0) == before
    assert await bench.level() == 0
    await expect(SLVERR, OKAY, "taken frame runs on bank 0")
    dut.ctl_run_valid.value = 0
    await expect(OKAY, OKAY, "frame completed")

    dut._log.info("curve reads in a bank in use")
    dut.ctl_run_valid.value = 1
    for bank in (0, 1):
        dut.ctl_run_bank.value = bank
        await bench.read(bank_addr(bank, 0x400))
    dut.ctl_run_valid.value = 0


@cocotb.test()
async def test_interrupts(dut):
    """Each interrupt source, write-1-to-clear, a set that meets a clear, and the irq level."""
    bench = await setup(dut)
    sources = [
        (INT_FRAME_DONE, {"ctl_done": 1}),
        (INT_FRAME_ERROR, {"ctl_error": 1}),
        (INT_ABORT_DONE, {"ctl_abort_done": 1}),
    ]
    for bit, signals in sources:
        await bench.pulse(**signals)
        assert await bench.read(INT_STATUS) == bit
        assert val(dut.irq) == 0, "irq with INT_ENABLE clear"
        await bench.write(INT_ENABLE, bit)
        assert val(dut.irq) == 1
        await bench.write(INT_ENABLE, 0xF ^ bit)
        assert val(dut.irq) == 0
        await bench.write(INT_ENABLE, 0xF)
        await bench.write(INT_STATUS, 0xF ^ bit)
        assert await bench.read(INT_STATUS) == bit, "W1C cleared a bit written with 0"
        await bench.write(INT_STATUS, bit)
        assert await bench.read(INT_STATUS) == 0
        assert val(dut.irq) == 0
        await bench.write(INT_ENABLE, 0)

    dut._log.info("push refused sets its bit")
    await bench.write(PUSH, 1)
    assert await bench.read(INT_STATUS) == INT_PUSH_REFUSED
    await bench.write(INT_STATUS, INT_PUSH_REFUSED)

    dut._log.info("a set in the cycle of its clear wins")
    for bit, signals in sources:
        await bench.pulse(**signals)
        await bench.write_at_commit(INT_STATUS, 0xF, **signals)
        assert await bench.read(INT_STATUS) == bit, f"bit {bit:#x} lost to a clear in its set cycle"
        await bench.write(INT_STATUS, 0xF)
        assert await bench.read(INT_STATUS) == 0

    dut._log.info("all sources together")
    await bench.write(INT_ENABLE, 0xF)
    await bench.pulse(ctl_done=1, ctl_error=1, ctl_abort_done=1)
    await bench.write(PUSH, 1)
    assert await bench.read(INT_STATUS) == 0xF
    await bench.write(INT_STATUS, 0x5)
    assert await bench.read(INT_STATUS) == 0xA
    assert val(dut.irq) == 1
    await bench.write(INT_ENABLE, 0x5)
    assert val(dut.irq) == 0


@cocotb.test()
async def test_abort_done_empties_queue(dut):
    """ABORT_DONE from frame control empties the queue."""
    bench = await setup(dut)
    frame = default_frame()
    await bench.write_frame(frame, default_globals())
    for _ in range(2):
        assert await bench.push() == OK
    assert await bench.level() == 2
    await bench.pulse(ctl_abort_done=1)
    assert await bench.level() == 0
    assert val(dut.queue_valid) == 0
    assert await bench.read(INT_STATUS) == INT_ABORT_DONE
    await bench.write(bank_addr(frame["bank"], 0x000), 7)
    assert await bench.push() == OK
    assert await bench.level() == 1


@cocotb.test()
async def test_ctrl_and_status(dut):
    """ENABLE level, ABORT and RESUME pulses, STATUS, ERR_STATUS, DONE_STATUS and the counters."""
    bench = await setup(dut)
    pulses = {"ctl_abort": [], "ctl_resume": []}
    cycle = [0]

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle[0] += 1
            for name in pulses:
                if val(getattr(dut, name)):
                    pulses[name].append(cycle[0])

    cocotb.start_soon(watch())
    await bench.write(CTRL, CTRL_ENABLE)
    assert val(dut.ctl_enable) == 1 and await bench.read(CTRL) == 1
    await bench.write(CTRL, CTRL_ENABLE | CTRL_ABORT)
    await bench.cycles(2)
    assert len(pulses["ctl_abort"]) == 1 and not pulses["ctl_resume"], f"abort pulses {pulses}"
    assert val(dut.ctl_enable) == 1 and await bench.read(CTRL) == 1, "ABORT reads back or clears ENABLE"
    await bench.write(CTRL, CTRL_RESUME)
    await bench.cycles(2)
    assert len(pulses["ctl_resume"]) == 1, f"resume pulses {pulses}"
    assert val(dut.ctl_enable) == 0 and await bench.read(CTRL) == 0
    await bench.write(CTRL, CTRL_ABORT | CTRL_RESUME)
    await bench.cycles(2)
    assert len(pulses["ctl_abort"]) == 2 and len(pulses["ctl_resume"]) == 1, "abort did not win over resume"

    dut._log.info("STATUS follows frame control and the queue")
    for busy, halted, aborting in ((1, 0, 0), (0, 1, 0), (0, 0, 1), (1, 1, 1)):
        dut.ctl_busy.value = busy
        dut.ctl_halted.value = halted
        dut.ctl_aborting.value = aborting
        assert await bench.read(STATUS) == busy | (halted << 1) | (aborting << 2)
    dut.ctl_busy.value = 0
    dut.ctl_halted.value = 0
    dut.ctl_aborting.value = 0
    await bench.write_frame(default_frame())
    await bench.push()
    assert await bench.read(STATUS) == 1 << 4

    dut._log.info("ERR_STATUS captures each failed frame")
    await bench.pulse(ctl_error=1, ctl_error_stream=3, ctl_error_resp=2, ctl_error_id=0xBEEF)
    assert await bench.read(ERR_STATUS) == 3 | (2 << 4) | (1 << 8) | (0xBEEF << 16)
    await bench.pulse(ctl_error=1, ctl_error_stream=5, ctl_error_resp=3, ctl_error_id=0x0102)
    assert await bench.read(ERR_STATUS) == 5 | (3 << 4) | (1 << 8) | (0x0102 << 16)
    dut.ctl_error_stream.value = 1
    dut.ctl_error_id.value = 0x9999
    await bench.cycles(2)
    assert await bench.read(ERR_STATUS) == 5 | (3 << 4) | (1 << 8) | (0x0102 << 16), "ERR_STATUS moved"

    dut._log.info("DONE_STATUS counts completed frames")
    for count in range(1, 4):
        await bench.pulse(ctl_done=1, ctl_done_id=0x40 + count)
        assert await bench.read(DONE_STATUS) == (0x40 + count) | (count << 16)

    dut._log.info("performance counters are live")
    dut.ctl_perf_cycles.value = 0x12345678
    dut.ctl_perf_wait_stream.value = (0x44 << 96) | (0x33 << 64) | (0x22 << 32) | 0x11
    dut.ctl_perf_wait_out.value = 0xFFFFFFFF
    assert await bench.read(PERF_CYCLES) == 0x12345678
    for stream, addr in enumerate(PERF_WAIT):
        assert await bench.read(addr) == 0x11 * (stream + 1)
    assert await bench.read(PERF_WAIT_OUT) == 0xFFFFFFFF


class Model:
    """Register, queue and curve state of the host port, from the specification."""

    def __init__(self):
        self.regs = {addr: reset for addr, (reset, _) in RW_REGS.items()}
        self.queue = []
        self.int_status = 0
        self.push_status = 0
        self.err_status = 0
        self.done_status = 0
        self.curves = {}
        self.run_valid = 0
        self.run_bank = 0

    def frame(self):
        regs = self.regs
        mode = regs[FRAME_MODE]
        return {
            "width": regs[FRAME_WIDTH], "height": regs[FRAME_HEIGHT], "cfa": mode & 3,
            "exposures": (mode >> 4) & 7, "ref_enable": (mode >> 8) & 1, "bank": (mode >> 12) & 1,
            "frame_id": regs[FRAME_ID], "base": [regs[a] for a in BASE], "stride": [regs[a] for a in STRIDE],
            "stats_base": regs[STATS_BASE], "ratio": [regs[E1_RATIO], regs[E2_RATIO]],
        }

    def globals(self):
        regs = self.regs
        return {"black": [regs[a] for a in BLACK], "sat_level": regs[SAT_LEVEL],
                "dark_level": regs[DARK_LEVEL], "sigma_k": regs[SIGMA_K]}

    def write(self, addr, value):
        """Apply a register write and return the expected response."""
        if addr in RW_REGS:
            self.regs[addr] = value & RW_REGS[addr][1]
            if addr == INT_STATUS:
                self.int_status &= ~value
            return OKAY
        if addr == INT_STATUS:
            self.int_status &= ~value & 0xF
            return OKAY
        if addr == PUSH:
            if value & 1:
                self.push()
            return OKAY
        if addr in RO_REGS:
            return OKAY
        return self.curve_write(addr, value)

    def push(self):
        frame = self.frame()
        reason = push_reason(frame, len(self.queue))
        self.push_status = reason | (frame["frame_id"] << 16)
        if reason == OK:
            frame["exposures"] &= 3
            self.queue.append((frame, self.globals()))
        else:
            self.int_status |= INT_PUSH_REFUSED

    def curve(self, addr):
        bank = (addr >> 12) - 1
        if bank not in (0, 1):
            return None
        offset = addr & 0xFFF
        for curve in CURVES:
            if curve[1] <= offset < curve[1] + 4 * curve[2]:
                return bank, curve
        return None

    def bank_busy(self, bank):
        return (self.run_valid and self.run_bank == bank) or any(f["bank"] == bank for f, _ in self.queue)

    def curve_write(self, addr, value):
        found = self.curve(addr)
        if found is None:
            return SLVERR
        bank, curve = found
        if self.bank_busy(bank):
            return SLVERR
        self.curves[addr] = store_value(curve, value)
        return OKAY

    def read(self, addr, live):
        """Expected (response, data) of a read, or data None where the value is undefined."""
        if addr in RW_REGS:
            return OKAY, self.regs[addr]
        fixed = {
            ID: ID_VALUE, CONFIG: RO_REGS[CONFIG], INT_STATUS: self.int_status, PUSH: 0,
            PUSH_STATUS: self.push_status, ERR_STATUS: self.err_status, DONE_STATUS: self.done_status,
            STATUS: live["status"] | (len(self.queue) << 4), PERF_CYCLES: live["cycles"],
            PERF_WAIT_OUT: live["out"], **{a: live["wait"][i] for i, a in enumerate(PERF_WAIT)},
        }
        if addr in fixed:
            return OKAY, fixed[addr]
        if self.curve(addr) is None:
            return SLVERR, 0
        return OKAY, self.curves.get(addr)


def random_frame(rng):
    """A frame that passes the checks, or fails one of them."""
    width = rng.randrange(8, MAX_WIDTH // 2 + 1) * 2
    frame = default_frame()
    frame.update(width=width, height=rng.randrange(4, 2049) * 2, cfa=rng.randrange(4),
                 exposures=rng.randrange(1, 4), ref_enable=rng.randrange(2), bank=rng.randrange(2),
                 frame_id=rng.getrandbits(16), stats_base=rng.getrandbits(23) << 9,
                 ratio=[rng.randrange(0x100, 0x10000), rng.randrange(0x100, 0x10000)])
    frame["base"] = [rng.getrandbits(28) << 4 for _ in range(5)]
    frame["stride"] = [(2 * width + 16 * rng.randrange(0, 64)) & ~15 for _ in range(5)]
    frame["stride"] = [s if s >= 2 * width else s + 16 for s in frame["stride"]]
    fault = rng.randrange(10)
    if fault == 0:
        frame["width"] ^= rng.choice([1, 0x1000, 0x800])
    elif fault == 1:
        frame["height"] = rng.choice([frame["height"] + 1, 6, 0, 4098, 0x1FFE])
    elif fault == 2:
        frame["exposures"] = rng.choice([0, 4, 5, 6, 7])
    elif fault == 3:
        frame["ratio"][rng.randrange(2)] = rng.randrange(0, 0x100)
    elif fault == 4:
        stream = rng.randrange(5)
        field = rng.choice(["base", "stride"])
        frame[field][stream] |= rng.choice([1, 2, 4, 8])
    elif fault == 5:
        frame["stats_base"] |= 16 << rng.randrange(5)
    elif fault == 6:
        frame["stride"][rng.randrange(5)] = rng.randrange(0, 2 * width, 16)
    return frame


@cocotb.test()
async def test_random_traffic(dut):
    """Random register, push, take, curve and frame control traffic with back-pressure, against the model."""
    seed = int(os.environ.get("HDR_HOST_SEED", "7"))
    operations = int(os.environ.get("HDR_HOST_OPERATIONS", "1500"))
    bench = await setup(dut, seed)
    rng = bench.rng
    model = Model()

    def pauses(chance):
        while True:
            yield int(rng.random() < chance)

    bench.axil.write_if.aw_channel.set_pause_generator(pauses(0.3))
    bench.axil.write_if.w_channel.set_pause_generator(pauses(0.3))
    bench.axil.write_if.b_channel.set_pause_generator(pauses(0.3))
    bench.axil.read_if.ar_channel.set_pause_generator(pauses(0.3))
    bench.axil.read_if.r_channel.set_pause_generator(pauses(0.3))

    live = {"status": 0, "cycles": rng.getrandbits(32), "out": rng.getrandbits(32),
            "wait": [rng.getrandbits(32) for _ in range(4)]}
    dut.ctl_perf_cycles.value = live["cycles"]
    dut.ctl_perf_wait_out.value = live["out"]
    dut.ctl_perf_wait_stream.value = sum(w << (32 * i) for i, w in enumerate(live["wait"]))

    curve_addrs = [bank_addr(b, c[1] + 4 * k) for b in (0, 1) for c in CURVES for k in range(c[2])]
    read_addrs = list(RW_REGS) + list(RO_REGS)
    counts = {}

    async def write(addr, value):
        expected = model.write(addr, value)
        await bench.write(addr, value, expect_resp=expected)

    async def read(addr):
        resp, data = model.read(addr, live)
        got = await bench.read(addr, expect_resp=resp)
        if data is not None:
            assert got == data, f"read {addr:#06x}: {got:#x}, expected {data:#x}"

    for step in range(operations):
        op = rng.choices(["write", "read", "frame", "push", "take", "event", "run", "curve_write",
                          "curve_read", "unmapped", "both"],
                         weights=[10, 12, 4, 8, 6, 5, 3, 12, 8, 2, 6])[0]
        counts[op] = counts.get(op, 0) + 1
        if step % 250 == 0:
            dut._log.info("step %d, queue level %d, %s", step, len(model.queue), counts)
        if op == "write":
            addr = rng.choice(list(RW_REGS) + [INT_STATUS, PUSH_STATUS, STATUS])
            value = rng.getrandbits(32)
            if addr == CTRL:
                value &= ~(CTRL_ABORT | CTRL_RESUME)
            await write(addr, value)
        elif op == "read":
            await read(rng.choice(read_addrs))
        elif op == "frame":
            frame = random_frame(rng)
            for addr, value in [(FRAME_WIDTH, frame["width"]), (FRAME_HEIGHT, frame["height"]),
                                (FRAME_MODE, mode_word(frame)), (FRAME_ID, frame["frame_id"]),
                                (STATS_BASE, frame["stats_base"]), (E1_RATIO, frame["ratio"][0]),
                                (E2_RATIO, frame["ratio"][1])] + \
                    [(BASE[s], frame["base"][s]) for s in range(5)] + \
                    [(STRIDE[s], frame["stride"][s]) for s in range(5)]:
                await write(addr, value)
        elif op == "push":
            await write(PUSH, 1)
            await read(PUSH_STATUS)
        elif op == "take":
            await FallingEdge(dut.clk)
            assert val(dut.queue_valid) == int(bool(model.queue))
            if model.queue:
                frame, globals_ = model.queue.pop(0)
                bench.check_head(frame, globals_, f"step {step}")
                await bench.take()
        elif op == "event":
            kind = rng.choice(["done", "error", "abort_done"])
            if kind == "done":
                frame_id = rng.getrandbits(16)
                await bench.pulse(ctl_done=1, ctl_done_id=frame_id)
                count = ((model.done_status >> 16) + 1) & 0xFFFF
                model.done_status = frame_id | (count << 16)
                model.int_status |= INT_FRAME_DONE
            elif kind == "error":
                stream, resp, frame_id = rng.randrange(6), rng.choice([2, 3]), rng.getrandbits(16)
                await bench.pulse(ctl_error=1, ctl_error_stream=stream, ctl_error_resp=resp,
                                  ctl_error_id=frame_id)
                model.err_status = stream | (resp << 4) | (1 << 8) | (frame_id << 16)
                model.int_status |= INT_FRAME_ERROR
            else:
                await bench.pulse(ctl_abort_done=1)
                model.queue = []
                model.int_status |= INT_ABORT_DONE
        elif op == "run":
            model.run_valid = rng.randrange(2)
            model.run_bank = rng.randrange(2)
            live["status"] = rng.randrange(8)
            dut.ctl_run_valid.value = model.run_valid
            dut.ctl_run_bank.value = model.run_bank
            dut.ctl_busy.value = live["status"] & 1
            dut.ctl_halted.value = (live["status"] >> 1) & 1
            dut.ctl_aborting.value = (live["status"] >> 2) & 1
        elif op == "curve_write":
            await write(rng.choice(curve_addrs), rng.getrandbits(32))
        elif op == "curve_read":
            # Unwritten knots are undefined and read as unknown bits in simulation
            if model.curves:
                await read(rng.choice(list(model.curves)))
        elif op == "unmapped":
            addr = rng.choice(UNMAPPED + [bank_addr(rng.randrange(2), o) for o in UNLISTED_CURVE])
            await write(addr, rng.getrandbits(32))
            await read(addr)
        else:
            # A write and a read at once, on different registers
            write_addr = rng.choice(list(RW_REGS) + curve_addrs)
            if write_addr == CTRL:
                continue
            read_addr = rng.choice([a for a in read_addrs + list(model.curves) if a != write_addr])
            value = rng.getrandbits(32)
            write_task = cocotb.start_soon(write(write_addr, value))
            await read(read_addr)
            await write_task

        assert val(dut.irq) == int(bool(model.int_status & model.regs[INT_ENABLE])), f"irq at step {step}"

    dut._log.info("finished %d operations: %s", operations, counts)
    for addr in read_addrs:
        await read(addr)
