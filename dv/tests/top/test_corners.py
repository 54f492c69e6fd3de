# Corner cases, design review cases and errors during compute

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402

import sqbmodel  # noqa: E402
from sqbmodel import gen, layout  # noqa: E402
from sqbmodel.packer import CONV_BIN, CONV_PLANE8, SCORE, Descriptor, Layer  # noqa: E402

from sqbtb import (  # noqa: E402
    CAND_BASE, FRAME_BASE, ErrorSource, EventType, Reject, Resp, Testbench, env_flag,
    expect_event,
)
from sqbtb.builds import model_build  # noqa: E402
from sqbtb.env import wait_read_error_beat  # noqa: E402
from sqbtb.network import Runner, bits_for, check_map, group_address, run_jobs  # noqa: E402


async def setup(dut, seed, watchdog=150_000, **options):
    tb = Testbench(dut, seed=seed)
    await tb.start(watchdog=watchdog, **options)
    return tb, Runner(tb, model_build(), cand_thresh=options.get("cand_thresh", 0))


# Maps at the bank limit, by scratchpad depth
BANK_FIT_MAPS = {4096: (160, 101), 1024: (80, 50)}


@cocotb.test()
async def negative_gamma_tie(dut):
    """Channels whose sum equals the threshold give 1 with flip set and with flip clear."""
    tb, runner = await setup(dut, seed=31)
    rng = np.random.default_rng(31)
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=3, cin=32, cout=32)])
    image = bits_for(rng, network, 6, 5)
    probe = sqbmodel.run_job(runner.build, network, Descriptor(width=6, height=5), image)
    sums = probe.layers[0].sums
    values = np.array([sums[c, c % 5, c % 6] for c in range(32)])
    flips = np.array([c % 2 for c in range(32)])
    network.thresholds[0] = (values, flips)
    await runner.program(network)
    (job,) = await run_jobs(tb, runner, [(runner.descriptor(6, 5), image)])
    flipped = [tie for tie in job.result.ties if tie.flip]
    tb.log.info("%d ties, %d with flip set", len(job.result.ties), len(flipped))
    assert flipped, "the case has no tie on a flipped channel"


@cocotb.test()
@cocotb.parametrize(case=[("bin", 3, 13, 9), ("bin", 5, 13, 7), ("bin", 1, 15, 5), ("plane", 5, 13, 7),
                          ("plane", 3, 21, 5)])
async def stride2_odd_width(dut, case):
    """Stride 2 on an odd width, with the border taps masked."""
    kind, k, width, height = case
    tb, runner = await setup(dut, seed=32 + k)
    rng = np.random.default_rng(320 + k + width)
    if kind == "bin":
        network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=k, s=2, cin=64, cout=32)])
        image = bits_for(rng, network, width, height)
    else:
        network = gen.chain(rng, runner.build, [Layer(CONV_PLANE8, k=k, s=2, cout=32)])
        image = gen.random_frame(rng, height, width)
    tb.log.info("%s k%d s2 on %dx%d", kind, k, width, height)
    await runner.program(network)
    await run_jobs(tb, runner, [(runner.descriptor(width, height), image)])


@cocotb.test()
async def k3_on_32_channels(dut):
    """A 3x3 kernel on 32 channels, nine words over two vectors, border pixels included."""
    tb, runner = await setup(dut, seed=33)
    rng = np.random.default_rng(33)
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=3, cin=32, cout=64),
                                            Layer(CONV_BIN, k=3, cout=32)])
    await runner.program(network)
    await run_jobs(tb, runner, [(runner.descriptor(9, 7), bits_for(rng, network, 9, 7)),
                                (runner.descriptor(1, 1), bits_for(rng, network, 1, 1)),
                                (runner.descriptor(2, 3), bits_for(rng, network, 2, 3))])


