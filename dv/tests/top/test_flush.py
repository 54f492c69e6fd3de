# Teardown while a destination write is stalled

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

from sqbmodel import gen  # noqa: E402
from sqbmodel.packer import CONV_BIN, CONV_PLANE8, Layer  # noqa: E402

from sqbtb import FRAME_BASE, ErrorSource, EventType, Resp, Testbench  # noqa: E402
from sqbtb import regs  # noqa: E402
from sqbtb.builds import model_build  # noqa: E402
from sqbtb.network import Runner, group_address, run_jobs  # noqa: E402

WIDTH, HEIGHT = 40, 30
NEXT_SIZE = (8, 4)
LAYERS = [Layer(CONV_PLANE8, k=3, s=1, cout=64), Layer(CONV_BIN, k=3, s=1, cin=64, cout=128)]
GROUPS = 4

# Cycles into layer 0's last channel group at which the abort, the soft reset and the held weight
# error land. Step every cycle over part of the fetch of layer 1's first weight group, because the
# teardown meets a stalled destination write at only a few of those cycles.
SWEEP = range(64, 88)
BURST_BYTES = 256
READ_LATENCY = 1


async def setup(dut, seed):
    tb = Testbench(dut, seed=seed, read_latency=READ_LATENCY, r_stall=0.0, b_stall=0.0)
    await tb.start(watchdog=4_000_000)
    runner = Runner(tb, model_build())
    rng = np.random.default_rng(seed)
    network = gen.chain(rng, runner.build, LAYERS)
    await runner.program(network)
    frame = gen.random_frame(rng, HEIGHT, WIDTH)
    return tb, runner, rng, network, frame


async def measure_last_group(tb, runner, frame):
    """Find the cycles, from the JOB_PROD write, over which layer 0 runs its last channel group.
    Layer 0 starts with its first luma read, its duration is PERF_LAYER[0], and its channel
    groups take equal times. The job is aborted once layer 0 has completed. The read log keeps the
    job's bursts, and the cycle of the JOB_PROD write is returned to place them."""
    tb.dram.reads.clear()
    job = await runner.submit_abnormal(runner.descriptor(WIDTH, HEIGHT), frame)
    posted = tb.dram.cycle
    while await tb.regs.read("PERF_LAYERS") == 0:
        await tb.cycles(64)
    await tb.regs.abort()
    await runner.finish_abnormal(job, EventType.ABORTED)
    duration = await tb.regs.read_addr(regs.PERF_LAYER_BASE)
    first = tb.dram.reads_in(FRAME_BASE, FRAME_BASE + WIDTH * HEIGHT)[0].cycle - posted
    length = duration // GROUPS
    start = first + duration - length
    tb.log.info("layer 0 runs from %d to %d cycles after JOB_PROD, its last group from %d",
                first, first + duration, start)
    return start, length, posted


async def next_job(tb, runner, rng):
    width, height = NEXT_SIZE
    await run_jobs(tb, runner, [(runner.descriptor(width, height), gen.random_frame(rng, height, width))])


async def wait_halted(tb):
    waited = 0
    while not (await tb.regs.status())["HALTED"]:
        await tb.cycles(8)
        waited += 8
        assert waited < 20000, "the block did not halt after the weight read error"


async def weight_error_job(tb, runner, frame, rule):
    """Run one job into the weight read error of rule, and return the failing burst and the cycle
    of the job's post."""
    tb.dram.reads.clear()
    job = await runner.submit_abnormal(runner.descriptor(WIDTH, HEIGHT), frame)
    posted = tb.dram.cycle
    await runner.finish_abnormal(job, EventType.JOB_ERROR, source=ErrorSource.WEIGHT_READ,
                                 resp=Resp.SLVERR)
    assert rule.hits == 1, f"the error range was hit {rule.hits} times"
    (failed,) = [burst for burst in tb.dram.reads if burst.resp != Resp.OKAY]
    return failed, posted


async def clear_halt(tb, runner, rng):
    """Clear the halt that a weight read error left, and run the next job."""
    tb.dram.clear_errors()
    await wait_halted(tb)
    await tb.regs.abort()
    await next_job(tb, runner, rng)


