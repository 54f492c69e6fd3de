# Common steps of the host, error and performance tests

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, First, RisingEdge

from hdrmodel import STATS_BYTES

from .env import HdrBench
from .frames import GUARD, Allocator, check_output, check_reads, describe, make_job, place, predict
from .monitor import PortMonitor
from .regs import Reason, make_value

async def open_bench(dut, seed, watchdog=400_000, interrupts=0xF, **options):
    """Reset the block, enable it and start a port monitor"""
    bench = HdrBench(dut, seed=seed, **options)
    monitor = PortMonitor(bench)
    await bench.start(interrupts=interrupts, watchdog=watchdog)
    rng = np.random.default_rng(seed)
    return bench, monitor, rng, Allocator(rng)


def new_job(bench, rng, allocator, width, height, ref_buffer=None, **spec):
    """A frame placed in memory with its expected output"""
    job = make_job(rng, width, height, **spec)
    place(bench, job, allocator, ref_buffer=ref_buffer, rng=rng)
    predict(job)
    return job


async def load_curves(bench, jobs):
    for bank in sorted({job.frame.bank for job in jobs}):
        await bench.program_curves(bank, next(job.curves for job in jobs if job.frame.bank == bank))


async def push_accepted(bench, job):
    reason = await bench.push(job)
    assert reason == Reason.ACCEPTED, f"{describe(job)} refused with reason {reason}"


async def wait_interrupt(bench, mask, timeout=200_000):
    """Poll INT_STATUS until a bit of mask is set; returns INT_STATUS"""
    start = bench.cycle
    while True:
        pending = await bench.read("INT_STATUS")
        if pending & mask:
            return pending
        if bench.cycle - start > timeout:
            raise AssertionError(f"INT_STATUS 0x{pending:x} has none of 0x{mask:x} after {timeout} cycles")
        if str(bench.dut.irq.value) != "1":
            await First(RisingEdge(bench.dut.irq), ClockCycles(bench.dut.clk, 64))
        else:
            await ClockCycles(bench.dut.clk, 16)


async def wait_idle(bench, timeout=200_000):
    """Poll STATUS until BUSY and ABORTING are clear"""
    start = bench.cycle
    while True:
        status = await bench.fields("STATUS")
        if not status["BUSY"] and not status["ABORTING"]:
            return status
        if bench.cycle - start > timeout:
            raise AssertionError(f"block still busy after {timeout} cycles: {status}")
        await ClockCycles(bench.dut.clk, 32)


def verify(bench, jobs, every_job=None):
    """Check outputs and records; with every job that ran given, also that reads stayed in their used rows"""
    problems = []
    for job in jobs:
        problems += check_output(bench, job)
    if every_job is not None:
        problems += check_reads(bench, every_job)
    problems += [f"AXI: {text}" for text in bench.dram.violations[:4]]
    for line in problems:
        bench.log.error("%s", line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    for job in jobs:
        bench.log.info("%s matches the model", describe(job))


def record_untouched(bench, job):
    record = bench.dram.fetch(job.place.stats, STATS_BYTES)
    return all(b == GUARD for b in record)


def never_ran(bench, monitor, job, after=0):
    """Problems if a frame read any of its inputs or wrote its output or record"""
    problems = []
    for name in job.used_streams():
        base, stride = job.place.streams[name]
        low, high = base, base + stride * job.frame.height
        touched = monitor.writes_in(low, high, after) if name == "OUT" else monitor.reads_in(low, high, after)
        if touched:
            problems.append(f"{describe(job)}: {len(touched)} bursts on {name}")
    if monitor.writes_in(job.place.stats, job.place.stats + STATS_BYTES, after):
        problems.append(f"{describe(job)}: statistics record written")
    return problems


def frame_registers(job):
    """Register values that push a job's frame"""
    frame, placement = job.frame, job.place
    values = {"FRAME_WIDTH": frame.width, "FRAME_HEIGHT": frame.height,
              "FRAME_MODE": make_value("FRAME_MODE", CFA=frame.cfa, EXPOSURES=frame.exposures,
                                       REF_ENABLE=int(frame.ref_enable), BANK=frame.bank),
              "FRAME_ID": frame.frame_id, "E1_RATIO": frame.e1_ratio, "E2_RATIO": frame.e2_ratio,
              "STATS_BASE": placement.stats}
    for stream, (base, stride) in placement.streams.items():
        values[f"{stream}_BASE"] = base
        values[f"{stream}_STRIDE"] = stride
    return values


async def land_at_completion(bench, monitor, responses, job, address, value, delay):
    """Write a register delay cycles from the release of a frame's held last write response

    Returns the write's response and its address handshake's cycle less that of the frame's last write response.
    """
    stats = job.place.stats
    await monitor.until(lambda m: sum(w.beats for w in m.writes_in(stats, stats + 512)) >= 17,
                        timeout=100_000, what="the record's last burst")
    responses.hold()
    await monitor.until(lambda m: m.writes_open() == 0, timeout=1000, what="the record's last beat")
    await ClockCycles(bench.dut.clk, 8)
    writer = None
    if delay < 0:
        writer = cocotb.start_soon(bench.write_raw(address, value))
        await ClockCycles(bench.dut.clk, -delay)
    responses.release()
    if delay >= 0:
        await ClockCycles(bench.dut.clk, delay)
        writer = cocotb.start_soon(bench.write_raw(address, value))
    resp = await writer
    landed = max(cycle for cycle, seen in monitor.lite_aw if seen == address)
    await monitor.until(lambda m: len(m.b) == len(m.aw), timeout=1000, what="the last write response")
    last_burst = max(index for index, burst in enumerate(monitor.aw) if stats <= burst.address < stats + 512)
    return resp, landed - monitor.b[last_burst]
