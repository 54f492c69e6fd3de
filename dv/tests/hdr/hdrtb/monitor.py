# Port monitor and channel holds

import itertools
import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Event, FallingEdge, RisingEdge
from sqbtb.dram import random_pauses


@dataclass
class Request:
    cycle: int
    address: int
    beats: int


def high(signal):
    return str(signal.value) == "1"


class PortMonitor:
    """Handshakes on the memory and register ports, counted in clock cycles"""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.cycle = 0
        self.hooks = []
        self.latency = bench.dram.read_latency
        self.clear()
        cocotb.start_soon(self._run())

    def clear(self):
        self.ar = []
        self.ar_requests = []
        self.aw = []
        self.aw_requests = []
        self.r_errors = []
        self.r_beats = 0
        self.r_last = []
        self.w_beats = []
        self.b = []
        self.b_resp = []
        self.lite_aw = []
        self.irq_rises = []
        self.r_cycles = 0
        self.r_ready_low = 0
        self.r_withheld = 0
        self._ar_waiting = False
        self._aw_waiting = False
        self._irq = False

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            self.cycle += 1
            if not high(dut.rst_n):
                self._ar_waiting = False
                self._aw_waiting = False
                self._irq = False
                continue
            cycle = self.cycle

            # Memory port read side
            if high(dut.m_axi_arvalid):
                if not self._ar_waiting:
                    self.ar_requests.append(cycle)
                if high(dut.m_axi_arready):
                    self.ar.append(Request(cycle, int(dut.m_axi_araddr.value), int(dut.m_axi_arlen.value) + 1))
                    self._ar_waiting = False
                else:
                    self._ar_waiting = True
            rvalid = high(dut.m_axi_rvalid)
            due = len(self.r_last) < len(self.ar) and self.ar[len(self.r_last)].cycle + self.latency < cycle
            if due and not rvalid:
                self.r_withheld += 1
            if rvalid:
                self.r_cycles += 1
                if high(dut.m_axi_rready):
                    self.r_beats += 1
                    if str(dut.m_axi_rresp.value) != "00":
                        self.r_errors.append(cycle)
                    if high(dut.m_axi_rlast):
                        self.r_last.append(cycle)
                else:
                    self.r_ready_low += 1

            # Memory port write side
            if high(dut.m_axi_awvalid):
                if not self._aw_waiting:
                    self.aw_requests.append(cycle)
                if high(dut.m_axi_awready):
                    self.aw.append(Request(cycle, int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1))
                    self._aw_waiting = False
                else:
                    self._aw_waiting = True
            if high(dut.m_axi_wvalid) and high(dut.m_axi_wready):
                self.w_beats.append((cycle, high(dut.m_axi_wlast)))
            if high(dut.m_axi_bvalid) and high(dut.m_axi_bready):
                self.b.append(cycle)
                self.b_resp.append(int(dut.m_axi_bresp.value))

            # Register port and interrupt
            if high(dut.s_axil_awvalid) and high(dut.s_axil_awready):
                self.lite_aw.append((cycle, int(dut.s_axil_awaddr.value)))
            irq = high(dut.irq)
            if irq and not self._irq:
                self.irq_rises.append(cycle)
            self._irq = irq

            for hook in list(self.hooks):
                hook(self)

    # Derived counts

    def reads_outstanding(self):
        return len(self.ar) - len(self.r_last)

    def writes_outstanding(self):
        return len(self.aw) - len(self.b)

    def writes_open(self):
        """Write bursts whose address is out and whose last beat is not"""
        return len(self.aw) - sum(1 for _, last in self.w_beats if last)

    def beats_in_open_burst(self):
        count = 0
        for _, last in reversed(self.w_beats):
            if last:
                break
            count += 1
        return count

    def settled_at(self, cycle):
        """Problems if any burst handshaken by cycle lacks its last beat or response by then"""
        problems = []
        reads = sum(1 for r in self.ar if r.cycle <= cycle)
        last_beats = sum(1 for c in self.r_last if c <= cycle)
        if reads != last_beats:
            problems.append(f"{reads - last_beats} read bursts without their last beat")
        writes = [w for w in self.aw if w.cycle <= cycle]
        beats = sum(1 for c, _ in self.w_beats if c <= cycle)
        if beats != sum(w.beats for w in writes):
            problems.append(f"{beats} W beats against {sum(w.beats for w in writes)} announced")
        responses = sum(1 for c in self.b if c <= cycle)
        if responses != len(writes):
            problems.append(f"{len(writes) - responses} write bursts without a response")
        return problems

    def first_error(self):
        errors = list(self.r_errors)
        errors += [cycle for cycle, resp in zip(self.b, self.b_resp) if resp]
        return min(errors) if errors else None

    def reads_in(self, low, high_address, after=0):
        return [r for r in self.ar if low <= r.address < high_address and r.cycle >= after]

    def writes_in(self, low, high_address, after=0):
        return [w for w in self.aw if low <= w.address < high_address and w.cycle >= after]

    # Waiting on a condition

    async def until(self, predicate, timeout=None, what="condition"):
        """Return the cycle in which predicate(monitor) first holds after a clock edge"""
        event = Event()
        start = self.cycle
        found = {}

        def hook(monitor):
            if predicate(monitor):
                found["cycle"] = monitor.cycle
                event.set()
            elif timeout is not None and monitor.cycle - start > timeout:
                found["cycle"] = None
                event.set()
            else:
                return
            monitor.hooks.remove(hook)

        self.hooks.append(hook)
        await event.wait()
        if found["cycle"] is None:
            raise AssertionError(f"{what} not seen within {timeout} cycles")
        return found["cycle"]


