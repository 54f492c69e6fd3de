# Register write guards

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from sqbmodel import gen  # noqa: E402
from sqbmodel.packer import CONV_BIN, CONV_PLANE8, SCORE, Layer  # noqa: E402

from sqbtb import (  # noqa: E402
    CAND_BASE, EVQ_BASE, FRAME_BASE, JOB_BASE, WT_BASE, DescFault, Descriptor, ErrorSource, EventType, Resp, Testbench,
    expect_event,
)
from sqbtb.builds import model_build  # noqa: E402
from sqbtb.network import Runner, bits_for, run_jobs  # noqa: E402

# Places that no legal ring or queue reaches
JOB_BASE_MOVED = JOB_BASE + 0x4000
EVQ_BASE_MOVED = EVQ_BASE + 0x4000


async def bring_up(dut, seed, layers=None, **options):
    """Start the block from reset and load a one-layer binary network."""
    tb = Testbench(dut, seed=seed)
    await tb.start(watchdog=600_000, **options)
    runner = Runner(tb, model_build(), cand_thresh=options.get("cand_thresh", 0))
    rng = np.random.default_rng(seed)
    layers = layers or [Layer(CONV_BIN, k=3, cin=32, cout=64)]
    await runner.program(gen.chain(rng, runner.build, layers, bias_range=(100, 200)))
    return tb, runner, rng


async def legal_jobs(tb, runner, rng, count=1, width=9, height=7):
    """Run jobs that break no rule and check each against the model."""
    jobs = [(runner.descriptor(width, height), bits_for(rng, runner.network, width, height))
            for _ in range(count)]
    results = await run_jobs(tb, runner, jobs)
    tb.log.info("%d legal jobs ran to the model's events", len(results))
    return results


async def expect_kept(tb, name, values, kept):
    """Write each value, expect SLVERR and the register unchanged."""
    for value in values:
        held = await tb.regs.write_refused(name, value)
        assert held == kept, f"{name} reads 0x{held:x} after a refused 0x{value:x}, expected 0x{kept:x}"
    tb.log.info("%s refused %s and kept 0x%x", name, [hex(v) for v in values], kept)


async def wait_busy(tb, limit=20000):
    waited = 0
    while not (await tb.regs.status())["BUSY"]:
        await tb.cycles(8)
        waited += 8
        assert waited < limit, "the job never started"


async def disable_and_drain(tb):
    await tb.regs.control(enable=0)
    await tb.wait_idle()


@cocotb.test()
async def job_prod_past_size(dut):
    """A producer index at or past JOB_SIZE is refused, and no slot outside the ring is read."""
    tb, runner, rng = await bring_up(dut, seed=81, job_ring=8)
    await legal_jobs(tb, runner, rng, count=2)

    tb.log.info("writing producer indices outside the ring of %d", tb.jobs.size)
    await expect_kept(tb, "JOB_PROD", (8, 9, 0x80, 0xFF, 0x108), tb.jobs.producer)
    await tb.cycles(500)
    assert await tb.regs.read("JOB_FETCH") == tb.jobs.producer, "the block fetched past the index"
    outside = tb.dram.reads_in(tb.jobs.slot_address(tb.jobs.size), tb.jobs.slot_address(256))
    assert not outside, f"descriptor reads outside the ring: {[hex(b.address) for b in outside]}"
    assert tb.events.peek().valid == 0, "a refused index started a job"

    tb.log.info("posting the next legal job")
    await legal_jobs(tb, runner, rng)


