# Register writes split around a soft reset

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import ReadOnly, RisingEdge  # noqa: E402

from sqbmodel import gen  # noqa: E402
from sqbmodel.packer import CONV_BIN, CONV_PLANE8, Layer  # noqa: E402

from sqbtb import Resp, Testbench  # noqa: E402
from sqbtb import regs  # noqa: E402
from sqbtb.builds import model_build  # noqa: E402
from sqbtb.host import PinRegisters  # noqa: E402
from sqbtb.network import Runner, run_jobs  # noqa: E402

CTRL = regs.REGISTERS["CTRL"]
INT_ENABLE = regs.REGISTERS["INT_ENABLE"]
SOFT_RESET = regs.make_value("CTRL", SOFT_RESET=1)
ENABLE_SOFT_RESET = regs.make_value("CTRL", ENABLE=1, SOFT_RESET=1)
WRITTEN = 0xD
PULSE_CYCLES = 4

# Registers, other than the one under test, that a soft reset returns to 0
CLEARED = ("CTRL", "INT_STATUS", "JOB_BASE", "JOB_SIZE", "JOB_PROD", "JOB_CONS", "JOB_FETCH",
           "EVQ_BASE", "EVQ_SIZE", "EVQ_PROD", "WT_BASE", "LAST_ERROR")

# Gaps in cycles between the two halves of a write
GAPS = (1, 2, 4, 16)

# Offsets of the first half from the first cycle of the pulse, for the running job
OFFSETS = (-4, -3, -2, -1, 0, 1)
RUNNING_GAPS = (1, 2, 5)

LAYERS = [Layer(CONV_PLANE8, k=3, s=1, cout=32), Layer(CONV_BIN, k=3, cout=32)]
RUNNING_SIZE = (24, 12)
NEXT_SIZE = (11, 7)
SOFT_RESET_AFTER = 700


class PulseWatch:
    """Cycles in which the host's soft reset pulse is asserted, counted as the register driver
    counts its handshakes (the clock edge that ends the cycle)."""

    def __init__(self, tb):
        self.tb = tb
        self.cycles = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        pulse = self.tb.dut.u_host.soft_reset
        while True:
            await RisingEdge(self.tb.dut.clk)
            await ReadOnly()
            if str(pulse.value) == "1":
                self.cycles.append(self.tb.regs.cycle + 1)

    def stop(self):
        self.task.cancel()

    def pulse(self):
        assert self.cycles, "no soft reset pulse was seen"
        first, last = self.cycles[0], self.cycles[-1]
        assert self.cycles == list(range(first, last + 1)), f"the pulse is not one run: {self.cycles}"
        assert len(self.cycles) == PULSE_CYCLES, f"the pulse lasted {len(self.cycles)} cycles"
        return first, last


def expected_value(tb, watch, halves, response):
    """What the register must hold after the soft reset: its reset value if the write completed
    before the pulse, the written value if the write was taken after it."""
    first, last = watch.pulse()
    taken = [cycle for _, cycle in tb.regs.handshakes if first <= cycle <= last]
    assert not taken, f"register port handshakes at {taken} during the pulse {first}..{last}"
    start = min(halves)
    tb.log.info("write taken at %s, answered at %d, pulse %d..%d", halves, response, first, last)
    if response < first:
        return 0
    assert start > last, f"the pulse {first}..{last} came while the write taken at {start} was in progress"

    # Check that a half waiting through the pulse was taken in the cycle after it
    for channel, taken in zip(("aw", "w"), halves):
        if tb.regs.offers[channel] <= last:
            assert taken == last + 1, \
                f"{channel} offered at {tb.regs.offers[channel]} was taken at {taken}, not after the pulse"
    return WRITTEN


async def wait_soft_reset_done(tb, limit=20000):
    waited = 0
    while (await tb.regs.status())["SOFT_RESET"]:
        await tb.cycles(8)
        waited += 8
        assert waited < limit, f"STATUS.SOFT_RESET still set after {limit} cycles"


async def check_after_soft_reset(tb, runner, network, entry, want):
    status = await tb.regs.status()
    assert not any(status.values()), f"status after the soft reset: {status}"
    held = await tb.regs.read("INT_ENABLE")
    assert held == want, f"INT_ENABLE holds 0x{held:x} after the soft reset, expected 0x{want:x}"
    for name in CLEARED:
        assert await tb.regs.read(name) == 0, f"{name} not reset by the soft reset"
    assert await tb.regs.read_entry(network.base) == entry, "the opcode table lost its contents"
    assert tb.events.peek().valid == 0, f"an event was written: {tb.events.peek()}"


async def next_job(tb, runner, rng, network):
    """Reprogram the registers as after any soft reset and check one job against the model."""
    await runner.restart()
    width, height = NEXT_SIZE
    await run_jobs(tb, runner, [(runner.descriptor(width, height), gen.random_frame(rng, height, width))])


def make_testbench(dut, seed):
    tb = Testbench(dut, seed=seed, read_latency=1, r_stall=0.0, b_stall=0.0, axil=False)
    tb.regs = PinRegisters(dut)
    return tb