async def weight_error_job(tb, runner, rng, abort_in_teardown=False):
    """A 16-group layer whose group 6 weight read answers SLVERR."""
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=3, cin=64, cout=256)])
    await runner.program(network)
    low = group_address(runner.build, network, 0, 6)
    rule = tb.dram.inject(low, low + 16, Resp.SLVERR, count=1)
    image = bits_for(rng, network, 12, 8)
    job = await runner.submit_abnormal(runner.descriptor(12, 8), image)
    if abort_in_teardown:
        await wait_read_error_beat(tb.dut)
        tb.log.info("error beat accepted, writing abort")
        await tb.regs.abort()
    await runner.finish_abnormal(job, EventType.JOB_ERROR, source=ErrorSource.WEIGHT_READ,
                                 resp=Resp.SLVERR)
    assert rule.hits == 1
    return network, image


@cocotb.test()
async def weight_slverr_then_abort(dut):
    """SLVERR on a weight read mid-layer, then abort and the next job."""
    tb, runner = await setup(dut, seed=34)
    rng = np.random.default_rng(34)
    network, image = await weight_error_job(tb, runner, rng)
    await tb.cycles(200)
    status = await tb.regs.status()
    assert status["HALTED"] == 1 and status["BUSY"] == 0, f"status after the error: {status}"
    assert (await tb.regs.read("JOB_CONS")) == 1

    tb.log.info("the next job waits while halted")
    follow = runner.descriptor(12, 8)
    job = await runner.submit(follow, image)
    await tb.cycles(3000)
    assert tb.events.peek().valid == 0, "a job started while halted"
    tb.log.info("abort clears the halt and the job runs")
    await tb.regs.abort()
    errors = await runner.finish(job)
    assert not errors, "; ".join(errors)
    tb.check_axi()


@cocotb.test()
async def abort_in_error_teardown(dut):
    """An abort written during an AXI-error teardown is absorbed: one event, still halted."""
    tb, runner = await setup(dut, seed=35)
    rng = np.random.default_rng(35)
    network, image = await weight_error_job(tb, runner, rng, abort_in_teardown=True)
    await tb.cycles(2000)
    assert tb.events.peek().valid == 0, "a second event followed the error"
    status = await tb.regs.status()
    assert status["HALTED"] == 1, f"the absorbed abort cleared the halt: {status}"
    await tb.regs.abort()
    await tb.cycles(20)
    assert (await tb.regs.status())["HALTED"] == 0, "abort while halted did not clear it"
    await run_jobs(tb, runner, [(runner.descriptor(12, 8), image)])


async def wait_write_issued(dut, low, high, limit=1_000_000):
    """Wait for a write burst to an address in [low, high) to be issued."""
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if (str(dut.m_axi_awvalid.value) == "1" and str(dut.m_axi_awready.value) == "1"
                and low <= int(dut.m_axi_awaddr.value) < high):
            return
    raise AssertionError("no write was issued to the range")


async def wait_write_error_response(dut, limit=1_000_000):
    """Wait for a write response with an error to be accepted by the block."""
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if (str(dut.m_axi_bvalid.value) == "1" and str(dut.m_axi_bready.value) == "1"
                and int(dut.m_axi_bresp.value) != 0):
            return
    raise AssertionError("no error response was accepted")


async def next_job_after_halt(tb, runner, halted, desc, image):
    """Post the next job, check that a halt holds it, clear the halt and check the job."""
    job = await runner.submit(desc, image)
    if halted:
        await tb.cycles(3000)
        assert tb.events.peek().valid == 0, "a job started while halted"
        tb.log.info("abort clears the halt and the job runs")
        await tb.regs.abort()
    errors = await runner.finish(job)
    assert not errors, "; ".join(errors)