@cocotb.test()
async def ring_size_out_of_range(dut):
    """JOB_SIZE of 0, 1, above 256 or not above the ring indices is refused."""
    tb, runner, rng = await bring_up(dut, seed=82, job_ring=8)
    await legal_jobs(tb, runner, rng, count=3)
    await disable_and_drain(tb)
    assert await tb.regs.read("JOB_PROD") == 3

    tb.log.info("writing ring sizes that the block must refuse")
    await expect_kept(tb, "JOB_SIZE", (0, 1, 257, 0x1FF, 2, 3, 0x10003), tb.jobs.size)

    tb.log.info("growing the ring past the indices is accepted")
    tb.jobs.size = 16
    await tb.regs.write("JOB_SIZE", tb.jobs.size)
    assert await tb.regs.read("JOB_SIZE") == tb.jobs.size
    await tb.regs.control(enable=1)
    await legal_jobs(tb, runner, rng, count=6)
    assert await tb.regs.read("JOB_CONS") == 9, "the grown ring did not run past slot 7"


@cocotb.test()
async def event_queue_size_out_of_range(dut):
    """EVQ_SIZE of 0, 1, above 4,096 or not above EVQ_PROD is refused."""
    tb, runner, rng = await bring_up(dut, seed=83, event_queue=8)
    await legal_jobs(tb, runner, rng, count=3)
    await disable_and_drain(tb)
    assert await tb.regs.read("EVQ_PROD") == 3

    tb.log.info("writing queue sizes that the block must refuse")
    await expect_kept(tb, "EVQ_SIZE", (0, 1, 4097, 0x1FFF, 2, 3, 0x20002), tb.events.size)

    tb.log.info("posting the next legal jobs")
    await tb.regs.control(enable=1)
    await legal_jobs(tb, runner, rng, count=6)
    assert await tb.regs.read("EVQ_PROD") == 1, "the queue did not wrap at its eighth slot"
    outside = tb.dram.writes_in(EVQ_BASE + 4 * tb.events.size, EVQ_BASE + 0x4000)
    assert not outside, f"event writes outside the queue: {[hex(b.address) for b in outside]}"


@cocotb.test()
async def retry_zero(dut):
    """RETRY of 0 is refused, and a full queue is still read again after the kept RETRY."""
    tb, runner, rng = await bring_up(dut, seed=84, event_queue=2, retry=200)
    await expect_kept(tb, "RETRY", (0, 0xFFFF0000), 200)

    tb.log.info("filling the queue so that the writer retries")
    for slot in range(2):
        tb.dram.set_word(tb.events.slot_address(slot), 1 << 31)
    await tb.jobs.post(Descriptor(width=0, height=8))
    await tb.cycles(1500)
    assert (await tb.regs.status())["EVQ_OVERFLOW"] == 1, "the writer does not wait on the full queue"
    starts = [b.cycle for b in tb.dram.reads_in(EVQ_BASE, EVQ_BASE + 16)]
    gaps = [later - earlier for earlier, later in zip(starts, starts[1:])]
    tb.log.info("slot reads at %s, gaps %s", starts, gaps)
    assert len(gaps) >= 2, "the slot was not read again"
    assert min(gaps) > 200, f"slot reads {min(gaps)} cycles apart with RETRY 200"

    tb.log.info("freeing the slots")
    for slot in range(2):
        tb.dram.set_word(tb.events.slot_address(slot), 0)
    (entry,) = await tb.events.wait(1)
    want = expect_event(1 << 31, EventType.JOB_ERROR, 0, source=ErrorSource.DESC_CHECK,
                        fault=DescFault.WIDTH)
    assert entry.raw & 0xBFFFFFFF == want, f"{entry}, expected 0x{want:08x}"
    await legal_jobs(tb, runner, rng)