@cocotb.test()
@cocotb.parametrize(order=["address_first", "data_first"])
async def split_write_after_soft_reset(dut, order):
    """On an idle block, a write whose first half is offered in the cycle after the soft reset's
    response and whose other half follows some cycles later completes, and the soft reset ends."""
    tb = make_testbench(dut, seed=101)
    await tb.start(watchdog=400_000)
    runner = Runner(tb, model_build())
    rng = np.random.default_rng(101)
    network = gen.chain(rng, runner.build, LAYERS)
    await runner.program(network)
    entry = await tb.regs.read_entry(network.base)

    for gap in GAPS:
        tb.log.info("soft reset, then INT_ENABLE with the %s, the other half %d cycles later",
                    order.replace("_", " "), gap)
        watch = PulseWatch(tb)
        resp, *_, done = await tb.regs.write_split(CTRL, SOFT_RESET)
        assert resp == Resp.OKAY, f"the soft reset write answered {Resp(resp).name}"

        # Offer the first half in the next cycle
        delays = (0, gap) if order == "address_first" else (gap, 0)
        resp, address_cycle, data_cycle, response = await tb.regs.write_split(INT_ENABLE, WRITTEN, *delays)
        assert resp == Resp.OKAY, f"INT_ENABLE answered {Resp(resp).name}"
        await wait_soft_reset_done(tb)
        watch.stop()
        tb.log.info("soft reset answered at %d", done)
        want = expected_value(tb, watch, (address_cycle, data_cycle), response)
        await check_after_soft_reset(tb, runner, network, entry, want)
        await next_job(tb, runner, rng, network)


class Replay:
    """One running job torn down by a soft reset, replayed from rst_n without memory stalls, so
    that every replay runs the same cycles up to the write under test."""

    def __init__(self, dut, seed):
        self.tb = make_testbench(dut, seed)
        self.seed = seed
        self.reference = None

    async def run(self, offset=None, gap=1, order="address_first"):
        tb = self.tb
        await RisingEdge(tb.dut.clk)
        origin = tb.regs.cycle
        await tb.start(watchdog=400_000)
        runner = Runner(tb, model_build())
        rng = np.random.default_rng(self.seed)
        network = gen.chain(rng, runner.build, LAYERS)
        await runner.program(network)
        entry = await tb.regs.read_entry(network.base)
        width, height = RUNNING_SIZE
        await runner.submit_abnormal(runner.descriptor(width, height), gen.random_frame(rng, height, width))
        await tb.cycles(SOFT_RESET_AFTER)
        assert tb.events.peek().valid == 0, "the job ended before the soft reset"

        # Soft reset the running job
        watch = PulseWatch(tb)
        resp, *_, done = await tb.regs.write_split(CTRL, ENABLE_SOFT_RESET)
        assert resp == Resp.OKAY, f"the soft reset write answered {Resp(resp).name}"
        done -= origin
        if offset is None:
            await wait_soft_reset_done(tb)
            watch.stop()
            first, _ = watch.pulse()
            self.reference = (done, first - origin)
            tb.log.info("reference: soft reset answered at %d, pulse from %d", *self.reference)
            await check_after_soft_reset(tb, runner, network, entry, 0)
            return None
        assert done == self.reference[0], f"the soft reset was answered at {done}, not {self.reference[0]}"

        # Offer the first half offset cycles from the reference pulse, the other gap cycles later
        lead = self.reference[1] + offset - done - 1
        assert lead >= 0, f"the first half at {offset:+d} would be due before the soft reset's response"
        delays = (lead, lead + gap) if order == "address_first" else (lead + gap, lead)
        resp, address_cycle, data_cycle, response = await tb.regs.write_split(INT_ENABLE, WRITTEN, *delays)
        assert resp == Resp.OKAY, f"INT_ENABLE answered {Resp(resp).name}"
        await wait_soft_reset_done(tb)
        watch.stop()
        want = expected_value(tb, watch, (address_cycle, data_cycle), response)
        straddles = min(address_cycle, data_cycle) - origin < self.reference[1] <= max(address_cycle, data_cycle) - origin
        await check_after_soft_reset(tb, runner, network, entry, want)
        await next_job(tb, runner, rng, network)
        return straddles


@cocotb.test()
@cocotb.parametrize(order=["address_first", "data_first"])
async def split_write_across_drain_end(dut, order):
    """During a running job, writes whose halves straddle the end of the soft reset's drain
    complete, the pulse follows, and the next job is correct."""
    replay = Replay(dut, seed=102)

    # Run the reference twice, because the first start after the clock starts ends a cycle later
    await replay.run()
    await replay.run()
    straddled = 0
    for offset in OFFSETS:
        for gap in RUNNING_GAPS:
            replay.tb.log.info("first half %+d cycles from the pulse, other half %d cycles later", offset, gap)
            straddled += await replay.run(offset, gap, order)
    replay.tb.log.info("%d of %d writes straddled the end of the drain", straddled,
                       len(OFFSETS) * len(RUNNING_GAPS))
    assert straddled, "no write straddled the end of the drain"
