# Top-level testbench

import logging
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiLiteBus

from . import regs
from .dram import Dram
from .host import Registers
from .ring import EventQueue, JobRing

CLOCK_NS = 2.222

# Outputs that must be known once reset has ended
CONTROL_OUTPUTS = (
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready", "irq",
)

# Memory map used by most tests
JOB_BASE = 0x0001_0000
EVQ_BASE = 0x0002_0000
CAND_BASE = 0x0003_0000
WT_BASE = 0x0100_0000
FRAME_BASE = 0x0200_0000


class WatchdogExpired(AssertionError):
    pass


def known(signal):
    return all(c in "01" for c in str(signal.value))


class Testbench:
    def __init__(self, dut, read_latency=120, r_stall=0.3, b_stall=0.3, seed=1, axil=True):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.cycle = 0
        self.seed = seed
        self.watchdog_task = None
        for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_bready", "s_axil_arvalid",
                     "s_axil_rready", "m_axi_awready", "m_axi_wready", "m_axi_bvalid",
                     "m_axi_arready", "m_axi_rvalid"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(self._count())
        for name in ("cocotb.sqb_top.s_axil", "cocotb.sqb_top.m_axi"):
            logging.getLogger(name).setLevel(logging.WARNING)
        self.dram = Dram(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                         read_latency=read_latency, r_stall=r_stall, b_stall=b_stall, seed=seed)
        self.regs = Registers(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n) if axil else None
        self.jobs = JobRing(self, JOB_BASE, 16)
        self.events = EventQueue(self, EVQ_BASE, 64)

    async def _count(self):
        clock_edge = RisingEdge(self.dut.clk)
        while True:
            await clock_edge
            self.cycle += 1

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    # Reset

    async def reset(self, cycles=8, check=True):
        """Hold rst_n low, check that no port moves, release it and check the control outputs."""
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if check and self.cycle > 2:
                self.check_quiet_in_reset()
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        if check:
            await ReadOnly()
            self.check_known()
            await RisingEdge(self.dut.clk)

    def check_quiet_in_reset(self):
        dut = self.dut
        busy = [name for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready",
                                  "s_axil_bvalid", "s_axil_rvalid", "m_axi_awvalid",
                                  "m_axi_wvalid", "m_axi_arvalid", "irq")
                if str(getattr(dut, name).value) != "0"]
        assert not busy, f"in reset these are not low: {busy}"

    def check_known(self):
        unknown = [name for name in CONTROL_OUTPUTS if not known(getattr(self.dut, name))]
        assert not unknown, f"control outputs unknown after reset: {unknown}"
        self.log.info("every control output is known after reset")

    # Watchdog

    def watchdog(self, cycles):
        """Fail the test if it runs for more than cycles clock cycles from now."""
        if self.watchdog_task is not None:
            self.watchdog_task.cancel()
        self.watchdog_task = cocotb.start_soon(self._watch(cycles))

    async def _watch(self, cycles):
        await ClockCycles(self.dut.clk, cycles)
        reads = self.dram.reads[-4:]
        writes = self.dram.writes[-4:]
        self.log.error("watchdog: %d reads, last %s", len(self.dram.reads),
                       [(hex(b.address), b.beats, b.cycle) for b in reads])
        self.log.error("watchdog: %d writes, last %s", len(self.dram.writes),
                       [(hex(b.address), b.beats, b.cycle) for b in writes])
        raise WatchdogExpired(f"watchdog expired after {cycles} cycles")

    # Bring-up

    async def start(self, job_ring=16, event_queue=64, enable=True, frame_thresh=1, timeout=0,
                    retry=64, wt_base=WT_BASE, cand_thresh=0, watchdog=None):
        """Reset the block and program the ring, queue and bases as firmware would."""
        if watchdog is not None:
            self.watchdog(watchdog)
        await self.reset()
        self.jobs.size = job_ring
        self.events.size = event_queue
        await self.configure(frame_thresh, timeout, retry, wt_base, cand_thresh)
        if enable:
            await self.regs.control(enable=1)

    async def configure(self, frame_thresh=1, timeout=0, retry=64, wt_base=WT_BASE, cand_thresh=0):
        await self.jobs.setup()
        await self.events.setup()
        await self.regs.write("FRAME_THRESH", frame_thresh)
        await self.regs.write("COAL_TIMEOUT", timeout)
        await self.regs.write("RETRY", retry)
        await self.regs.write("WT_BASE", wt_base)
        await self.regs.write("CAND_THRESH", cand_thresh & 0xFFFFFFFF)
        await self.regs.write("INT_ENABLE", 0xF)

    async def build(self):
        value = await self.regs.read("BUILD")
        return {name: regs.get_field("BUILD", name, value) for name in regs.FIELDS["BUILD"]}

    async def wait_idle(self, timeout=100000):
        waited = 0
        while (await self.regs.status())["BUSY"]:
            await self.cycles(32)
            waited += 32
            assert waited < timeout, "block still busy"

    def check_axi(self):
        assert not self.dram.violations, f"AXI violations: {self.dram.violations[:4]}"


def env_flag(name, default="0"):
    return os.environ.get(name, default) not in ("", "0")


async def wait_read_error_beat(dut, limit=1_000_000):
    """Wait for a read beat with an error response to be accepted by the block."""
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if (str(dut.m_axi_rvalid.value) == "1" and str(dut.m_axi_rready.value) == "1"
                and int(dut.m_axi_rresp.value) != 0):
            return
    raise AssertionError("no error beat was accepted")
