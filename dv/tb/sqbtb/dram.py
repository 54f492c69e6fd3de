# DRAM model on the memory port

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import AxiRam
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory

from .regs import Resp


@dataclass
class ErrorRange:
    """Addresses [low, high) answer with resp on reads or writes. A read burst that the range hits
    is answered delay cycles later than the read latency, and so are the bursts behind it."""
    low: int
    high: int
    resp: Resp
    reads: bool = True
    writes: bool = False
    remaining: int = -1
    hits: int = 0
    delay: int = 0

    def covers(self, address, length):
        return address < self.high and address + length > self.low


@dataclass
class Burst:
    address: int
    beats: int
    cycle: int
    resp: int = 0
    delay: int = 0
    answered: int = -1
    data: list = field(default_factory=list)
    strobes: list = field(default_factory=list)


def random_pauses(rng, probability):
    while True:
        yield rng.random() < probability


class DramRead(AxiRamRead):
    """Read side: bursts are accepted at once and answered in order after a fixed latency."""

    def __init__(self, bus, clock, reset, dram, mem):
        self.dram = dram
        self.pending = deque()
        self.pending_event = Event()
        self._deliver_cr = None
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self._deliver_cr is not None:
                self._deliver_cr.cancel()
                self._deliver_cr = None
            self.pending.clear()
        elif self._deliver_cr is None:
            self._deliver_cr = cocotb.start_soon(self._deliver())

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            address = int(ar.araddr)
            beats = int(ar.arlen) + 1
            self.dram.check_burst("read", address, beats, int(ar.arsize), int(ar.arburst))
            burst = Burst(address, beats, self.dram.cycle)
            burst.resp, burst.delay = self.dram.error_for(address, beats * 16, read=True)
            self.dram.reads.append(burst)
            due = self.dram.cycle + self.dram.read_latency + burst.delay
            self.pending.append((due, int(ar.arid), burst))
            self.pending_event.set()

    async def _deliver(self):
        clock_edge = RisingEdge(self.clock)
        while True:
            while not self.pending:
                self.pending_event.clear()
                await self.pending_event.wait()
            due, arid, burst = self.pending.popleft()
            while self.dram.cycle < due:
                await clock_edge
            burst.answered = self.dram.cycle
            for beat in range(burst.beats):
                address = burst.address + 16 * beat
                r = self.r_channel._transaction_obj()
                r.rid = arid
                r.rlast = beat == burst.beats - 1
                r.rresp = burst.resp
                r.rdata = int.from_bytes(self.read(address, 16), "little")
                await self.r_channel.send(r)


class DramWrite(AxiRamWrite):
    """Write side: a burst that meets an error range writes nothing and answers the error."""

    def __init__(self, bus, clock, reset, dram, mem):
        self.dram = dram
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            address = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            self.dram.check_burst("write", address, beats, int(aw.awsize), int(aw.awburst))
            burst = Burst(address, beats, self.dram.cycle)
            for beat in range(beats):
                w = await self.w_channel.recv()
                burst.data.append(int(w.wdata))
                burst.strobes.append(int(w.wstrb))
                if int(w.wlast) != (beat == beats - 1):
                    self.dram.violation(f"wlast {int(w.wlast)} on beat {beat} of {beats} at 0x{address:08x}")
            burst.resp = self.dram.error_for(address, beats * 16, read=False)[0]
            for watcher in self.dram.write_watchers:
                watcher(burst)
            if burst.resp == Resp.OKAY:
                for beat in range(beats):
                    self.dram.write_beat(address + 16 * beat, burst.data[beat], burst.strobes[beat])
            burst.cycle = self.dram.cycle
            self.dram.writes.append(burst)
            b = self.b_channel._transaction_obj()
            b.bid = int(aw.awid)
            b.bresp = burst.resp
            await self.b_channel.send(b)


class Dram(AxiRam):
    """AxiRam with a read latency, random R and B stalls, error ranges and a burst log."""

    def __init__(self, bus, clock, reset, read_latency=120, r_stall=0.3, b_stall=0.3, seed=1,
                 size=2**32):
        Memory.__init__(self, size)
        self.clock = clock
        self.read_latency = read_latency
        self.cycle = 0
        self.errors = []
        self.reads = []
        self.writes = []
        self.violations = []
        self.write_watchers = []
        self.rng = random.Random(seed)
        self.write_if = DramWrite(bus.write, clock, reset, self, self.mem)
        self.read_if = DramRead(bus.read, clock, reset, self, self.mem)
        self.set_stalls(r_stall, b_stall)
        cocotb.start_soon(self._count())

    async def _count(self):
        clock_edge = RisingEdge(self.clock)
        while True:
            await clock_edge
            self.cycle += 1

    def set_stalls(self, r_stall, b_stall):
        if r_stall > 0:
            self.read_if.r_channel.set_pause_generator(random_pauses(self.rng, r_stall))
        else:
            self.read_if.r_channel.clear_pause_generator()
        if b_stall > 0:
            self.write_if.b_channel.set_pause_generator(random_pauses(self.rng, b_stall))
        else:
            self.write_if.b_channel.clear_pause_generator()

    # Error injection

    def inject(self, low, high, resp, reads=True, writes=False, count=-1, delay=0):
        rule = ErrorRange(low, high, Resp(resp), reads, writes, count, delay=delay)
        self.errors.append(rule)
        return rule

    def clear_errors(self):
        self.errors.clear()

    def error_for(self, address, length, read):
        """Response and extra read delay of a burst, from the first rule that it hits."""
        for rule in self.errors:
            if rule.remaining == 0 or not rule.covers(address, length):
                continue
            if (read and rule.reads) or (not read and rule.writes):
                rule.hits += 1
                if rule.remaining > 0:
                    rule.remaining -= 1
                return rule.resp, rule.delay if read else 0
        return Resp.OKAY, 0

    # Protocol checks

    def violation(self, text):
        self.violations.append(text)
        self.read_if.log.error("AXI violation: %s", text)

    def check_burst(self, kind, address, beats, size, burst_type):
        if size != 4:
            self.violation(f"{kind} at 0x{address:08x} has size {size}")
        if burst_type != 1:
            self.violation(f"{kind} at 0x{address:08x} is not INCR")
        if address % 16:
            self.violation(f"{kind} at 0x{address:08x} is not beat aligned")
        if beats > 16:
            self.violation(f"{kind} at 0x{address:08x} has {beats} beats")
        if (address & 0xFFF) + 16 * beats > 0x1000:
            self.violation(f"{kind} at 0x{address:08x} of {beats} beats crosses 4 KiB")

    # Backdoor access

    def write_beat(self, address, data, strobes):
        raw = data.to_bytes(16, "little")
        for lane in range(16):
            if strobes >> lane & 1:
                self.mem[address + lane:address + lane + 1] = raw[lane:lane + 1]

    def load(self, address, data):
        self.write(address, bytes(data))

    def fetch(self, address, length):
        return bytes(self.read(address, length))

    def word(self, address):
        return int.from_bytes(self.fetch(address, 4), "little")

    def set_word(self, address, value):
        self.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little"))

    def reads_in(self, low, high):
        return [b for b in self.reads if low <= b.address < high]

    def writes_in(self, low, high):
        return [b for b in self.writes if low <= b.address < high]