@cocotb.test()
@cocotb.parametrize(client=["weight", "luma", "candidate"])
async def error_in_abort_teardown(dut, client):
    """An AXI error that returns during an abort teardown gives one event, and the next job runs."""
    tb, runner = await setup(dut, seed=46, cand_thresh=-32768)
    rng = np.random.default_rng(46)
    if client == "candidate":
        network = score_network(rng, runner.build)
        width, height = 40, 24
        image = bits_for(rng, network, width, height)
        low = CAND_BASE + 64 * 20
        source = ErrorSource.CAND_WRITE
    elif client == "weight":
        network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=3, cin=64, cout=256)])
        width, height = 12, 8
        image = bits_for(rng, network, width, height)
        low = group_address(runner.build, network, 0, 6)
        source = ErrorSource.WEIGHT_READ
    else:
        network = gen.chain(rng, runner.build, [Layer(CONV_PLANE8, k=5, s=1, cout=64)])
        width, height = 40, 20
        image = gen.random_frame(rng, height, width)
        low = (FRAME_BASE + 10 * width) & ~0xF
        source = ErrorSource.LUMA_READ
    await runner.program(network)
    job_desc = runner.descriptor(width, height)
    if client == "candidate":
        # Slow the write responses so that the abort lands between the failing AW and its B
        rule = tb.dram.inject(low, low + 64, Resp.SLVERR, reads=False, writes=True, count=1)
        tb.dram.set_stalls(0.3, 0.95)
        job = await runner.submit_abnormal(job_desc, image)
        await wait_write_issued(dut, low, low + 64)
        beat = cocotb.start_soon(wait_write_error_response(dut))
    else:
        rule = tb.dram.inject(low, low + 16, Resp.SLVERR, count=1)
        job = await runner.submit_abnormal(job_desc, image)
        while rule.hits == 0:
            await tb.cycles(1)
        beat = cocotb.start_soon(wait_read_error_beat(dut))

    # Abort once the failing burst is issued, before its error response returns
    tb.log.info("%s burst with the error issued, writing abort", client)
    await tb.regs.abort()
    assert not beat.done(), "the error response arrived before the abort"

    (event,) = await tb.events.wait(1)
    assert beat.done(), "the error response was not taken during the teardown"
    tb.dram.set_stalls(0.3, 0.3)
    tb.log.info("teardown ended with %s", event)
    # The error arrives after the abort started the teardown, so it goes with the discarded traffic
    expected = expect_event(1 << 31, EventType.ABORTED, job.index)
    assert event.raw & 0xBFFFFFFF == expected, f"event {event} (0x{event.raw:08x})"
    await tb.cycles(300)
    assert tb.events.peek().valid == 0, "a second event followed"
    halted = False
    status = await tb.regs.status()
    assert status["BUSY"] == 0 and status["HALTED"] == int(halted), f"status after {event}: {status}"

    if client == "candidate":
        width, height = 16, 8
        image = bits_for(rng, network, width, height)
    await next_job_after_halt(tb, runner, halted, runner.descriptor(width, height), image)
    assert rule.hits == 1
    tb.check_axi()


def score_network(rng, build, cin=32, cout=3):
    """A SCORE layer whose every cell is a candidate at the lowest threshold."""
    return gen.chain(rng, build, [Layer(SCORE, k=1, cin=cin, cout=cout, cand=1)],
                     bias_range=(200, 300))


@cocotb.test()
async def bad_frame_start_closes_frame(dut):
    """After a failed frame-start descriptor, a scale without frame-start errors and writes nothing."""
    tb, runner = await setup(dut, seed=36, cand_thresh=-32768)
    rng = np.random.default_rng(36)
    network = score_network(rng, runner.build)
    await runner.program(network)
    await run_jobs(tb, runner, [(runner.descriptor(8, 4), bits_for(rng, network, 8, 4))])
    assert (await tb.regs.status())["FRAME_OPEN"] == 1

    tb.log.info("a frame-start descriptor that fails its checks")
    bad = runner.descriptor(8, 4, frame_start=1)
    bad.height = 0
    job = await runner.submit(bad)
    errors = await runner.finish(job)
    assert not errors, "; ".join(errors)
    assert (await tb.regs.status())["FRAME_OPEN"] == 0

    tb.log.info("a scale without frame-start")
    writes = len(tb.dram.writes_in(CAND_BASE, CAND_BASE + 0x10000))
    job = await runner.submit(runner.descriptor(8, 4, frame_start=0), bits_for(rng, network, 8, 4))
    await runner.finish_abnormal(job, EventType.JOB_ERROR, source=ErrorSource.FRAME_CLOSED)
    assert len(tb.dram.writes_in(CAND_BASE, CAND_BASE + 0x10000)) == writes, "candidates written"
    tb.check_axi()


