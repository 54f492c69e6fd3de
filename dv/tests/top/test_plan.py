# Test plan directed cases

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge  # noqa: E402

from sqbmodel import gen  # noqa: E402
from sqbmodel.packer import CONV_BIN, CONV_PLANE8, SCORE, Layer  # noqa: E402

from sqbtb import (  # noqa: E402
    CAND_BASE, EVQ_BASE, FRAME_BASE, WT_BASE, Client, DescFault, Descriptor, ErrorSource,
    EventType, Reject, Resp, Testbench, expect_event,
)
from sqbtb import regs  # noqa: E402
from sqbtb.builds import model_build  # noqa: E402
from sqbtb.env import wait_read_error_beat  # noqa: E402
from sqbtb.network import Runner, bits_for, group_address, run_jobs  # noqa: E402

# Registers that a soft reset returns to 0
SOFT_RESET_CLEARS = ("CTRL", "INT_STATUS", "INT_ENABLE", "JOB_BASE", "JOB_SIZE", "JOB_PROD",
                     "JOB_CONS", "JOB_FETCH", "EVQ_BASE", "EVQ_SIZE", "EVQ_PROD", "WT_BASE",
                     "LAST_ERROR")


async def setup(dut, seed, watchdog=400_000, read_latency=120, stalls=0.3, **options):
    tb = Testbench(dut, seed=seed, read_latency=read_latency, r_stall=stalls, b_stall=stalls)
    await tb.start(watchdog=watchdog, **options)
    return tb, Runner(tb, model_build(), cand_thresh=options.get("cand_thresh", 0))




def bad_descriptor(fault=DescFault.WIDTH):
    desc = Descriptor(width=8, height=8)
    if fault == DescFault.WIDTH:
        desc.width = 0
    elif fault == DescFault.HEIGHT:
        desc.height = 0
    elif fault == DescFault.TABLE_START:
        desc.table_start = 64
    else:
        desc.cand_base = 0x30020
    return desc


def check_error(entry, index, source, resp=0, fault=0):
    want = expect_event(1 << 31, EventType.JOB_ERROR, index, source=source, resp=resp, fault=fault)
    assert entry.raw & 0xBFFFFFFF == want, f"{entry} (0x{entry.raw:08x}), expected 0x{want:08x}"


async def expect_no_event(tb, cycles, what):
    await tb.cycles(cycles)
    assert tb.events.peek().valid == 0, f"an event followed {what}: {tb.events.peek()}"


async def clear_halt_and_run(tb, runner, desc, image):
    """Post a job, check that the halt holds it, clear the halt with abort and check the job."""
    job = await runner.submit(desc, image)
    await expect_no_event(tb, 3000, "a job posted while halted")
    assert (await tb.regs.status())["HALTED"] == 1
    tb.log.info("abort clears the halt, the waiting job runs")
    await tb.regs.abort()
    errors = await runner.finish(job)
    assert not errors, "; ".join(errors)


# Layer checks

@cocotb.test()
@cocotb.parametrize(reason=["cin", "cout", "window", "src_chain", "no_last"])
async def layer_reject_reasons(dut, reason):
    """The reject reasons that the corner tests leave out, each on the second entry."""
    tb, runner = await setup(dut, seed=61)
    rng = np.random.default_rng(61)
    base = 62 if reason == "no_last" else 0
    layers = [Layer(CONV_BIN, k=3, cin=32, cout=64), Layer(CONV_BIN, k=3, cout=32)]
    network = gen.chain(rng, runner.build, layers, base=base)
    first, second = network.layers
    expected = {"cin": Reject.CIN, "cout": Reject.COUT, "window": Reject.WINDOW,
                "src_chain": Reject.SRC_CHAIN, "no_last": Reject.NO_LAST}[reason]
    if reason == "cin":
        second.cin = 48
    elif reason == "cout":
        second.cout = 40
    elif reason == "window":
        second.k, second.cin = 5, 128
    elif reason == "src_chain":
        second.src, second.dst = first.dst ^ 1, first.dst
    else:
        second.last = 0
    network.weights[1] = None
    await runner.program(network)
    width, height = 7, 5
    (job,) = await run_jobs(tb, runner, [(runner.descriptor(width, height),
                                          bits_for(rng, network, width, height))])
    tb.log.info("model reject %s, event %s", job.result.reject, job.event)
    assert job.result.reject == (base + 1, expected), f"the case does not reach {expected.name}"
    assert job.event.type == EventType.REJECTED
    assert job.event.entry == base + 1 and job.event.reason == expected