@cocotb.test()
async def weights_and_threshold_while_busy(dut):
    """WT_BASE and CAND_THRESH written while BUSY is set are refused, and the job is unchanged."""
    layers = [Layer(CONV_BIN, k=3, cin=32, cout=64), Layer(SCORE, k=1, cout=3, cand=1)]
    tb, runner, rng = await bring_up(dut, seed=85, layers=layers, cand_thresh=150)
    width, height = 16, 12
    job = await runner.submit(runner.descriptor(width, height),
                              bits_for(rng, runner.network, width, height))
    await wait_busy(tb)

    tb.log.info("writing WT_BASE and CAND_THRESH while the job runs")
    await expect_kept(tb, "WT_BASE", (WT_BASE + 0x10000, 0), WT_BASE)
    await expect_kept(tb, "CAND_THRESH", (0x7FFF, 0x8000), 150)
    assert (await tb.regs.status())["BUSY"], "the job ended before the writes were checked"
    errors = await runner.finish(job)
    assert not errors, "; ".join(errors)
    assert job.result.candidates, "the case makes no candidates, so CAND_THRESH is not checked"

    tb.log.info("the same writes are accepted between jobs")
    await disable_and_drain(tb)
    await tb.regs.write("CAND_THRESH", 120)
    await tb.regs.write("WT_BASE", WT_BASE)
    assert await tb.regs.read("CAND_THRESH") == 120
    runner.cand_thresh = 120
    await tb.regs.control(enable=1)
    await legal_jobs(tb, runner, rng, width=width, height=height)


@cocotb.test()
async def ring_moved_outside_rule(dut):
    """JOB_BASE and JOB_SIZE are refused while enabled, busy or with jobs posted."""
    tb, runner, rng = await bring_up(dut, seed=86, job_ring=8)
    await legal_jobs(tb, runner, rng)

    tb.log.info("enabled and idle")
    await expect_kept(tb, "JOB_BASE", (JOB_BASE_MOVED,), JOB_BASE)
    await expect_kept(tb, "JOB_SIZE", (16,), 8)

    tb.log.info("busy with ENABLE cleared")
    width, height = 16, 12
    job = await runner.submit(runner.descriptor(width, height),
                              bits_for(rng, runner.network, width, height))
    await wait_busy(tb)
    await tb.regs.control(enable=0)
    await expect_kept(tb, "JOB_BASE", (JOB_BASE_MOVED,), JOB_BASE)
    await expect_kept(tb, "JOB_SIZE", (16,), 8)
    assert (await tb.regs.status())["BUSY"], "the job ended before the writes were checked"
    errors = await runner.finish(job)
    assert not errors, "; ".join(errors)

    tb.log.info("disabled and idle with a job posted")
    await tb.wait_idle()
    job = await runner.submit(runner.descriptor(width, height),
                              bits_for(rng, runner.network, width, height))
    await expect_kept(tb, "JOB_BASE", (JOB_BASE_MOVED,), JOB_BASE)
    await expect_kept(tb, "JOB_SIZE", (16,), 8)
    await tb.regs.control(enable=1)
    errors = await runner.finish(job)
    assert not errors, "; ".join(errors)

    tb.log.info("disabled, idle and empty, the ring moves")
    await disable_and_drain(tb)
    tb.jobs.base = JOB_BASE_MOVED
    await tb.regs.write("JOB_BASE", JOB_BASE_MOVED)
    assert await tb.regs.read("JOB_BASE") == JOB_BASE_MOVED
    await tb.regs.control(enable=1)
    await legal_jobs(tb, runner, rng)
    moved = tb.jobs.slot_address(tb.jobs.producer - 1)
    assert tb.dram.reads_in(moved, moved + 32), "the last job was not read from the moved ring"


