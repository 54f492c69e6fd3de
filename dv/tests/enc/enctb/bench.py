# Encoder block top-level testbench

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiLiteBus
from sqbtb.dram import Dram, random_pauses
from sqbtb.env import CONTROL_OUTPUTS, known
from sqbtb.host import AxilPort

from .regs import H, REGISTERS, error_fields, status_fields

CLOCK_NS = 2.222
QUIET_IN_RESET = ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                  "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready", "m_axi_rready")
# Request and response fields that must be known while their valid is asserted
QUALIFIED_OUTPUTS = {
    "m_axi_awvalid": ("m_axi_awid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize", "m_axi_awburst", "m_axi_awlock",
                      "m_axi_awcache", "m_axi_awprot"),
    "m_axi_wvalid": ("m_axi_wstrb", "m_axi_wlast"),
    "m_axi_arvalid": ("m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize", "m_axi_arburst", "m_axi_arlock",
                      "m_axi_arcache", "m_axi_arprot"),
    "s_axil_bvalid": ("s_axil_bresp",),
    "s_axil_rvalid": ("s_axil_rresp",),
}
IDLE_INPUTS = ("s_axil_awvalid", "s_axil_wvalid", "s_axil_bready", "s_axil_arvalid", "s_axil_rready",
               "m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_arready", "m_axi_rvalid")


class FrameError(AssertionError):
    pass


def high(signal):
    return str(signal.value) == "1"