# Layer shapes

@cocotb.test()
async def pooled_binary_shapes(dut):
    """CONV_BIN k3 s2 and k5 s1, both pooled, on odd sizes so that pooling drops a row and column."""
    tb, runner = await setup(dut, seed=60)
    rng = np.random.default_rng(60)
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=3, s=2, pool=2, cin=32, cout=64),
                                            Layer(CONV_BIN, k=5, s=1, pool=2, cout=32)])
    await runner.program(network)
    await run_jobs(tb, runner, [(runner.descriptor(23, 19), bits_for(rng, network, 23, 19))])


# Error responses on each client

@cocotb.test()
@cocotb.parametrize(case=[("luma", Resp.SLVERR), ("luma", Resp.DECERR), ("weight", Resp.DECERR),
                          ("candidate", Resp.DECERR), ("descriptor", Resp.SLVERR)])
async def job_client_errors(dut, case):
    """An error response on a job's transfer gives its job-error event and a halt until abort."""
    client, resp = case
    tb, runner = await setup(dut, seed=62, cand_thresh=-32768)
    rng = np.random.default_rng(62)
    if client == "luma":
        network = gen.chain(rng, runner.build, [Layer(CONV_PLANE8, k=5, s=1, cout=64)])
        width, height = 40, 20
        image = gen.random_frame(rng, height, width)
        low = (FRAME_BASE + 10 * width) & ~0xF
        rule = tb.dram.inject(low, low + 16, resp, count=1)
        source = ErrorSource.LUMA_READ
    elif client == "weight":
        network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=3, cin=64, cout=256)])
        width, height = 12, 8
        image = bits_for(rng, network, width, height)
        low = group_address(runner.build, network, 0, 6)
        rule = tb.dram.inject(low, low + 16, resp, count=1)
        source = ErrorSource.WEIGHT_READ
    elif client == "candidate":
        network = gen.chain(rng, runner.build, [Layer(SCORE, k=1, cin=32, cout=3, cand=1)],
                            bias_range=(200, 300))
        width, height = 16, 8
        image = bits_for(rng, network, width, height)
        low = CAND_BASE + 64 * 20
        rule = tb.dram.inject(low, low + 64, resp, reads=False, writes=True, count=1)
        source = ErrorSource.CAND_WRITE
    else:
        network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=1, cin=32, cout=32)])
        width, height = 6, 4
        image = bits_for(rng, network, width, height)
        slot = tb.jobs.slot_address(tb.jobs.producer)
        rule = tb.dram.inject(slot, slot + 32, resp, count=1)
        source = ErrorSource.DESC_READ
    await runner.program(network)

    tb.log.info("%s %s on the first job", client, resp.name)
    job = await runner.submit_abnormal(runner.descriptor(width, height), image)
    await runner.finish_abnormal(job, EventType.JOB_ERROR, source=source, resp=resp)
    assert rule.hits == 1, f"the error range was met {rule.hits} times"
    await expect_no_event(tb, 300, "the error event")
    status = await tb.regs.status()
    assert status["HALTED"] == 1 and status["BUSY"] == 0, f"status after the error: {status}"
    if client == "descriptor":
        assert status["FRAME_OPEN"] == 0, "a descriptor read error left the frame open"

    await clear_halt_and_run(tb, runner, runner.descriptor(width, height),
                             bits_for(rng, network, width, height) if client != "luma"
                             else gen.random_frame(rng, height, width))
    tb.check_axi()


