"""Client drivers and scoreboard for the DMA testbench"""

import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotbext.axi import AxiBus

from dma_memory import BEAT, OKAY, DmaMemory

READ_CLIENTS = {"desc": 0, "slot": 1, "luma": 2, "wt": 3}
WRITE_CLIENTS = {"event": 4, "cand": 5}
JOB_CLIENTS = {"luma", "wt", "cand"}
PAGE = 4096
MAX_BURST = 16
MAX_OUTSTANDING = 8


class ReadClient:
    def __init__(self, name):
        self.name = name
        self.code = READ_CLIENTS[name]
        self.job = name in JOB_CLIENTS
        self.pending = deque()
        self.beats = deque()
        self.dones = deque()
        self.errors = deque()
        self.accepted = 0
        self.delivered = 0
        self.completed = 0
        self.presenting = False

    def drop(self):
        self.pending.clear()
        self.presenting = False
        self.beats.clear()
        self.dones.clear()
        self.errors.clear()


class WriteClient:
    def __init__(self, name):
        self.name = name
        self.code = WRITE_CLIENTS[name]
        self.job = name in JOB_CLIENTS
        self.pending = deque()
        self.dones = deque()
        self.errors = deque()
        self.accepted = 0
        self.completed = 0


class DmaBench:
    """Drives the client ports at the falling edge and checks at the following read-only phase"""

    def __init__(self, dut, seed=1, latency=120, memory_reset=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.idle_inputs()
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.mem = DmaMemory(bus, dut.clk, dut.rst_n if memory_reset else None, latency=latency,
                             seed=seed)
        self.mem.read_if.log.setLevel(logging.WARNING)
        self.mem.write_if.log.setLevel(logging.WARNING)
        self.readers = {name: ReadClient(name) for name in READ_CLIENTS}
        self.writers = {name: WriteClient(name) for name in WRITE_CLIENTS}
        self.shadow = {}
        self.flush = False
        self.quiesce = False
        self.flush_seen = False
        self.in_reset = True
        self.failures = []
        self.outstanding = 0
        self.max_outstanding = 0
        self.cycle = 0
        self.request_gap = 0.0
        cocotb.start_soon(self._run())

    def idle_inputs(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.flush.value = 0
        dut.quiesce.value = 0
        for name in READ_CLIENTS:
            getattr(dut, f"{name}_req_valid").value = 0
            getattr(dut, f"{name}_req_addr").value = 0
            getattr(dut, f"{name}_req_beats").value = 0
        for name in WRITE_CLIENTS:
            getattr(dut, f"{name}_req_valid").value = 0
            getattr(dut, f"{name}_req_addr").value = 0
            getattr(dut, f"{name}_req_beats").value = 0
            getattr(dut, f"{name}_req_data").value = 0
            getattr(dut, f"{name}_req_strb").value = 0

    def fail(self, text):
        self.log.error("cycle %d: %s", self.cycle, text)
        self.failures.append(f"cycle {self.cycle}: {text}")

    # Reset

    async def reset(self, cycles=4):
        await FallingEdge(self.dut.clk)
        self.in_reset = True
        self.dut.rst_n.value = 0
        self.forget_all()
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.in_reset = False

    def forget_all(self):
        for client in self.readers.values():
            client.drop()
        for client in self.writers.values():
            client.pending.clear()
            client.dones.clear()
            client.errors.clear()
        self.outstanding = 0

    # Memory contents and the independent model

    def fill(self, low, high):
        data = bytes(self.rng.getrandbits(8) for _ in range(high - low))
        self.mem.write(low, data)
        for offset in range(0, high - low, BEAT):
            self.shadow[low + offset] = data[offset:offset + BEAT]

    def beat_value(self, address):
        return int.from_bytes(self.shadow[address], "little")

    def expect_read(self, client, address, beats):
        """Split as the DMA must, and list the beats, errors and completion it owes"""
        left = beats
        current = address
        request_resp = OKAY
        serial = client.accepted
        while left:
            burst = min(left, MAX_BURST, (PAGE - current % PAGE) // BEAT)
            burst_bad = False
            for index in range(burst):
                beat_address = current + BEAT * index
                resp = self.mem.faults.lookup(beat_address, read=True)
                if resp != OKAY and not burst_bad:
                    burst_bad = True
                    if request_resp == OKAY:
                        request_resp = resp
                    if client.job:
                        client.errors.append(resp)
                if not burst_bad:
                    client.beats.append((serial, beat_address, self.beat_value(beat_address)))
            current += BEAT * burst
            left -= burst
        client.dones.append((serial, request_resp != OKAY, request_resp, address))

    def expect_write(self, client, address, words, strobes):
        resp = OKAY
        for index in range(len(words)):
            fault = self.mem.faults.lookup(address + BEAT * index, read=False)
            if resp == OKAY:
                resp = fault
        client.dones.append((resp, address, words, strobes))
        if resp != OKAY and client.job:
            client.errors.append(resp)

    def apply_write(self, address, words, strobes):
        for index, (word, strobe) in enumerate(zip(words, strobes)):
            old = bytearray(self.shadow.get(address + BEAT * index, bytes(BEAT)))
            raw = word.to_bytes(BEAT, "little")
            for lane in range(BEAT):
                if strobe >> lane & 1:
                    old[lane] = raw[lane]
            self.shadow[address + BEAT * index] = bytes(old)

    # Requests

    def read(self, name, address, beats):
        self.readers[name].pending.append((address, beats))

    def write(self, name, address, words, strobes=None):
        if strobes is None:
            strobes = [(1 << BEAT) - 1] * len(words)
        self.writers[name].pending.append((address, list(words), list(strobes)))

    def busy(self):
        for client in self.readers.values():
            if client.pending or client.beats or client.dones:
                return True
        for client in self.writers.values():
            if client.pending or client.dones:
                return True
        return False

    async def drain(self, limit=30000):
        start = self.cycle
        while self.busy():
            if self.cycle - start > limit:
                self.fail("traffic did not finish")
                self.report_pending()
                return
            await ClockCycles(self.dut.clk, 16)

    def report_pending(self):
        for client in list(self.readers.values()) + list(self.writers.values()):
            beats = len(getattr(client, "beats", []))
            self.log.error("%s: %d pending, %d beats owed, %d completions owed", client.name,
                           len(client.pending), beats, len(client.dones))

    def set_flush(self, value):
        self.flush = value
        if value:
            for name in JOB_CLIENTS:
                if name in self.readers:
                    self.readers[name].pending.clear()
                else:
                    self.writers[name].pending.clear()

    # Per-cycle driver and checker

    async def _run(self):
        dut = self.dut
        flush_seen_by_dut = False
        reset_cycles = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            dut.flush.value = int(self.flush)
            dut.quiesce.value = int(self.quiesce)
            offers = {}
            for name, client in self.readers.items():
                # Hold a presented request until it is taken
                if not client.pending or self.in_reset:
                    client.presenting = False
                elif not client.presenting:
                    client.presenting = self.rng.random() >= self.request_gap
                present = client.presenting
                getattr(dut, f"{name}_req_valid").value = int(present)
                if present:
                    address, beats = client.pending[0]
                    getattr(dut, f"{name}_req_addr").value = address
                    getattr(dut, f"{name}_req_beats").value = beats
                    offers[name] = True
            for name, client in self.writers.items():
                present = bool(client.pending) and not self.in_reset
                getattr(dut, f"{name}_req_valid").value = int(present)
                if present:
                    address, words, strobes = client.pending[0]
                    data = 0
                    strobe_bits = 0
                    for index, (word, strobe) in enumerate(zip(words, strobes)):
                        data |= word << (128 * index)
                        strobe_bits |= strobe << (16 * index)
                    getattr(dut, f"{name}_req_addr").value = address
                    getattr(dut, f"{name}_req_beats").value = len(words)
                    getattr(dut, f"{name}_req_data").value = data
                    getattr(dut, f"{name}_req_strb").value = strobe_bits
                    offers[name] = True
            await ReadOnly()
            if not int(dut.rst_n.value):
                # Synchronous reset: outputs are defined from the first edge in reset
                if reset_cycles > 0:
                    self._check_reset_quiet()
                reset_cycles += 1
                flush_seen_by_dut = self.flush
                continue
            reset_cycles = 0
            self._sample_outputs(flush_seen_by_dut)
            self._sample_axi()
            for name in offers:
                ready = int(getattr(dut, f"{name}_req_ready").value)
                if not ready:
                    continue
                if name in self.readers:
                    client = self.readers[name]
                    address, beats = client.pending.popleft()
                    client.presenting = False
                    self.expect_read(client, address, beats)
                    client.accepted += 1
                else:
                    client = self.writers[name]
                    address, words, strobes = client.pending.popleft()
                    client.accepted += 1
                    self.expect_write(client, address, words, strobes)
            if self.flush and not flush_seen_by_dut:
                for client in self.readers.values():
                    if client.job:
                        client.drop()
            flush_seen_by_dut = self.flush

    def _check_reset_quiet(self):
        dut = self.dut
        for name in list(READ_CLIENTS) + list(WRITE_CLIENTS):
            if int(getattr(dut, f"{name}_req_ready").value) or int(getattr(dut, f"{name}_done").value):
                self.fail(f"{name} handshake or completion during reset")
        for name in READ_CLIENTS:
            if int(getattr(dut, f"{name}_rsp_valid").value):
                self.fail(f"{name} beat during reset")

    def _sample_axi(self):
        dut = self.dut
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            self.outstanding += 1
            self.max_outstanding = max(self.max_outstanding, self.outstanding)
            address = int(dut.m_axi_araddr.value)
            beats = int(dut.m_axi_arlen.value) + 1
            if beats > MAX_BURST or address // PAGE != (address + BEAT * beats - 1) // PAGE:
                self.fail(f"read burst 0x{address:x} of {beats} beats")
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
            self.outstanding -= 1
        if self.outstanding > MAX_OUTSTANDING:
            self.fail(f"{self.outstanding} reads outstanding")

    def _sample_outputs(self, flushing):
        dut = self.dut
        for name, client in self.readers.items():
            dropped = client.job and flushing
            if int(getattr(dut, f"{name}_rsp_valid").value):
                data = int(getattr(dut, f"{name}_rsp_data").value)
                if dropped:
                    self.fail(f"{name} beat delivered during flush")
                elif not client.beats:
                    self.fail(f"{name} beat not owed")
                else:
                    _, address, want = client.beats.popleft()
                    client.delivered += 1
                    if data != want:
                        self.fail(f"{name} beat at 0x{address:x}: 0x{data:032x} != 0x{want:032x}")
            if int(getattr(dut, f"{name}_done").value):
                err = int(getattr(dut, f"{name}_done_err").value)
                resp = int(getattr(dut, f"{name}_done_resp").value)
                if dropped:
                    self.fail(f"{name} completion during flush")
                elif not client.dones:
                    self.fail(f"{name} completion not owed")
                else:
                    serial, want_err, want_resp, address = client.dones.popleft()
                    client.completed += 1
                    if client.beats and client.beats[0][0] == serial:
                        self.fail(f"{name} completion before its beats")
                    if err != want_err or (want_err and resp != want_resp):
                        self.fail(f"{name} request 0x{address:x}: err {err} resp {resp}, "
                                  f"expected err {int(want_err)} resp {want_resp}")
        for name, client in self.writers.items():
            if int(getattr(dut, f"{name}_done").value):
                resp = int(getattr(dut, f"{name}_done_resp").value)
                if not client.dones:
                    self.fail(f"{name} completion not owed")
                else:
                    want_resp, address, words, strobes = client.dones.popleft()
                    client.completed += 1
                    if resp != want_resp:
                        self.fail(f"{name} write 0x{address:x}: resp {resp}, expected {want_resp}")
                    if resp != OKAY and client.job and flushing and client.errors:
                        client.errors.popleft()
                    if resp == OKAY:
                        self.apply_write(address, words, strobes)
        if int(dut.err_valid.value):
            code = int(dut.err_client.value)
            resp = int(dut.err_resp.value)
            owners = [c for c in list(self.readers.values()) + list(self.writers.values())
                      if c.code == code]
            if not owners or not owners[0].job:
                self.fail(f"error reported for client {code}")
            elif flushing:
                self.fail(f"error reported for client {code} during flush")
            elif not owners[0].errors:
                self.fail(f"error for {owners[0].name} not owed")
            else:
                want = owners[0].errors.popleft()
                if resp != want:
                    self.fail(f"{owners[0].name} error resp {resp}, expected {want}")

    # Final checks

    def check_memory(self, low, high):
        for address in range(low, high, BEAT):
            want = self.shadow.get(address, bytes(BEAT))
            seen = self.mem.read(address, BEAT)
            if seen != want:
                self.fail(f"memory at 0x{address:x}: {seen.hex()} != {want.hex()}")
                return

    def finish(self):
        for client in self.readers.values():
            if client.errors:
                self.fail(f"{client.name}: {len(client.errors)} errors not reported")
        for client in self.writers.values():
            if client.errors:
                self.fail(f"{client.name}: {len(client.errors)} errors not reported")
        if self.mem.violations:
            self.fail("; ".join(self.mem.violations[:4]))
        assert not self.failures, f"{len(self.failures)} failures, first: {self.failures[0]}"