@cocotb.test()
async def candidate_write_slverr(dut):
    """SLVERR on a candidate record write: job-error event, halt until abort, then the next job."""
    tb, runner = await setup(dut, seed=47, cand_thresh=-32768)
    rng = np.random.default_rng(47)
    network = score_network(rng, runner.build)
    await runner.program(network)
    low = CAND_BASE + 64 * 20
    rule = tb.dram.inject(low, low + 64, Resp.SLVERR, reads=False, writes=True, count=1)
    image = bits_for(rng, network, 16, 8)
    job = await runner.submit_abnormal(runner.descriptor(16, 8), image)
    await runner.finish_abnormal(job, EventType.JOB_ERROR, source=ErrorSource.CAND_WRITE,
                                 resp=Resp.SLVERR)
    assert rule.hits == 1
    await tb.cycles(300)
    assert tb.events.peek().valid == 0, "a second event followed the error"
    status = await tb.regs.status()
    assert status["HALTED"] == 1 and status["BUSY"] == 0, f"status after the error: {status}"

    tb.log.info("the next job waits while halted")
    await next_job_after_halt(tb, runner, True, runner.descriptor(16, 8), image)
    tb.check_axi()


@cocotb.test()
async def aborted_scale_records_overwritten(dut):
    """An aborted scale's records are overwritten by the next scale, and the count is restored."""
    tb, runner = await setup(dut, seed=37, cand_thresh=-32768)
    rng = np.random.default_rng(37)
    network = score_network(rng, runner.build)
    await runner.program(network)
    (first,) = await run_jobs(tb, runner, [(runner.descriptor(16, 8), bits_for(rng, network, 16, 8))])
    count = first.event.count
    assert count == 128

    tb.log.info("a long scale, aborted after some of its records")
    base = CAND_BASE + 64 * count
    job = await runner.submit_abnormal(runner.descriptor(40, 24, frame_start=0),
                                       bits_for(rng, network, 40, 24))
    while len(tb.dram.writes_in(base, base + 0x20000)) < 16:
        await tb.cycles(4)
    await tb.regs.abort()
    await runner.finish_abnormal(job, EventType.ABORTED)
    written = len(tb.dram.writes_in(base, base + 0x20000))
    tb.log.info("%d records of the aborted scale reached memory", written)

    tb.log.info("the next scale starts at the saved count")
    (last,) = await run_jobs(tb, runner, [(runner.descriptor(9, 3, frame_start=0),
                                           bits_for(rng, network, 9, 3))], check_maps=False)
    assert last.event.count == count + 27


@cocotb.test()
async def abort_running_job(dut):
    """Abort in the middle of a layer gives one aborted event, and the next job is correct."""
    tb, runner = await setup(dut, seed=38)
    rng = np.random.default_rng(38)
    network = gen.chain(rng, runner.build, [Layer(CONV_PLANE8, k=5, s=1, cout=64),
                                            Layer(CONV_BIN, k=3, cout=64)])
    await runner.program(network)
    job = await runner.submit_abnormal(runner.descriptor(40, 20), gen.random_frame(rng, 20, 40))
    await tb.cycles(1500)
    assert (await tb.regs.status())["BUSY"] == 1
    await tb.regs.abort()
    await runner.finish_abnormal(job, EventType.ABORTED)
    await run_jobs(tb, runner, [(runner.descriptor(23, 9), gen.random_frame(rng, 9, 23))])