@cocotb.test()
@cocotb.parametrize(reads=[True, False])
async def event_path_decerr(dut, reads):
    """DECERR on a slot read or an event write stops the writer until the queue is restarted."""
    tb, _ = await setup(dut, seed=63)
    kind = "slot read" if reads else "event write"
    rule = tb.dram.inject(EVQ_BASE, EVQ_BASE + 4 * tb.events.size, Resp.DECERR, reads=reads,
                          writes=not reads, count=1)
    await tb.jobs.post(bad_descriptor(DescFault.HEIGHT), bad_descriptor(DescFault.CAND_ALIGN))
    await tb.cycles(3000)
    assert rule.hits == 1, f"the {kind} never met the error"
    status = await tb.regs.status()
    assert status["EVQ_STOPPED"] == 1, f"writer not stopped after a {kind} DECERR: {status}"
    assert await tb.regs.field("INT_STATUS", "EVQ_FAULT") == 1
    last_error = await tb.regs.read("LAST_ERROR")
    tb.log.info("LAST_ERROR 0x%08x", last_error)
    assert regs.get_field("LAST_ERROR", "SET", last_error) == 1
    assert regs.get_field("LAST_ERROR", "INDEX", last_error) == 0
    assert regs.get_field("LAST_ERROR", "CLIENT", last_error) == (Client.SLOT if reads else Client.EVENT)
    assert regs.get_field("LAST_ERROR", "RESP", last_error) == Resp.DECERR
    assert tb.events.peek(0).valid == 0

    tb.log.info("restarting the queue")
    await tb.events.setup()
    await tb.regs.control(enable=1, EVQ_RESTART=1)
    first, second = await tb.events.wait(2)
    check_error(first, 0, ErrorSource.DESC_CHECK, fault=DescFault.HEIGHT)
    check_error(second, 1, ErrorSource.DESC_CHECK, fault=DescFault.CAND_ALIGN)
    await expect_no_event(tb, 300, "the restart")
    assert not tb.events.overwrites
    tb.check_axi()


# Accumulator bounds

@cocotb.test()
async def accumulator_at_bounds(dut):
    """A 3x3 window over 256 channels that matches its weights everywhere sums to +2,304 or -2,304."""
    tb, runner = await setup(dut, seed=64)
    rng = np.random.default_rng(64)
    network = gen.chain(rng, runner.build, [Layer(SCORE, k=3, cin=256, cout=2)])
    weights = np.ones((2, 256, 3, 3), dtype=np.int8)
    weights[1] = -1
    network.weights[0] = weights
    network.thresholds[0] = np.array([0, 0])
    await runner.program(network)
    image = np.ones((256, 3, 3), dtype=np.uint8)
    job = await runner.submit(runner.descriptor(3, 3), image)
    sums = job.result.layers[0].sums
    tb.log.info("model sums at the centre: %d and %d", sums[0, 1, 1], sums[1, 1, 1])
    assert sums[0, 1, 1] == 2304 and sums[1, 1, 1] == -2304, "the case does not reach the bounds"
    errors = await runner.finish(job)
    assert not errors, "; ".join(errors)

    tb.log.info("the same layer with every activation at -1")
    job = await runner.submit(runner.descriptor(3, 3), np.zeros((256, 3, 3), dtype=np.uint8))
    assert job.result.layers[0].sums[0, 1, 1] == -2304
    errors = await runner.finish(job)
    assert not errors, "; ".join(errors)
    tb.check_axi()


# Event queue

@cocotb.test()
async def event_fifo_full(dut):
    """With the queue in memory full, eight events wait in the block and no further job starts."""
    tb, _ = await setup(dut, seed=65, event_queue=2, retry=50)
    faults = [DescFault.WIDTH, DescFault.HEIGHT, DescFault.TABLE_START, DescFault.CAND_ALIGN] * 3
    await tb.jobs.post(*[bad_descriptor(fault) for fault in faults])
    await tb.cycles(8000)
    consumer = await tb.regs.read("JOB_CONS")
    fetch = await tb.regs.read("JOB_FETCH")
    status = await tb.regs.status()
    tb.log.info("JOB_CONS %d, JOB_FETCH %d, status %s", consumer, fetch, status)
    assert consumer == 10, f"expected 2 events written and 8 waiting, JOB_CONS is {consumer}"
    assert (fetch - consumer) % tb.jobs.size <= 2
    assert status["EVQ_OVERFLOW"] == 1 and status["BUSY"] == 0

    tb.log.info("firmware drains the queue")
    entries = await tb.events.wait(len(faults))
    for n, (entry, fault) in enumerate(zip(entries, faults)):
        check_error(entry, n, ErrorSource.DESC_CHECK, fault=fault)
    await expect_no_event(tb, 300, "the drained queue")
    assert await tb.regs.read("JOB_CONS") == len(faults)
    assert not tb.events.overwrites
    tb.check_axi()


