# Cycle-placed register accesses and memory responses

from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from .bench import high
from .regs import REGISTERS

# A cycle n is the interval after rising edge n. A request driven in cycle n is taken at edge n + 1 when
# its ready is high in cycle n, and an event that the block sets at edge n + 1 is seen from cycle n + 1.


@dataclass
class Access:
    kind: str
    address: int
    value: int = 0
    issued: int = 0
    taken: int = None
    answered: int = None
    resp: int = None


@dataclass
class Gate:
    """A memory response channel that can be held, or held while its next response is an error"""
    channel: object
    resp_field: str
    held: bool = False
    errors_held: bool = False
    release_at: int = None

    def error_waits(self):
        items = self.channel.queue._queue
        return bool(items) and int(getattr(items[0], self.resp_field)) != 0


class Timing:
    """Port events by cycle, register accesses placed in a chosen cycle, and held memory responses"""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.cycle = 0
        self.irq = []
        self.irq_level = False
        self.b_responses = []
        self.r_errors = []
        self.b_gate = Gate(bench.dram.write_if.b_channel, "bresp")
        self.r_gate = Gate(bench.dram.read_if.r_channel, "rresp")
        self.pair_errors = False
        self.write_bytes = 0
        self.write_rules = []
        self.held_writes = []
        bench.dram.write_watchers.append(self._watch_write)
        cocotb.start_soon(self._sample())
        cocotb.start_soon(self._gates())

    # Port events

    async def _sample(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            level = high(dut.irq)
            if level != self.irq_level:
                self.irq.append((self.cycle, level))
                self.irq_level = level
            if high(dut.m_axi_bvalid) and high(dut.m_axi_bready):
                self.b_responses.append((self.cycle, int(dut.m_axi_bresp.value)))
            if high(dut.m_axi_rvalid) and high(dut.m_axi_rready) and int(dut.m_axi_rresp.value):
                self.r_errors.append((self.cycle, int(dut.m_axi_rresp.value)))

    def rises(self, after=0):
        return [cycle for cycle, level in self.irq if level and cycle > after]

    def falls(self, after=0):
        return [cycle for cycle, level in self.irq if not level and cycle > after]

    async def reach(self, cycle):
        """Return in the second half of the given cycle, where inputs for it are driven"""
        while True:
            await FallingEdge(self.dut.clk)
            if self.cycle >= cycle:
                break
        assert self.cycle == cycle, f"cycle {cycle} had passed when it was asked for (now {self.cycle})"

    async def wait_until(self, predicate, timeout=400_000):
        start = self.cycle
        while not predicate():
            assert self.cycle - start < timeout, f"no event after {timeout} cycles"
            await RisingEdge(self.dut.clk)
            await ReadOnly()
        return self.cycle

    # Register accesses in a chosen cycle

    def _drain(self, sink):
        while not sink.empty():
            sink.recv_nowait()

    async def write(self, name, value, cycle):
        """Drive a register write from the given cycle; AW and W go together"""
        dut = self.dut
        access = Access("write", REGISTERS[name], value)
        await self.reach(cycle)
        access.issued = self.cycle
        dut.s_axil_awaddr.value = access.address
        dut.s_axil_awprot.value = 0
        dut.s_axil_wdata.value = value & 0xFFFFFFFF
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        address_open = data_open = True
        while address_open or data_open:
            await ReadOnly()
            if address_open and high(dut.s_axil_awready):
                address_open = False
            if data_open and high(dut.s_axil_wready):
                data_open = False
            if not (address_open or data_open):
                access.taken = self.cycle
            await RisingEdge(dut.clk)
            dut.s_axil_awvalid.value = int(address_open)
            dut.s_axil_wvalid.value = int(data_open)
            await FallingEdge(dut.clk)
        while access.answered is None:
            await ReadOnly()
            if high(dut.s_axil_bvalid) and high(dut.s_axil_bready):
                access.answered = self.cycle
                access.resp = int(dut.s_axil_bresp.value)
            await FallingEdge(dut.clk)
        self._drain(self.bench.master.write_if.b_channel)
        return access

    async def read(self, name, cycle):
        """Drive a register read from the given cycle"""
        dut = self.dut
        access = Access("read", REGISTERS[name])
        await self.reach(cycle)
        access.issued = self.cycle
        dut.s_axil_araddr.value = access.address
        dut.s_axil_arprot.value = 0
        dut.s_axil_arvalid.value = 1
        while access.taken is None:
            await ReadOnly()
            if high(dut.s_axil_arready):
                access.taken = self.cycle
            await RisingEdge(dut.clk)
            if access.taken is not None:
                dut.s_axil_arvalid.value = 0
            await FallingEdge(dut.clk)
        while access.answered is None:
            await ReadOnly()
            if high(dut.s_axil_rvalid) and high(dut.s_axil_rready):
                access.answered = self.cycle
                access.value = int(dut.s_axil_rdata.value)
                access.resp = int(dut.s_axil_rresp.value)
            await FallingEdge(dut.clk)
        self._drain(self.bench.master.read_if.r_channel)
        return access

    # Memory responses

    def _watch_write(self, burst):
        """Answer and hold the write responses that the armed rules pick"""
        self.write_bytes += sum(bin(strobes).count("1") for strobes in burst.strobes)
        for rule in list(self.write_rules):
            if rule["pick"](burst, self.write_bytes):
                burst.resp = rule["resp"]
                self.held_writes.append((self.cycle, burst))
                self.hold(self.b_gate)
                self.write_rules.remove(rule)
                break

    def hold_write(self, pick, resp=0):
        """Hold the response of the next write burst that pick(burst, bytes so far) accepts, answering resp"""
        self.write_rules.append({"pick": pick, "resp": resp})

    def hold_last_write(self, total_bytes, resp=0):
        """Hold the response of the write that brings the bytes written from now on to total_bytes"""
        self.write_bytes = 0
        self.hold_write(lambda burst, written: written >= total_bytes, resp)

    def hold(self, gate):
        gate.held = True
        gate.channel.pause = True

    def release(self, gate, cycle):
        """Send the held responses from the given cycle on"""
        gate.release_at = cycle

    async def _gates(self):
        while True:
            await FallingEdge(self.dut.clk)
            next_cycle = self.cycle + 1
            for gate in (self.b_gate, self.r_gate):
                if gate.release_at is not None and next_cycle >= gate.release_at:
                    gate.held = gate.errors_held = False
                    gate.release_at = None
            if self.pair_errors:
                self._pair()
            for gate in (self.b_gate, self.r_gate):
                gate.channel.pause = gate.held or (gate.errors_held and gate.error_waits())

    def _pair(self):
        """Hold an error R beat and an error B response until both wait, then send them together"""
        r_error, b_error = self.r_gate.error_waits(), self.b_gate.error_waits()
        if r_error and b_error:
            self.r_gate.held = self.b_gate.held = False
            self.r_gate.errors_held = self.b_gate.errors_held = False
            self.pair_errors = False
        else:
            self.r_gate.held = r_error
            self.b_gate.held = b_error
