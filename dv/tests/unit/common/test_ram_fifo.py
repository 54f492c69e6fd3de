"""RAM FIFO (sqb_ram_fifo) against a Python queue, at the shape and bypass of the build."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

HEAD_DEPTH = 3


def shape(dut):
    width = int(dut.WIDTH.value)
    depth = int(dut.DEPTH.value)
    bypass = bool(int(dut.BYPASS.value))
    count_w = depth.bit_length()
    capacity = min(depth + HEAD_DEPTH, (1 << count_w) - 1)
    return width, depth, bypass, capacity


class Bench:
    """Drives the FIFO one cycle at a time and checks every handshake against a queue."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.width, self.depth, self.bypass, self.capacity = shape(dut)
        self.rng = random.Random(seed)
        self.expected = deque()
        self.pushes = 0
        self.pops = 0
        self.most = 0
        self.both = set()
        self.cycle = 0

    def data(self):
        return self.rng.getrandbits(self.width)

    async def start(self):
        # Hold the reset from time 0, before the first clock edge
        self.dut.rst_n.value = 0
        self.dut.in_valid.value = 0
        self.dut.out_ready.value = 0
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        await self.reset(3)

    async def reset(self, cycles=1, in_valid=False, out_ready=False):
        """Hold the reset for some cycles, with the handshakes driven as given; the FIFO is then empty."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.in_valid.value = int(in_valid)
        dut.in_data.value = self.data()
        dut.out_ready.value = int(out_ready)
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.in_valid.value = 0
        dut.out_ready.value = 0
        self.expected.clear()

    async def step(self, push, pop, data=None):
        """Offer a push and a pop for one cycle; return what was taken."""
        dut = self.dut
        value = self.data() if data is None else data
        dut.in_valid.value = int(push)
        dut.in_data.value = value
        dut.out_ready.value = int(pop)
        await ReadOnly()
        where = f"cycle {self.cycle}"
        count = int(dut.count.value)
        assert count == len(self.expected), f"{where}: count {count}, {len(self.expected)} held"
        if dut.out_valid.value:
            assert count > 0, f"{where}: out_valid on an empty FIFO"
        in_ready = bool(dut.in_ready.value)
        # The input is refused only when full, or for a cycle or two while the RAM is full and
        # the head has not yet read ahead
        if not in_ready:
            assert count >= min(self.depth, self.capacity), f"{where}: in_ready low with {count} held"
        if count >= self.capacity:
            assert not in_ready, f"{where}: in_ready high on a full FIFO"
        pushed = push and in_ready
        popped = pop and bool(dut.out_valid.value)
        if popped:
            assert self.expected, f"{where}: pop from an empty FIFO"
            want = self.expected.popleft()
            assert dut.out_data.value.is_resolvable, f"{where}: out_data {dut.out_data.value}"
            got = int(dut.out_data.value)
            assert got == want, f"{where}: out_data {got:#x}, expected {want:#x}"
            self.pops += 1
        if pushed:
            self.expected.append(value)
            self.pushes += 1
        if pushed and popped:
            self.both.add(count)
        self.most = max(self.most, len(self.expected))
        await FallingEdge(dut.clk)
        self.cycle += 1
        return pushed, popped

    async def settle(self):
        """Let the head read ahead until it holds all it can."""
        for _ in range(4):
            await self.step(False, False)

    async def fill(self, entries):
        while len(self.expected) < entries:
            await self.step(True, False)


@cocotb.test()
async def fill_and_drain(dut):
    """Fill the FIFO to its capacity, check it refuses more, then drain it in order"""
    bench = Bench(dut, seed=11)
    await bench.start()
    await bench.fill(bench.capacity)
    await bench.settle()
    assert len(bench.expected) == bench.capacity
    for _ in range(5):
        pushed, _ = await bench.step(True, False)
        assert not pushed, "a full FIFO took an entry"
    while bench.expected:
        await bench.step(False, True)
    await bench.settle()
    assert not dut.out_valid.value and int(dut.count.value) == 0
    dut._log.info("capacity %d (RAM %d, head %d), bypass %d", bench.capacity, bench.depth, HEAD_DEPTH,
                  bench.bypass)
    assert bench.most == bench.capacity


@cocotb.test()
async def push_and_pop_at_every_occupancy(dut):
    """From each settled occupancy, push and pop in the same cycle, then drain and compare"""
    bench = Bench(dut, seed=12)
    await bench.start()
    for occupancy in range(bench.capacity + 1):
        await bench.reset()
        await bench.fill(occupancy)
        await bench.settle()
        pushed, popped = await bench.step(True, True)
        assert popped == (occupancy > 0), f"occupancy {occupancy}: pop {popped}"
        assert pushed == (occupancy < bench.capacity), f"occupancy {occupancy}: push {pushed}"
        # Keep pushing and popping together for a while; the count must hold
        held = len(bench.expected)
        for _ in range(6):
            await bench.step(True, True)
            assert len(bench.expected) >= held - 1
        while bench.expected:
            await bench.step(False, True)
    missing = [n for n in range(1, bench.capacity) if n not in bench.both]
    assert not missing, f"no push and pop together at occupancies {missing}"


@cocotb.test()
async def push_and_pop_while_filling(dut):
    """Push and pop together in the cycles straight after each push, before the head reads ahead"""
    bench = Bench(dut, seed=13)
    await bench.start()
    for occupancy in range(bench.capacity):
        for gap in range(4):
            await bench.reset()
            await bench.fill(occupancy)
            for _ in range(gap):
                await bench.step(False, False)
            for _ in range(4):
                await bench.step(True, True)
            while bench.expected:
                await bench.step(False, True)


@cocotb.test()
async def full_throughput(dut):
    """With pushes every cycle and the consumer always ready, one entry leaves every cycle"""
    bench = Bench(dut, seed=14)
    await bench.start()
    latency = 1 if bench.bypass else 3
    occupancies = {0, 1, 2, 3, 4, bench.capacity // 2, bench.capacity - 1, bench.capacity}
    for occupancy in sorted(n for n in occupancies if n <= bench.capacity):
        await bench.reset()
        await bench.fill(occupancy)
        await bench.settle()
        gaps = 0
        for cycle in range(3 * bench.capacity + 20):
            _, popped = await bench.step(True, True)
            if cycle >= latency and not popped:
                gaps += 1
        assert gaps == 0, f"occupancy {occupancy}: {gaps} cycles without a pop"
        # Drain with the consumer always ready: one pop per cycle to the end
        start = bench.pops
        held = len(bench.expected)
        for _ in range(held):
            _, popped = await bench.step(False, True)
            assert popped, f"occupancy {occupancy}: the drain stalled with {len(bench.expected)} left"
        assert bench.pops - start == held


@cocotb.test()
async def bypass_latency(dut):
    """An entry pushed into an empty FIFO shows one cycle later with the bypass, three without"""
    bench = Bench(dut, seed=15)
    await bench.start()
    await bench.step(True, False)
    waited = 1
    while not dut.out_valid.value:
        await bench.step(False, False)
        waited += 1
        assert waited < 10
    assert waited == (1 if bench.bypass else 3), f"first entry after {waited} cycles"
    await bench.step(False, True)


@cocotb.test()
async def random_traffic(dut):
    """Random valid and ready at several rates against the queue"""
    bench = Bench(dut, seed=16)
    await bench.start()
    rates = [(0.9, 0.3), (0.5, 0.5), (0.3, 0.9), (1.0, 1.0), (0.95, 0.9), (0.7, 0.1), (0.1, 0.7)]
    for in_rate, out_rate in rates * 2:
        for _ in range(400):
            await bench.step(bench.rng.random() < in_rate, bench.rng.random() < out_rate)
    dut._log.info("%d pushes, %d pops, at most %d held, pushes and pops together at %d occupancies",
                  bench.pushes, bench.pops, bench.most, len(bench.both))
    assert bench.most == bench.capacity
    assert bench.pops > 2000


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of traffic, then push and pop in the first cycle after it"""
    bench = Bench(dut, seed=17)
    await bench.start()
    for trial in range(24):
        # Traffic of a random length, so that the reset meets RAM reads in flight and a full FIFO
        in_rate = bench.rng.choice([0.5, 0.9, 1.0])
        for _ in range(bench.rng.randrange(1, 3 * bench.capacity)):
            await bench.step(bench.rng.random() < in_rate, bench.rng.random() < 0.4)
        await bench.reset(cycles=1 + trial % 2, in_valid=True, out_ready=True)
        # First cycle after the reset: the step checks the FIFO is empty, nothing is popped and the
        # push is taken
        pushed, popped = await bench.step(True, True)
        assert pushed and not popped, f"trial {trial}: first cycle push {pushed} pop {popped}"
        for _ in range(3 * bench.capacity):
            await bench.step(bench.rng.random() < 0.6, bench.rng.random() < 0.6)
        while bench.expected:
            await bench.step(False, True)