# Abort

async def abort_sweep(tb, runner, post, offsets, allowed):
    """Post a job, write abort after each offset, and check that exactly one event follows."""
    kinds = {}
    for offset in offsets:
        job = await post()
        await tb.cycles(offset)
        await tb.regs.abort()
        (event,) = await tb.events.wait(1)
        assert event.index == job.index, f"offset {offset}: {event}"
        assert event.type in allowed, f"offset {offset}: {event}"
        if event.type != EventType.ABORTED:
            want = job.result.event
            assert event.raw & 0xBFFFFFFF == want & 0xBFFFFFFF, \
                f"offset {offset}: {event}, expected 0x{want:08x}"
        kinds[event.type.name] = kinds.get(event.type.name, 0) + 1
        await expect_no_event(tb, 300, f"the abort at offset {offset}")
        assert (await tb.regs.status())["HALTED"] == 0
    tb.log.info("events over the sweep: %s", kinds)
    return kinds


async def measure(tb, runner, desc, image):
    """Cycles from the JOB_PROD write to the descriptor read, and the job's own length."""
    slot = tb.jobs.slot_address(tb.jobs.producer)
    job = await runner.submit(desc, image)
    start = tb.dram.cycle
    errors = await runner.finish(job, check_maps=False)
    assert not errors, "; ".join(errors)
    fetch = tb.dram.reads_in(slot, slot + 32)[-1].cycle - start
    total = await tb.regs.read("PERF_TOTAL")
    tb.log.info("descriptor read %d cycles after the post, job of %d cycles", fetch, total)
    return fetch, total


@cocotb.test()
async def abort_at_handover(dut):
    """Abort written one cycle apart around the handover of a completion event."""
    tb, runner = await setup(dut, seed=66, stalls=0)
    rng = np.random.default_rng(66)
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=1, cin=32, cout=32)])
    await runner.program(network)
    image = bits_for(rng, network, 4, 2)
    fetch, total = await measure(tb, runner, runner.descriptor(4, 2), image)
    end = fetch + tb.dram.read_latency + total

    async def post():
        return await runner.submit_abnormal(runner.descriptor(4, 2), image)

    await abort_sweep(tb, runner, post, range(max(0, end - 30), end + 20),
                      (EventType.DONE, EventType.ABORTED))
    tb.check_axi()


@cocotb.test()
async def abort_in_reject_teardown(dut):
    """Abort around the end of a job whose second entry is rejected: one event, never a halt."""
    tb, runner = await setup(dut, seed=67, stalls=0)
    rng = np.random.default_rng(67)
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=1, cin=32, cout=32),
                                            Layer(CONV_BIN, k=1, cout=32)])
    network.layers[1].opcode = 7
    network.weights[1] = None
    await runner.program(network)
    image = bits_for(rng, network, 4, 2)
    fetch, total = await measure(tb, runner, runner.descriptor(4, 2), image)
    end = fetch + tb.dram.read_latency + total

    async def post():
        return await runner.submit_abnormal(runner.descriptor(4, 2), image)

    await abort_sweep(tb, runner, post, range(max(0, end - 40), end + 10),
                      (EventType.REJECTED, EventType.ABORTED))
    tb.check_axi()


@cocotb.test()
async def abort_in_descriptor_error(dut):
    """Abort around a job that ends on its descriptor check: the error event only, no halt."""
    tb, runner = await setup(dut, seed=68, stalls=0)
    rng = np.random.default_rng(68)
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=1, cin=32, cout=32)])
    await runner.program(network)
    desc = runner.descriptor(8, 8)
    desc.height = 0
    fetch, _ = await measure(tb, runner, desc, None)
    end = fetch + tb.dram.read_latency

    async def post():
        return await runner.submit_abnormal(desc)

    await abort_sweep(tb, runner, post, range(max(0, end - 20), end + 20), (EventType.JOB_ERROR,))
    tb.check_axi()