class EncBench(AxilPort):
    def __init__(self, dut, read_latency=120, r_stall=0.3, b_stall=0.3, request_stall=0.2, seed=1,
                 watch_controls=False):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.cycle = 0
        self.seed = seed
        self.watchdog_task = None
        self.hold_aw = False
        self.done_base = 0
        self.clear_trace()

        # Idle inputs and clock
        for name in IDLE_INPUTS:
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        for name in ("cocotb.sqb_enc_top.s_axil", "cocotb.sqb_enc_top.m_axi"):
            logging.getLogger(name).setLevel(logging.WARNING)

        # Memory and register master share rst_n with the block
        self.dram = Dram(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, read_latency=read_latency,
                         r_stall=r_stall, b_stall=b_stall, seed=seed)
        self.set_request_stalls(request_stall)
        AxilPort.__init__(self, AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n)
        cocotb.start_soon(self._monitor())
        if watch_controls:
            cocotb.start_soon(self._watch_controls())

    def clear_trace(self):
        self.ar_starts = []
        self.ar_requests = []
        self.r_lasts = 0
        self.b_cycles = []
        self.b_errors = []
        self.aw_requests = 0
        self._ar_waiting = False

    def set_request_stalls(self, probability):
        rng = random.Random(self.seed * 7919 + 1)
        self.request_stall = probability
        for channel in (self.dram.write_if.w_channel, self.dram.read_if.ar_channel):
            if probability > 0:
                channel.set_pause_generator(random_pauses(rng, probability))
            else:
                channel.clear_pause_generator()
        self.dram.write_if.aw_channel.set_pause_generator(self._aw_pauses(random.Random(self.seed * 104729)))

    def _aw_pauses(self, rng):
        while True:
            yield self.hold_aw or (self.request_stall > 0 and rng.random() < self.request_stall)

    async def _monitor(self):
        """Cycles of read requests, read completions and write responses"""
        dut = self.dut
        clock_edge = RisingEdge(dut.clk)
        while True:
            await clock_edge
            self.cycle += 1
            if not high(dut.rst_n):
                self._ar_waiting = False
                continue
            if high(dut.m_axi_arvalid):
                if not self._ar_waiting:
                    self.ar_starts.append((self.cycle, int(dut.m_axi_araddr.value)))
                accepted = high(dut.m_axi_arready)
                if accepted:
                    self.ar_requests.append((self.cycle, int(dut.m_axi_araddr.value), int(dut.m_axi_arlen.value) + 1))
                self._ar_waiting = not accepted
            if high(dut.m_axi_rvalid) and high(dut.m_axi_rready) and high(dut.m_axi_rlast):
                self.r_lasts += 1
            if high(dut.m_axi_awvalid) and high(dut.m_axi_awready):
                self.aw_requests += 1
            if high(dut.m_axi_bvalid) and high(dut.m_axi_bready):
                self.b_cycles.append(self.cycle)
                if int(dut.m_axi_bresp.value):
                    self.b_errors.append(self.cycle)

    async def _watch_controls(self):
        """Fail on the first cycle out of reset with an unknown control output"""
        dut = self.dut
        clock_edge = RisingEdge(dut.clk)
        handshakes = [(name, getattr(dut, name)) for name in CONTROL_OUTPUTS]
        qualified = [(getattr(dut, valid), [(name, getattr(dut, name)) for name in fields])
                     for valid, fields in QUALIFIED_OUTPUTS.items()]
        self.log.info("watching %d control outputs and %d request fields for x after reset", len(handshakes),
                      sum(len(fields) for _, fields in qualified))
        checked = 0
        while True:
            await clock_edge
            if not high(dut.rst_n):
                continue
            unknown = [name for name, signal in handshakes if not known(signal)]
            for valid, fields in qualified:
                if high(valid):
                    unknown += [name for name, signal in fields if not known(signal)]
            assert not unknown, f"cycle {self.cycle}: unknown out of reset: {unknown}"
            checked += 1
            if checked % 20_000 == 0:
                self.log.info("control outputs known on %d cycles out of reset", checked)

    def reads_outstanding(self):
        return len(self.ar_requests) - self.r_lasts

    def writes_outstanding(self):
        return self.aw_requests - len(self.b_cycles)

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    # Reset

    def check_quiet(self):
        busy = [name for name in QUIET_IN_RESET if str(getattr(self.dut, name).value) != "0"]
        assert not busy, f"in reset these are not low: {busy}"

    async def reset(self, cycles=8, check=True):
        """Reset the block, the memory and the register master together"""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if check and self.cycle > 2:
                self.check_quiet()
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        if check:
            await ReadOnly()
            unknown = [name for name in CONTROL_OUTPUTS if not known(getattr(self.dut, name))]
            assert not unknown, f"control outputs unknown after reset: {unknown}"
            await RisingEdge(self.dut.clk)
        self.clear_trace()

    async def reset_with_access(self, cycles=8):
        """Reset in mid-traffic, then read ID from the first cycle after the release"""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.check_quiet()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        released = self.cycle
        read = cocotb.start_soon(self.read_raw(REGISTERS["ID"]))
        first = None
        while first is None:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if high(dut.s_axil_arvalid):
                first = self.cycle - released
        value, resp = await read
        self.dram.reads.clear()
        self.dram.writes.clear()
        self.clear_trace()
        return value, resp, first

    async def wait_mid_traffic(self, reads=2, timeout=200_000):
        """Wait for a cycle with a write burst open and reads read bursts outstanding"""
        dut = self.dut
        for _ in range(timeout):
            await RisingEdge(dut.clk)
            await ReadOnly()
            inside = high(dut.m_axi_wvalid) and not high(dut.m_axi_wlast)
            if (inside or self.writes_outstanding() > 0) and self.reads_outstanding() >= reads:
                return self.reads_outstanding(), self.writes_outstanding()
        raise AssertionError(f"no open write burst with {reads} reads outstanding in {timeout} cycles")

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

    # Register access by header name

    async def read(self, name):
        return await self.read_addr(REGISTERS[name])

    async def write(self, name, value):
        await self.write_addr(REGISTERS[name], value)

    async def status(self):
        return status_fields(await self.read("STATUS"))

    async def error_status(self):
        return error_fields(await self.read("ERR_STATUS"))

    async def control(self, enable=1, abort=0, resume=0):
        value = (H.CTRL_ENABLE if enable else 0) | (H.CTRL_ABORT if abort else 0) | (H.CTRL_RESUME if resume else 0)
        await self.write("CTRL", value)

    async def done_record(self):
        names = ("DONE_STATUS", "DONE_BYTES", "DONE_SKIP", "DONE_INTER", "DONE_I16", "DONE_I4", "DONE_PCM",
                 "DONE_COST")
        return {name: await self.read(name) for name in names}

    async def perf(self):
        return {name: await self.read(name) for name in REGISTERS if name.startswith("PERF_")}

    # Bring-up

    async def _progress(self, period):
        while True:
            await ClockCycles(self.dut.clk, period)
            self.log.info("cycle %d: %d read and %d write bursts, %d reads outstanding", self.cycle,
                          len(self.dram.reads), len(self.dram.writes), self.reads_outstanding())

    async def start(self, interrupts=H.INT_ALL, watchdog=None, enable=True, progress=20_000):
        if watchdog is not None:
            self.watchdog(watchdog)
        if progress:
            cocotb.start_soon(self._progress(progress))
        await self.reset()
        identity = await self.read("ID")
        assert identity == H.ID_VALUE, f"ID reads 0x{identity:08x}"
        await self.write("INT_ENABLE", interrupts)
        await self.control(enable=int(enable))

    async def push_values(self, values):
        """Write frame registers and push; returns (reason, PUSH_STATUS frame id)"""
        for name, value in values.items():
            await self.write(name, value)
        await self.write("PUSH", H.PUSH_GO)
        status = await self.read("PUSH_STATUS")
        return H.PUSH_REASON(status), H.PUSH_FRAME_ID(status)

    # Interrupts

    async def wait_interrupt(self, mask, timeout=400_000, clear=True):
        """Wait until INT_STATUS has a bit of mask; clears and returns what was pending"""
        start = self.cycle
        while True:
            pending = await self.read("INT_STATUS")
            if pending & mask:
                if clear:
                    await self.write("INT_STATUS", pending)
                return pending
            if self.cycle - start > timeout:
                raise AssertionError(f"INT_STATUS 0x{pending:x} has none of 0x{mask:x} after {timeout} cycles")
            if not high(self.dut.irq):
                await First(RisingEdge(self.dut.irq), ClockCycles(self.dut.clk, 256))
            else:
                await ClockCycles(self.dut.clk, 16)

    async def wait_frames(self, count, timeout=2_000_000):
        """Wait until DONE_STATUS.COUNT reaches count; a frame error fails"""
        start = self.cycle
        while True:
            done = await self.read("DONE_STATUS")
            if H.DONE_COUNT(done) >= count:
                return done
            pending = await self.read("INT_STATUS")
            if pending & H.INT_FRAME_ERROR:
                raise FrameError(f"frame error: {await self.error_status()}, ERR_MB {await self.read('ERR_MB')}")
            if pending & H.INT_FRAME_DONE:
                await self.write("INT_STATUS", H.INT_FRAME_DONE)
            if self.cycle - start > timeout:
                raise AssertionError(f"{H.DONE_COUNT(done)} of {count} frames done after {timeout} cycles")
            if not high(self.dut.irq):
                await First(RisingEdge(self.dut.irq), ClockCycles(self.dut.clk, 512))

    async def wait_idle(self, timeout=400_000):
        start = self.cycle
        while True:
            status = await self.status()
            if not status["BUSY"] and not status["ABORTING"]:
                return status
            if self.cycle - start > timeout:
                raise AssertionError(f"block still busy after {timeout} cycles: {status}")
            await ClockCycles(self.dut.clk, 32)