@cocotb.test()
@cocotb.parametrize(request=["abort", "soft_reset"])
async def teardown_in_last_group(dut, request):
    """Abort or soft reset at points over the last channel group of a 64-channel plane layer that a
    3x3 binary layer follows: the job ends as the specification gives and the next job is correct."""
    tb, runner, rng, network, frame = await setup(dut, seed=111)
    start, length, _ = await measure_last_group(tb, runner, frame)
    for offset in SWEEP:
        delay = start + offset
        tb.log.info("%s %d cycles after JOB_PROD, %d into the last group", request, delay, offset)
        job = await runner.submit_abnormal(runner.descriptor(WIDTH, HEIGHT), frame)
        await tb.cycles(delay)
        assert tb.events.peek().valid == 0, "the job ended before the request"
        if request == "abort":
            await tb.regs.abort()
            await runner.finish_abnormal(job, EventType.ABORTED)
            assert (await tb.regs.status())["HALTED"] == 0, "the abort left the block halted"
        else:
            await tb.regs.control(enable=1, SOFT_RESET=1)
            waited = 0
            while (await tb.regs.status())["SOFT_RESET"]:
                await tb.cycles(8)
                waited += 8
                assert waited < 20000, "STATUS.SOFT_RESET still set"
            assert await tb.regs.read("JOB_BASE") == 0, "the soft reset kept JOB_BASE"
            assert tb.events.peek().valid == 0, f"the torn-down job wrote an event: {tb.events.peek()}"
            await runner.restart()
        await next_job(tb, runner, rng)
    tb.check_axi()


@cocotb.test()
async def weight_error_in_last_group(dut):
    """SLVERR on each burst of layer 1's first weight group, which is read during layer 0's last
    channel group: a job-error event, a halt, and a correct job after the halt is cleared."""
    tb, runner, rng, network, frame = await setup(dut, seed=112)
    start, length, _ = await measure_last_group(tb, runner, frame)
    low = group_address(runner.build, network, 1, 0)
    high = group_address(runner.build, network, 1, 1)
    bursts = len(tb.dram.reads_in(low, high))
    tb.log.info("layer 1 group 0 is read in %d bursts", bursts)
    assert bursts == -(-(high - low) // BURST_BYTES), "layer 1's first weight group was read in other bursts"

    for address in range(low, high, BURST_BYTES):
        tb.log.info("SLVERR on the weight burst at 0x%08x", address)
        rule = tb.dram.inject(address, address + 16, Resp.SLVERR, count=1)
        failed, posted = await weight_error_job(tb, runner, frame, rule)
        into = failed.cycle - posted - start
        tb.log.info("the failing burst was issued %d cycles into the last group", into)

        # Allow a margin before the group start, which comes from equal group times
        assert -length // 8 <= into < length, "the failing burst was not read during the last channel group"
        await clear_halt(tb, runner, rng)
    tb.check_axi()


@cocotb.test()
async def delayed_weight_error_in_last_group(dut):
    """SLVERR on the first burst of layer 1's first weight group, held back so that it arrives at
    each cycle of the abort sweep: a job-error event, a halt, and a correct job after the halt is
    cleared."""
    tb, runner, rng, network, frame = await setup(dut, seed=113)
    start, length, posted = await measure_last_group(tb, runner, frame)
    low = group_address(runner.build, network, 1, 0)
    high = group_address(runner.build, network, 1, 1)
    first = tb.dram.reads_in(low, low + BURST_BYTES)[0]
    issued = first.cycle - posted
    tb.log.info("layer 1 group 0 is first read %d cycles into the last group", issued - start)

    # Check that only layer 1's weights wait behind the held burst
    # The port uses one read ID, so every burst issued after the held one is answered after it. A
    # luma read among them would stall layer 0 and move the destination writes that the sweep aims at.
    held = [burst for burst in tb.dram.reads
            if first.cycle < burst.cycle <= posted + start + SWEEP[-1] and not low <= burst.address < high]
    assert not held, f"a read at 0x{held[0].address:08x} would wait behind the held burst"

    for offset in SWEEP:
        delay = start + offset - issued - READ_LATENCY
        tb.log.info("SLVERR on the weight burst at 0x%08x, held %d cycles to arrive %d into the last group",
                    low, delay, offset)
        rule = tb.dram.inject(low, low + 16, Resp.SLVERR, count=1, delay=delay)
        failed, posted = await weight_error_job(tb, runner, frame, rule)
        arrived = failed.answered - posted - start
        assert arrived == offset, f"the error arrived {arrived} cycles into the last group, not {offset}"
        await clear_halt(tb, runner, rng)
    tb.check_axi()