@cocotb.test()
async def abort_during_abort_teardown(dut):
    """A second abort during the teardown of the first gives one aborted event, then the next job."""
    tb, runner = await setup(dut, seed=69)
    rng = np.random.default_rng(69)
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=3, cin=64, cout=256)])
    await runner.program(network)
    job = await runner.submit_abnormal(runner.descriptor(12, 8), bits_for(rng, network, 12, 8))
    await tb.cycles(1500)
    assert (await tb.regs.status())["BUSY"] == 1
    await tb.regs.abort()
    await tb.regs.abort()
    await runner.finish_abnormal(job, EventType.ABORTED)
    await expect_no_event(tb, 500, "the aborted job")
    assert (await tb.regs.status())["HALTED"] == 0
    await run_jobs(tb, runner, [(runner.descriptor(12, 8), bits_for(rng, network, 12, 8))])


# Soft reset

async def soft_reset(tb, network, entry):
    """Write SOFT_RESET, wait for the registers to return to reset and check what must survive."""
    await tb.regs.control(enable=1, SOFT_RESET=1)
    reads = 0
    while (await tb.regs.read_raw(regs.REGISTERS["JOB_BASE"]))[0] != 0:
        reads += 1
        assert reads < 20000, "JOB_BASE never returned to 0"
    tb.log.info("soft reset done after %d reads", reads)
    status = await tb.regs.status()
    assert not any(status.values()), f"status after the soft reset: {status}"
    for name in SOFT_RESET_CLEARS:
        assert await tb.regs.read(name) == 0, f"{name} not reset by the soft reset"
    assert await tb.regs.read_entry(network.base) == entry, "the opcode table lost its contents"
    assert not tb.dram.read_if.pending and tb.dram.read_if.r_channel.empty(), \
        "a read burst was dropped by the soft reset"


async def restart_after_soft_reset(tb, runner, rng, network, width, height):
    await runner.restart()
    await run_jobs(tb, runner, [(runner.descriptor(width, height),
                                 bits_for(rng, network, width, height))])


@cocotb.test()
@cocotb.parametrize(state=["idle", "halted", "error_teardown", "abort_teardown", "evq_stopped",
                           "evq_full"])
async def soft_reset_in_state(dut, state):
    """Soft reset in each job and event-writer state, then a job after reprogramming."""
    tb, runner = await setup(dut, seed=70)
    rng = np.random.default_rng(70)
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=3, cin=64, cout=256)])
    await runner.program(network)
    entry = await tb.regs.read_entry(network.base)
    width, height = 12, 8
    allowed = ()

    if state == "idle":
        await run_jobs(tb, runner, [(runner.descriptor(width, height),
                                     bits_for(rng, network, width, height))])
    elif state in ("halted", "error_teardown"):
        low = group_address(runner.build, network, 0, 6)
        tb.dram.inject(low, low + 16, Resp.SLVERR, count=1)
        job = await runner.submit_abnormal(runner.descriptor(width, height),
                                           bits_for(rng, network, width, height))
        if state == "halted":
            await runner.finish_abnormal(job, EventType.JOB_ERROR, source=ErrorSource.WEIGHT_READ,
                                         resp=Resp.SLVERR)
            await tb.cycles(200)
            assert (await tb.regs.status())["HALTED"] == 1
        else:
            await wait_read_error_beat(dut)
            allowed = (expect_event(1 << 31, EventType.JOB_ERROR, job.index,
                                    source=ErrorSource.WEIGHT_READ, resp=Resp.SLVERR),)
    elif state == "abort_teardown":
        job = await runner.submit_abnormal(runner.descriptor(width, height),
                                           bits_for(rng, network, width, height))
        await tb.cycles(1500)
        await tb.regs.abort()
        allowed = (expect_event(1 << 31, EventType.ABORTED, job.index),)
    elif state == "evq_stopped":
        tb.dram.inject(EVQ_BASE, EVQ_BASE + 4 * tb.events.size, Resp.SLVERR, reads=False,
                       writes=True, count=1)
        await tb.jobs.post(bad_descriptor())
        await tb.cycles(2000)
        assert (await tb.regs.status())["EVQ_STOPPED"] == 1
    else:
        tb.events.size = 2
        await tb.regs.control(enable=0)
        await tb.events.setup()
        await tb.regs.control(enable=1)
        await tb.jobs.post(*[bad_descriptor() for _ in range(4)])
        await tb.cycles(2000)
        assert (await tb.regs.status())["EVQ_OVERFLOW"] == 1

    tb.log.info("soft reset in state %s", state)
    written = len(tb.events.written)
    await soft_reset(tb, network, entry)
    late = [raw for _, raw, _ in tb.events.written[written:]]
    tb.log.info("event writes during the soft reset: %s", [hex(raw) for raw in late])
    for raw in late:
        assert any(raw & 0xBFFFFFFF == want & 0xBFFFFFFF for want in allowed), \
            f"unexpected event 0x{raw:08x} during the soft reset"
    assert len(late) <= 1, "more than one event write completed during the soft reset"

    tb.log.info("reprogramming and running the next job")
    tb.dram.clear_errors()
    tb.events.size = 64
    await restart_after_soft_reset(tb, runner, rng, network, width, height)
    tb.check_axi()