@cocotb.test()
async def event_queue_moved_outside_rule(dut):
    """EVQ_BASE and EVQ_SIZE are refused while enabled, busy or with an event still in the block."""
    tb, runner, rng = await bring_up(dut, seed=87, event_queue=8)
    await legal_jobs(tb, runner, rng, count=3)

    tb.log.info("enabled and idle")
    await expect_kept(tb, "EVQ_BASE", (EVQ_BASE_MOVED,), EVQ_BASE)
    await expect_kept(tb, "EVQ_SIZE", (16,), 8)

    tb.log.info("busy with ENABLE cleared")
    width, height = 16, 12
    job = await runner.submit(runner.descriptor(width, height),
                              bits_for(rng, runner.network, width, height))
    await wait_busy(tb)
    await tb.regs.control(enable=0)
    await expect_kept(tb, "EVQ_BASE", (EVQ_BASE_MOVED,), EVQ_BASE)
    await expect_kept(tb, "EVQ_SIZE", (16,), 8)
    assert (await tb.regs.status())["BUSY"], "the job ended before the writes were checked"
    errors = await runner.finish(job)
    assert not errors, "; ".join(errors)

    tb.log.info("disabled and idle with an event waiting on a valid slot")
    await tb.wait_idle()
    full = tb.events.slot_address(tb.events.head)
    tb.dram.set_word(full, 1 << 31)
    await tb.regs.control(enable=1)
    await tb.jobs.post(Descriptor(width=0, height=8))
    await tb.cycles(1500)
    await disable_and_drain(tb)
    assert (await tb.regs.status())["EVQ_OVERFLOW"] == 1, "no event waits on the valid slot"
    await expect_kept(tb, "EVQ_BASE", (EVQ_BASE_MOVED,), EVQ_BASE)
    await expect_kept(tb, "EVQ_SIZE", (16,), 8)
    tb.dram.set_word(full, 0)
    (entry,) = await tb.events.wait(1)
    want = expect_event(1 << 31, EventType.JOB_ERROR, tb.jobs.producer - 1,
                        source=ErrorSource.DESC_CHECK, fault=DescFault.WIDTH)
    assert entry.raw & 0xBFFFFFFF == want, f"{entry}, expected 0x{want:08x}"

    tb.log.info("stopped after an event write error, a smaller queue is accepted")
    assert await tb.regs.read("EVQ_PROD") == 5
    await tb.regs.control(enable=1)
    rule = tb.dram.inject(EVQ_BASE, EVQ_BASE + 4 * tb.events.size, Resp.SLVERR, reads=False,
                          writes=True, count=1)
    job = await runner.submit(runner.descriptor(width, height),
                              bits_for(rng, runner.network, width, height))
    for _ in range(2000):
        if (await tb.regs.status())["EVQ_STOPPED"]:
            break
        await tb.cycles(16)
    assert rule.hits == 1 and (await tb.regs.status())["EVQ_STOPPED"], "the writer did not stop"
    tb.events.base, tb.events.size = EVQ_BASE_MOVED, 2
    await tb.events.setup()
    assert await tb.regs.read("EVQ_SIZE") == 2 and await tb.regs.read("EVQ_BASE") == EVQ_BASE_MOVED
    await tb.regs.control(enable=1, EVQ_RESTART=1)
    errors = await runner.finish(job)
    assert not errors, "; ".join(errors)
    await legal_jobs(tb, runner, rng, count=3)
    outside = tb.dram.writes_in(EVQ_BASE_MOVED + 8, EVQ_BASE_MOVED + 0x4000)
    assert not outside, f"event writes outside the moved queue: {[hex(b.address) for b in outside]}"


