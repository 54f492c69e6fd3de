# HDR block top-level testbench

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiLiteBus
from sqbtb.dram import Dram, random_pauses
from sqbtb.env import CONTROL_OUTPUTS, known
from sqbtb.host import AxilPort

from hdrmodel import bank_words

from . import regs
from .regs import REGISTERS, Interrupt, bank_base, make_value, unpack

CLOCK_NS = 2.222
QUIET_IN_RESET = ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                  "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid")


class FrameError(AssertionError):
    pass


class HdrBench(AxilPort):
    def __init__(self, dut, read_latency=120, r_stall=0.3, b_stall=0.3, request_stall=0.2, seed=1):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.cycle = 0
        self.seed = seed
        self.watchdog_task = None
        self.read_starts = []
        self.read_lasts = 0
        self.write_responses = []
        self.write_beats = 0

        # Idle inputs and clock
        for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_bready", "s_axil_arvalid", "s_axil_rready",
                     "m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_arready", "m_axi_rvalid"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(self._count())
        for name in ("cocotb.sqb_hdr_top.s_axil", "cocotb.sqb_hdr_top.m_axi"):
            logging.getLogger(name).setLevel(logging.WARNING)

        # Memory and register port share rst_n with the block
        self.dram = Dram(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, read_latency=read_latency,
                         r_stall=r_stall, b_stall=b_stall, seed=seed)
        self.set_request_stalls(request_stall)
        AxilPort.__init__(self, AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n)
        cocotb.start_soon(self._monitor())

    def set_request_stalls(self, probability):
        rng = random.Random(self.seed * 7919 + 1)
        channels = (self.dram.write_if.aw_channel, self.dram.write_if.w_channel, self.dram.read_if.ar_channel)
        for channel in channels:
            if probability > 0:
                channel.set_pause_generator(random_pauses(rng, probability))
            else:
                channel.clear_pause_generator()

    async def _count(self):
        clock_edge = RisingEdge(self.dut.clk)
        while True:
            await clock_edge
            self.cycle += 1

    async def _monitor(self):
        """Cycle of each read request's first valid and of each write response"""
        dut = self.dut
        clock_edge = RisingEdge(dut.clk)
        waiting = False
        while True:
            await clock_edge
            if str(dut.rst_n.value) != "1":
                waiting = False
                continue
            if str(dut.m_axi_arvalid.value) == "1":
                if not waiting:
                    self.read_starts.append(self.cycle)
                waiting = str(dut.m_axi_arready.value) != "1"
            if str(dut.m_axi_bvalid.value) == "1" and str(dut.m_axi_bready.value) == "1":
                self.write_responses.append(self.cycle)
            if str(dut.m_axi_rvalid.value) == "1" and str(dut.m_axi_rready.value) == "1":
                self.read_lasts += str(dut.m_axi_rlast.value) == "1"
            if str(dut.m_axi_wvalid.value) == "1" and str(dut.m_axi_wready.value) == "1":
                self.write_beats += 1

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    # Reset

    async def reset(self, cycles=8, check=True):
        """Reset the block, the memory and the register master together"""
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if check and self.cycle > 2:
                busy = [name for name in QUIET_IN_RESET if str(getattr(self.dut, name).value) != "0"]
                assert not busy, f"in reset these are not low: {busy}"
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        if check:
            await ReadOnly()
            unknown = [name for name in CONTROL_OUTPUTS if not known(getattr(self.dut, name))]
            assert not unknown, f"control outputs unknown after reset: {unknown}"
            self.log.info("every control output is known after reset")
            await RisingEdge(self.dut.clk)

    async def wait_mid_burst(self, reads=4, timeout=100_000):
        """Wait for a cycle inside a write burst with at least reads read bursts outstanding"""
        dut = self.dut
        for _ in range(timeout):
            await RisingEdge(dut.clk)
            await ReadOnly()
            outstanding = len(self.dram.reads) - self.read_lasts
            inside = (str(dut.m_axi_wvalid.value) == "1" and str(dut.m_axi_wready.value) == "1"
                      and str(dut.m_axi_wlast.value) == "0")
            if inside and outstanding >= reads:
                return outstanding
        raise AssertionError(f"no write beat with {reads} reads outstanding in {timeout} cycles")

    async def reset_with_access(self, cycles=8):
        """Reset in mid-traffic, then read ID from the first cycle after the release"""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            busy = [name for name in QUIET_IN_RESET if str(getattr(dut, name).value) != "0"]
            assert not busy, f"in reset these are not low: {busy}"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        released = self.cycle
        read = cocotb.start_soon(self.read_raw(REGISTERS["ID"]))
        first = None
        while first is None:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if str(dut.s_axil_arvalid.value) == "1":
                first = self.cycle - released
        value, resp = await read
        self.dram.reads.clear()
        self.dram.writes.clear()
        self.read_lasts = 0
        self.read_starts.clear()
        self.write_responses.clear()
        return value, resp, first

    # Watchdog

    def watchdog(self, cycles):
        if self.watchdog_task is not None:
            self.watchdog_task.cancel()
        self.watchdog_task = cocotb.start_soon(self._watch(cycles))

    async def _watch(self, cycles):
        await ClockCycles(self.dut.clk, cycles)
        reads = [(hex(b.address), b.beats, b.cycle) for b in self.dram.reads[-4:]]
        writes = [(hex(b.address), b.beats, b.cycle) for b in self.dram.writes[-4:]]
        self.log.error("watchdog: %d reads, last %s", len(self.dram.reads), reads)
        self.log.error("watchdog: %d writes, last %s", len(self.dram.writes), writes)
        raise AssertionError(f"watchdog expired after {cycles} cycles")

    # Register access

    async def read(self, name):
        return await self.read_addr(REGISTERS[name])

    async def write(self, name, value):
        await self.write_addr(REGISTERS[name], value)

    async def fields(self, register):
        return unpack(register, await self.read(register))

    # Setup

    async def start(self, interrupts=0xF, watchdog=None):
        if watchdog is not None:
            self.watchdog(watchdog)
        await self.reset()
        identity = await self.read("ID")
        assert identity == regs.ID_VALUE, f"ID reads 0x{identity:08x}"
        await self.write("INT_ENABLE", interrupts)
        await self.write("CTRL", make_value("CTRL", ENABLE=1))

    async def program_globals(self, globals_):
        for name, level in zip(("BLACK_R", "BLACK_GR", "BLACK_GB", "BLACK_B"), globals_.black):
            await self.write(name, level)
        await self.write("SAT_LEVEL", globals_.sat_level)
        await self.write("DARK_LEVEL", globals_.dark_level)
        await self.write("SIGMA_K", globals_.sigma_k)

    async def program_curves(self, bank, curves):
        for offset, word in bank_words(curves).items():
            await self.write_addr(bank_base(bank) + offset, word)
        self.log.info("curves written to bank %d", bank)

    async def push(self, job):
        """Write a frame's registers and push it; returns the refusal reason, 0 if accepted"""
        frame, place = job.frame, job.place
        mode = make_value("FRAME_MODE", CFA=frame.cfa, EXPOSURES=frame.exposures, REF_ENABLE=int(frame.ref_enable),
                          BANK=frame.bank)
        settings = {"FRAME_WIDTH": frame.width, "FRAME_HEIGHT": frame.height, "FRAME_MODE": mode,
                    "FRAME_ID": frame.frame_id, "E1_RATIO": frame.e1_ratio, "E2_RATIO": frame.e2_ratio,
                    "STATS_BASE": place.stats}
        for stream, (base, stride) in place.streams.items():
            settings[f"{stream}_BASE"] = base
            settings[f"{stream}_STRIDE"] = stride
        for name, value in settings.items():
            await self.write(name, value)
        await self.write("PUSH", 1)
        status = await self.fields("PUSH_STATUS")
        if status["FRAME_ID"] != frame.frame_id & 0xFFFF:
            raise AssertionError(f"PUSH_STATUS names frame {status['FRAME_ID']}, pushed {frame.frame_id}")
        self.log.info("pushed frame %d (%dx%d, %d exposures, cfa %d, ref %d): reason %d", frame.frame_id,
                      frame.width, frame.height, frame.exposures, frame.cfa, int(frame.ref_enable), status["REASON"])
        return status["REASON"]

    async def wait_frames(self, count, timeout=400_000):
        """Wait for DONE_STATUS.COUNT to reach count, clearing interrupts on the way"""
        start = self.cycle
        while True:
            done = await self.fields("DONE_STATUS")
            if done["COUNT"] >= count:
                return done
            if str(self.dut.irq.value) != "1":
                await First(RisingEdge(self.dut.irq), ClockCycles(self.dut.clk, 512))
            pending = await self.read("INT_STATUS")
            if pending:
                await self.write("INT_STATUS", pending)
            if pending & Interrupt.FRAME_ERROR:
                error = await self.fields("ERR_STATUS")
                raise FrameError(f"frame error: {error}")
            if self.cycle - start > timeout:
                raise AssertionError(f"{done['COUNT']} of {count} frames done after {timeout} cycles")