# Register access in the first cycle after reset

async def transfer(dut, *channels, limit=100):
    """Hold each (valid, ready) channel until ready is seen mid-cycle, then drop its valid."""
    pending = list(channels)
    for _ in range(limit):
        await ReadOnly()
        taken = [c for c in pending if str(getattr(dut, c[1]).value) == "1"]
        await FallingEdge(dut.clk)
        for valid, ready in taken:
            getattr(dut, valid).value = 0
            pending.remove((valid, ready))
        if not pending:
            return
    raise AssertionError(f"no handshake on {pending}")


async def response(dut, valid, ready, fields, limit=100):
    """Take one response and return its fields."""
    getattr(dut, ready).value = 1
    for _ in range(limit):
        await ReadOnly()
        if str(getattr(dut, valid).value) == "1":
            values = [int(getattr(dut, name).value) for name in fields]
            await FallingEdge(dut.clk)
            getattr(dut, ready).value = 0
            return values
        await FallingEdge(dut.clk)
    raise AssertionError(f"{valid} never rose")


def offer_write(dut, address, value):
    dut.s_axil_awaddr.value = address
    dut.s_axil_wdata.value = value
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1


def offer_read(dut, address):
    dut.s_axil_araddr.value = address
    dut.s_axil_arvalid.value = 1


async def write_now(dut):
    await transfer(dut, ("s_axil_awvalid", "s_axil_awready"), ("s_axil_wvalid", "s_axil_wready"))
    (resp,) = await response(dut, "s_axil_bvalid", "s_axil_bready", ["s_axil_bresp"])
    return resp


async def read_now(dut):
    await transfer(dut, ("s_axil_arvalid", "s_axil_arready"))
    return tuple(await response(dut, "s_axil_rvalid", "s_axil_rready",
                                ["s_axil_rdata", "s_axil_rresp"]))


async def enter_reset(dut):
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    """A write and a read offered in the first cycle after rst_n rises are both taken."""
    tb = Testbench(dut, axil=False)
    tb.watchdog(20000)
    for name, value in (("s_axil_awprot", 0), ("s_axil_arprot", 0), ("s_axil_wstrb", 0xF),
                        ("s_axil_bready", 0), ("s_axil_rready", 0)):
        getattr(dut, name).value = value
    await tb.reset(check=False)
    address = regs.REGISTERS["WT_BASE"]

    tb.log.info("write to WT_BASE offered as rst_n rises")
    await enter_reset(dut)
    dut.rst_n.value = 1
    offer_write(dut, address, 0x33330000)
    assert await write_now(dut) == Resp.OKAY, "the first write was refused"
    offer_read(dut, address)
    assert await read_now(dut) == (0x33330000, Resp.OKAY), "the first write did not land"

    tb.log.info("read of ID offered as rst_n rises")
    await enter_reset(dut)
    dut.rst_n.value = 1
    offer_read(dut, regs.REGISTERS["ID"])
    value, resp = await read_now(dut)
    assert (value, resp) == (regs.BLOCK_ID, Resp.OKAY), f"first read got 0x{value:08x} {resp}"
    offer_read(dut, address)
    assert await read_now(dut) == (0, Resp.OKAY), "WT_BASE not reset"