@cocotb.test()
async def abort_around_completion(dut):
    """Abort written at offsets around a job's end gives exactly one event for it."""
    tb, runner = await setup(dut, seed=39)
    rng = np.random.default_rng(39)
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=1, cin=32, cout=32)])
    await runner.program(network)
    image = bits_for(rng, network, 4, 2)
    await run_jobs(tb, runner, [(runner.descriptor(4, 2), image)])
    duration = await tb.regs.read("PERF_TOTAL")
    tb.log.info("job takes %d cycles", duration)
    for offset in range(max(0, duration - 30), duration + 400, 9):
        job = await runner.submit_abnormal(runner.descriptor(4, 2), image)
        await tb.cycles(offset)
        await tb.regs.abort()
        (event,) = await tb.events.wait(1)
        assert event.index == job.index
        assert event.type in (EventType.DONE, EventType.ABORTED), f"offset {offset}: {event}"
        if event.type == EventType.DONE:
            assert event.payload == 0, f"offset {offset}: {event}"
        await tb.cycles(300)
        assert tb.events.peek().valid == 0, f"offset {offset}: a second event"
        assert (await tb.regs.status())["HALTED"] == 0
    tb.check_axi()


@cocotb.test()
async def abort_with_failed_prefetch(dut):
    """A prefetched descriptor's DECERR is held until its job is current, across an abort."""
    tb, runner = await setup(dut, seed=40)
    rng = np.random.default_rng(40)
    network = gen.chain(rng, runner.build, [Layer(CONV_PLANE8, k=5, s=1, cout=128)])
    await runner.program(network)
    first = await runner.submit_abnormal(runner.descriptor(40, 16), gen.random_frame(rng, 16, 40))
    slot = tb.jobs.slot_address(tb.jobs.producer)
    tb.dram.inject(slot, slot + 32, Resp.DECERR)
    second = await runner.submit_abnormal(runner.descriptor(40, 16), gen.random_frame(rng, 16, 40))
    await tb.cycles(2000)
    assert tb.dram.reads_in(slot, slot + 32), "the second descriptor was not prefetched"
    await tb.regs.abort()
    await runner.finish_abnormal(first, EventType.ABORTED)
    await runner.finish_abnormal(second, EventType.JOB_ERROR, source=ErrorSource.DESC_READ,
                                 resp=Resp.DECERR)
    await tb.cycles(100)
    status = await tb.regs.status()
    assert status["HALTED"] == 1 and status["FRAME_OPEN"] == 0, f"status {status}"
    tb.check_axi()


@cocotb.test()
@cocotb.parametrize(reason=["opcode", "kernel", "stride", "pool", "score_not_last", "src_eq_dst",
                            "plane_not_first", "thr_range", "cin_chain", "empty_map"])
async def layer_rejects(dut, reason):
    """A bad second entry is rejected after the first layer completes and writes its map."""
    tb, runner = await setup(dut, seed=41)
    rng = np.random.default_rng(41)
    layers = [Layer(CONV_BIN, k=3, cin=32, cout=64), Layer(CONV_BIN, k=3, cout=32)]
    network = gen.chain(rng, runner.build, layers)
    second = network.layers[1]
    width, height = 7, 5
    if reason == "opcode":
        second.opcode = 6
    elif reason == "kernel":
        second.k = 2
    elif reason == "stride":
        second.s = 3
    elif reason == "pool":
        second.pool = 1
    elif reason == "score_not_last":
        network.layers.append(Layer(CONV_BIN, k=1, cin=32, cout=32, src=second.dst,
                                    dst=second.src, thr=512, last=1))
        network.weights.append(None)
        network.thresholds.append(None)
        second.opcode, second.cout, second.last = SCORE, 2, 0
    elif reason == "src_eq_dst":
        second.src = second.dst
    elif reason == "plane_not_first":
        second.opcode = CONV_PLANE8
    elif reason == "thr_range":
        second.thr = 2040
    elif reason == "cin_chain":
        second.cin = 256
    elif reason == "empty_map":
        second.s, second.pool = 2, 2
        width, height = 2, 2

    # Drop the rejected entry's weights, which no longer match its fields and are never read
    network.weights[1] = None
    await runner.program(network)
    (job,) = await run_jobs(tb, runner, [(runner.descriptor(width, height),
                                          bits_for(rng, network, width, height))])
    tb.log.info("model reject %s", job.result.reject)
    assert job.event.type == EventType.REJECTED and job.result.reject[0] == 1


