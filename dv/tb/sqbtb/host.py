# Register driver on the AXI4-Lite port

import logging

import cocotb
from cocotb.triggers import Lock, RisingEdge
from cocotbext.axi import AxiLiteMaster

from . import regs
from .regs import Resp


class AxilError(Exception):
    def __init__(self, kind, address, resp):
        super().__init__(f"{kind} at 0x{address:04x} answered {Resp(resp).name}")
        self.address = address
        self.resp = resp


class AxilPort:
    """Raw word access on an AXI4-Lite port whose reset is active low."""

    def __init__(self, bus, clock, reset):
        self.master = AxiLiteMaster(bus, clock, reset, reset_active_level=False)

    async def read_raw(self, address):
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def write_raw(self, address, value):
        response = await self.master.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        return int(response.resp)

    async def read_addr(self, address):
        value, resp = await self.read_raw(address)
        if resp != Resp.OKAY:
            raise AxilError("read", address, resp)
        return value

    async def write_addr(self, address, value):
        resp = await self.write_raw(address, value)
        if resp != Resp.OKAY:
            raise AxilError("write", address, resp)


class Registers(AxilPort):
    """Named register access, table windows, the debug window and the perf counters."""

    def __init__(self, bus, clock, reset):
        super().__init__(bus, clock, reset)
        self.log = logging.getLogger("cocotb.tb.regs")

    async def write_refused(self, name, value):
        """Write a value that the block must refuse, and return what the register holds after."""
        resp = await self.write_raw(regs.REGISTERS[name], value)
        assert resp == Resp.SLVERR, f"write of 0x{value:08x} to {name} answered {Resp(resp).name}"
        return await self.read(name)

    # Named registers

    async def read(self, name):
        return await self.read_addr(regs.REGISTERS[name])

    async def write(self, name, value):
        await self.write_addr(regs.REGISTERS[name], value)

    async def field(self, register, name):
        return regs.get_field(register, name, await self.read(register))

    async def status(self):
        value = await self.read("STATUS")
        return {name: regs.get_field("STATUS", name, value) for name in regs.FIELDS["STATUS"]}

    async def control(self, enable=1, **pulses):
        await self.write("CTRL", regs.make_value("CTRL", ENABLE=enable, **pulses))

    async def abort(self, enable=1):
        await self.control(enable=enable, ABORT=1)

    async def clear_interrupts(self, mask=0xF):
        await self.write("INT_STATUS", mask)

    # Tables

    async def write_entry(self, index, words):
        for word_index, word in enumerate(words):
            await self.write_addr(regs.OPC_WINDOW + 16 * index + 4 * word_index, word)

    async def read_entry(self, index):
        return [await self.read_addr(regs.OPC_WINDOW + 16 * index + 4 * w) for w in range(4)]

    async def write_threshold(self, index, threshold, flip):
        await self.write_addr(regs.THR_WINDOW + 4 * index,
                              (threshold & 0xFFFF) | ((flip & 1) << 16))

    async def read_threshold(self, index):
        return await self.read_addr(regs.THR_WINDOW + 4 * index)

    # Debug window

    async def debug_read(self, address, count):
        await self.write("DBG_ADDR", address)
        return [await self.read("DBG_DATA") for _ in range(count)]

    async def debug_write(self, address, words):
        await self.write("DBG_ADDR", address)
        for word in words:
            await self.write("DBG_DATA", word)

    # Performance counters

    async def perf(self, layers=0):
        names = [name for name in regs.REGISTERS if name.startswith("PERF_")]
        counters = {name[5:].lower(): await self.read(name) for name in names}
        counters["layer"] = [await self.read_addr(regs.PERF_LAYER_BASE + 4 * i)
                             for i in range(layers)]
        return counters


class PinRegisters(Registers):
    """Registers driven pin by pin, so that a write's address and data can be offered in cycles of
    the test's choosing. Every handshake is sampled at the clock edge and kept with its cycle."""

    def __init__(self, dut, limit=5000):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb.regs")
        self.limit = limit
        self.cycle = 0
        self.handshakes = []
        self.offers = {}
        self.write_lock = Lock()
        self.read_lock = Lock()
        for name, value in (("s_axil_awprot", 0), ("s_axil_arprot", 0), ("s_axil_wstrb", 0xF),
                            ("s_axil_awvalid", 0), ("s_axil_wvalid", 0), ("s_axil_arvalid", 0),
                            ("s_axil_bready", 0), ("s_axil_rready", 0)):
            getattr(dut, name).value = value
        cocotb.start_soon(self._count())

    async def _count(self):
        clock_edge = RisingEdge(self.dut.clk)
        while True:
            await clock_edge
            self.cycle += 1

    def _high(self, name):
        return str(getattr(self.dut, name).value) == "1"

    async def _offer(self, channel, fields, delay):
        """Offer one transfer after delay cycles and hold it until it is taken."""
        dut = self.dut
        for _ in range(delay):
            await RisingEdge(dut.clk)
        for name, value in fields.items():
            getattr(dut, name).value = value
        getattr(dut, f"s_axil_{channel}valid").value = 1
        self.offers[channel] = self.cycle + 1
        for _ in range(self.limit):
            await RisingEdge(dut.clk)
            if self._high(f"s_axil_{channel}ready"):
                getattr(dut, f"s_axil_{channel}valid").value = 0
                self.handshakes.append((channel, self.cycle))
                return self.cycle
        raise AssertionError(f"s_axil_{channel}ready stayed low for {self.limit} cycles")

    async def _response(self, channel, fields):
        """Take one response and return its fields."""
        dut = self.dut
        getattr(dut, f"s_axil_{channel}ready").value = 1
        for _ in range(self.limit):
            await RisingEdge(dut.clk)
            if self._high(f"s_axil_{channel}valid"):
                values = [int(getattr(dut, name).value) for name in fields]
                getattr(dut, f"s_axil_{channel}ready").value = 0
                self.handshakes.append((channel, self.cycle))
                return values
        raise AssertionError(f"no response on s_axil_{channel}valid for {self.limit} cycles")

    async def write_split(self, address, value, address_delay=0, data_delay=0):
        """Offer the address and the data of one write after their own delays, and return the
        response with the cycles in which the address, the data and the response were taken."""
        async with self.write_lock:
            address_task = cocotb.start_soon(self._offer("aw", {"s_axil_awaddr": address}, address_delay))
            data_task = cocotb.start_soon(self._offer("w", {"s_axil_wdata": value & 0xFFFFFFFF}, data_delay))
            address_cycle = await address_task
            data_cycle = await data_task
            (resp,) = await self._response("b", ["s_axil_bresp"])
            return resp, address_cycle, data_cycle, self.cycle

    async def write_raw(self, address, value):
        resp, *_ = await self.write_split(address, value)
        return resp

    async def read_raw(self, address):
        async with self.read_lock:
            response_task = cocotb.start_soon(self._response("r", ["s_axil_rdata", "s_axil_rresp"]))
            await self._offer("ar", {"s_axil_araddr": address}, 0)
            value, resp = await response_task
            return value, resp