@cocotb.test()
async def enable_without_queue_sizes(dut):
    """ENABLE is refused while JOB_SIZE or EVQ_SIZE is below 2, and a legal setup then runs a job."""
    tb = Testbench(dut, seed=88)
    tb.watchdog(600_000)
    await tb.reset()

    tb.log.info("setting ENABLE with both sizes at their reset value of 0")
    await expect_kept(tb, "CTRL", (0x1, 0x3, 0x5, 0xFFFFFFF7), 0)
    assert not (await tb.regs.status())["BUSY"], "a refused ENABLE started a job"

    tb.log.info("a ring of 8 slots and an event queue of size 1 or 0")
    tb.jobs.size = 8
    await tb.jobs.setup()
    await expect_kept(tb, "EVQ_SIZE", (1,), 0)
    await expect_kept(tb, "CTRL", (0x1, 0x3), 0)

    tb.log.info("an event queue of 8 slots and no ring")
    await tb.regs.control(SOFT_RESET=1)
    while (await tb.regs.status())["SOFT_RESET"]:
        await tb.cycles(8)
    assert await tb.regs.read("JOB_SIZE") == 0, "the soft reset kept JOB_SIZE"
    tb.events.size = 8
    await tb.events.setup()
    await expect_kept(tb, "CTRL", (0x1, 0x3), 0)
    assert not tb.dram.reads and not tb.dram.writes, "the block reached memory while disabled"

    tb.log.info("clearing ENABLE and the pulses without it are accepted")
    await tb.regs.control(enable=0)
    await tb.regs.control(enable=0, ABORT=1)
    assert await tb.regs.read("CTRL") == 0

    tb.log.info("a legal setup, then one job to its event")
    await tb.configure()
    await tb.regs.control(enable=1)
    assert await tb.regs.read("CTRL") == 1
    runner = Runner(tb, model_build())
    rng = np.random.default_rng(88)
    await runner.program(gen.chain(rng, runner.build, [Layer(CONV_BIN, k=3, cin=32, cout=64)],
                                   bias_range=(100, 200)))
    await legal_jobs(tb, runner, rng)
    assert await tb.regs.read("EVQ_PROD") == 1, "the job's event is not in slot 0"


@cocotb.test()
async def job_prod_overfill(dut):
    """A producer write past the free slots is refused, and every posted job then runs once."""
    layers = [Layer(CONV_PLANE8, k=3, cout=32), Layer(SCORE, k=1, cout=3, cand=1)]
    tb, runner, rng = await bring_up(dut, seed=89, layers=layers, job_ring=8, cand_thresh=100)
    width, height = 9, 7

    # Post a full ring while disabled, each job with its own frame and candidate buffer
    await tb.regs.control(enable=0)
    jobs = []
    for number in range(tb.jobs.size - 1):
        desc = runner.descriptor(width, height, frame_base=FRAME_BASE + 0x1000 * number,
                                 cand_base=CAND_BASE + 0x1000 * number)
        jobs.append(await runner.submit(desc, gen.random_frame(rng, height, width)))
    full = tb.jobs.producer
    assert full == tb.jobs.size - 1 and await tb.regs.read("JOB_PROD") == full
    tb.log.info("ring of %d holds %d jobs, JOB_CONS %d", tb.jobs.size, len(jobs),
                await tb.regs.read("JOB_CONS"))

    # Write one more job, then other indices that post too many or step back
    tb.jobs.place(Descriptor(width=width, height=height), full)
    await expect_kept(tb, "JOB_PROD", (0, 3, 6, 0x100), full)
    await tb.regs.write("JOB_PROD", full)
    assert await tb.regs.read("JOB_PROD") == full, "a write of the same index was not kept"
    assert await tb.regs.read("JOB_FETCH") == 0, "the block fetched while disabled"

    # Drain the ring and check each job against the model
    tb.log.info("enabling and draining the ring")
    await tb.regs.control(enable=1)
    failures = []
    for job in jobs:
        errors = await runner.finish(job, check_maps=job is jobs[-1])
        failures += [f"job {job.index}: {text}" for text in errors]
    assert not failures, "; ".join(failures)
    await tb.cycles(2000)
    assert tb.events.take() is None, "an event beyond the posted jobs was written"
    assert await tb.regs.read("JOB_CONS") == full and await tb.regs.read("JOB_FETCH") == full
    for slot in range(tb.jobs.size):
        start = tb.jobs.slot_address(slot)
        reads = len(tb.dram.reads_in(start, start + 32))
        assert reads == (slot < full), f"slot {slot} descriptor read {reads} times"
    tb.check_axi()
    assert not tb.events.overwrites, "an event was written over a valid slot"

    tb.log.info("the freed slots take the next jobs")
    await run_jobs(tb, runner, [(runner.descriptor(width, height), gen.random_frame(rng, height, width))
                                for _ in range(2)])
    assert await tb.regs.read("JOB_CONS") == 1, "the ring did not wrap past slot 7"
