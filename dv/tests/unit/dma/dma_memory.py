"""AXI memory for the DMA bench: AxiRam with read latency, stalls and per-beat error ranges"""

import random
from collections import deque

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory

OKAY = 0
SLVERR = 2
DECERR = 3
BEAT = 16


def pauses(rng, probability):
    while True:
        yield rng.random() < probability


class FaultMap:
    """Address ranges [low, high) that answer a chosen response"""

    def __init__(self):
        self.ranges = []

    def add(self, low, high, resp, reads=True, writes=True):
        self.ranges.append((low, high, resp, reads, writes))

    def clear(self):
        self.ranges.clear()

    def lookup(self, address, read):
        for low, high, resp, reads, writes in self.ranges:
            if low <= address < high and (reads if read else writes):
                return resp
        return OKAY


class LatencyRead(AxiRamRead):
    """Reads accepted at once, each burst answered no earlier than its latency"""

    def __init__(self, bus, clock, reset, mem, owner):
        self.owner = owner
        self.waiting = deque()
        self.arrived = Event()
        self.answer_cr = None
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self.answer_cr is not None:
                self.answer_cr.cancel()
                self.answer_cr = None
            self.waiting.clear()
        elif self.answer_cr is None:
            self.answer_cr = cocotb.start_soon(self._answer())

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            burst = (int(ar.araddr), int(ar.arlen) + 1, int(ar.arid))
            self.owner.ar_log.append((self.owner.cycle, burst[0], burst[1]))
            self.waiting.append((self.owner.cycle + self.owner.latency, burst))
            self.arrived.set()

    async def _answer(self):
        edge = RisingEdge(self.clock)
        while True:
            while not self.waiting:
                self.arrived.clear()
                await self.arrived.wait()
            due, (address, beats, ident) = self.waiting.popleft()
            while self.owner.cycle < due:
                await edge
            for index in range(beats):
                beat_address = address + BEAT * index
                r = self.r_channel._transaction_obj()
                r.rid = ident
                r.rlast = index == beats - 1
                r.rresp = self.owner.faults.lookup(beat_address, read=True)
                r.rdata = int.from_bytes(self.read(beat_address % self.size, BEAT), "little")
                await self.r_channel.send(r)


class FaultWrite(AxiRamWrite):
    """A burst with any beat in an error range writes nothing and answers that error"""

    def __init__(self, bus, clock, reset, mem, owner):
        self.owner = owner
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            address = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            self.owner.aw_log.append((self.owner.cycle, address, beats))
            resp = OKAY
            payload = []
            for index in range(beats):
                w = await self.w_channel.recv()
                payload.append((int(w.wdata), int(w.wstrb)))
                fault = self.owner.faults.lookup(address + BEAT * index, read=False)
                if resp == OKAY:
                    resp = fault
                if int(w.wlast) != (index == beats - 1):
                    self.owner.violations.append(f"wlast on beat {index} of {beats} at 0x{address:x}")
            if resp == OKAY:
                for index, (data, strobe) in enumerate(payload):
                    raw = data.to_bytes(BEAT, "little")
                    for lane in range(BEAT):
                        if strobe >> lane & 1:
                            self.write((address + BEAT * index + lane) % self.size, raw[lane:lane + 1])
            b = self.b_channel._transaction_obj()
            b.bid = int(aw.awid)
            b.bresp = resp
            await self.b_channel.send(b)


class DmaMemory(Memory):
    """Memory on the DMA master port"""

    def __init__(self, bus, clock, reset, latency=120, seed=1, size=2**22):
        super().__init__(size)
        self.clock = clock
        self.latency = latency
        self.cycle = 0
        self.faults = FaultMap()
        self.ar_log = []
        self.aw_log = []
        self.violations = []
        self.rng = random.Random(seed)
        self.write_if = FaultWrite(bus.write, clock, reset, self.mem, self)
        self.read_if = LatencyRead(bus.read, clock, reset, self.mem, self)
        cocotb.start_soon(self._count())

    async def _count(self):
        edge = RisingEdge(self.clock)
        while True:
            await edge
            self.cycle += 1

    def stall(self, r=0.0, b=0.0, ar=0.0, aw=0.0, w=0.0):
        """Random stall probability per channel (valid low on R and B, ready low on the others)"""
        channels = [
            (self.read_if.r_channel, r),
            (self.write_if.b_channel, b),
            (self.read_if.ar_channel, ar),
            (self.write_if.aw_channel, aw),
            (self.write_if.w_channel, w),
        ]
        for channel, probability in channels:
            if probability > 0:
                channel.set_pause_generator(pauses(self.rng, probability))
            else:
                channel.clear_pause_generator()