class ChannelHold:
    """Holds a channel of the memory model not ready, then returns it to random stalls"""

    def __init__(self, channel, probability, seed):
        self.channel = channel
        self.probability = probability
        self.rng = random.Random(seed)

    def _background(self):
        if self.probability > 0:
            return random_pauses(self.rng, self.probability)
        return itertools.repeat(False)

    def hold_for(self, cycles):
        self.channel.set_pause_generator(itertools.chain(itertools.repeat(True, cycles), self._background()))

    def hold(self):
        self.channel.clear_pause_generator()
        self.channel.pause = True

    def release(self):
        self.channel.set_pause_generator(self._background())


def w_hold(bench, probability=0.2):
    return ChannelHold(bench.dram.write_if.w_channel, probability, bench.seed * 31 + 3)


def b_hold(bench, probability=0.3):
    return ChannelHold(bench.dram.write_if.b_channel, probability, bench.seed * 37 + 5)


class ErrorMeeting:
    """Holds the first error beat on R and the first error response on B until both are queued,
    then lets them out together, so the block takes both in one cycle"""

    def __init__(self, bench, monitor):
        self.bench = bench
        self.monitor = monitor
        self.r_channel = bench.dram.read_if.r_channel
        self.b_channel = bench.dram.write_if.b_channel
        self.released = None
        self.released_event = Event()
        for channel in (self.r_channel, self.b_channel):
            channel.clear_pause_generator()
            channel.pause = False
        cocotb.start_soon(self._run())

    def _read_resp(self, index):
        """Response of the index-th R beat, or None before its burst is accepted"""
        for burst in self.bench.dram.reads:
            if index < burst.beats:
                return burst.resp
            index -= burst.beats
        return None

    def _write_resp(self, index):
        writes = self.bench.dram.writes
        return writes[index].resp if index < len(writes) else None

    async def _run(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)

            # The beat or response on the bus now is taken at the next edge, because the block holds
            # rready and bready high, so hold the channel if the one after it is an error
            next_read = self.monitor.r_beats + high(dut.m_axi_rvalid)
            next_write = len(self.monitor.b) + high(dut.m_axi_bvalid)
            read_bad = self._read_resp(next_read) not in (None, 0)
            write_bad = self._write_resp(next_write) not in (None, 0)
            self.r_channel.pause = read_bad
            self.b_channel.pause = write_bad

            # Release both in one cycle once both errors wait at the head of their queues
            if read_bad and write_bad and not self.r_channel.empty() and not self.b_channel.empty():
                self.r_channel.pause = False
                self.b_channel.pause = False
                self.released = self.monitor.cycle
                self.released_event.set()
                return