def bank_fit_map(build):
    """A 64-channel map that fits the bank with a next kernel of 1 and misses it with 3."""
    width, height = BANK_FIT_MAPS[build.spad_depth]
    fits = height * layout.pitch(width, 2, 1)
    misses = height * layout.pitch(width, 2, 3)
    assert fits <= build.bank_words < misses, f"{width}x{height} is not at the bank limit"
    return width, height


@cocotb.test()
async def bank_fit_reads_next_kernel(dut):
    """A map of 64 channels at the bank limit misses the bank when the next kernel is 3."""
    tb, runner = await setup(dut, seed=42)
    rng = np.random.default_rng(42)
    width, height = bank_fit_map(runner.build)
    tb.log.info("%dx%d map, next kernel 3", width, height)
    network = gen.chain(rng, runner.build, [Layer(CONV_PLANE8, k=3, s=1, cout=64),
                                            Layer(CONV_BIN, k=3, cout=32)])
    await runner.program(network)
    (job,) = await run_jobs(tb, runner, [(runner.descriptor(width, height),
                                          gen.random_frame(rng, height, width))])
    assert job.result.reject == (0, Reject.BANK_FIT)


@cocotb.test(skip=not env_flag("SQB_LONG"))
async def bank_fit_passes_with_next_kernel_1(dut):
    """The same map fits when the next kernel is 1, and both layers are checked."""
    tb, runner = await setup(dut, seed=43, watchdog=20_000_000)
    rng = np.random.default_rng(43)
    width, height = bank_fit_map(runner.build)
    tb.log.info("%dx%d map, next kernel 1", width, height)
    network = gen.chain(rng, runner.build, [Layer(CONV_PLANE8, k=3, s=1, cout=64),
                                            Layer(CONV_BIN, k=1, cout=32)])
    await runner.program(network)
    await run_jobs(tb, runner, [(runner.descriptor(width, height), gen.random_frame(rng, height, width))],
                   timeout=15_000_000)


@cocotb.test()
async def soft_reset_mid_job(dut):
    """Soft reset while a job runs: reads stall across the pulse, registers reset, tables kept."""
    tb, runner = await setup(dut, seed=44)
    rng = np.random.default_rng(44)
    network = gen.chain(rng, runner.build, [Layer(CONV_PLANE8, k=5, s=1, cout=128),
                                            Layer(CONV_BIN, k=3, cout=32)])
    await runner.program(network)
    entry = await tb.regs.read_entry(network.base)
    await runner.submit_abnormal(runner.descriptor(40, 16), gen.random_frame(rng, 16, 40))
    await tb.cycles(1500)
    assert (await tb.regs.status())["BUSY"] == 1

    tb.log.info("soft reset with reads queued behind it")
    await tb.regs.control(enable=1, SOFT_RESET=1)
    latencies = []
    pending = True
    while pending:
        start = tb.cycle
        value, resp = await tb.regs.read_raw(0x0014)
        latencies.append(tb.cycle - start)
        assert resp == Resp.OKAY
        pending = value != 0
        assert len(latencies) < 20000, "JOB_BASE never returned to 0"
    tb.log.info("%d reads, longest %d cycles", len(latencies), max(latencies))
    status = await tb.regs.status()
    assert status["SOFT_RESET"] == 0 and status["BUSY"] == 0 and status["FRAME_OPEN"] == 0
    for name in ("CTRL", "JOB_BASE", "JOB_PROD", "JOB_CONS", "JOB_FETCH", "EVQ_PROD", "WT_BASE"):
        assert await tb.regs.read(name) == 0, f"{name} not reset by the soft reset"
    assert await tb.regs.read_entry(network.base) == entry, "the opcode table lost its contents"
    assert not tb.dram.read_if.pending and tb.dram.read_if.r_channel.empty(), \
        "a read burst was dropped by the soft reset"
    assert tb.events.peek(0).valid == 0, "the torn-down job's event was written"

    tb.log.info("reprogramming and running the next job")
    await runner.restart()
    await run_jobs(tb, runner, [(runner.descriptor(19, 7), gen.random_frame(rng, 7, 19))])
