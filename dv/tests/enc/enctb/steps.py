# Common steps of the encoder top-level tests

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from .bench import EncBench, FrameError
from .frames import (Allocator, check_decoded, check_frame, check_reads, check_writes, describe, frame_registers,
                     make_job, place)
from .regs import REASONS, H


# Watchdog budget of one frame, twice the throughput target per MB
FRAME_CYCLES = 20_000
MB_CYCLES = 2_000


async def open_bench(dut, seed, watchdog=300_000, progress=20_000, **options):
    """Reset the block, enable it and give the test its random generator and allocator"""
    bench = EncBench(dut, seed=seed, **options)
    await bench.start(watchdog=watchdog, progress=progress)
    rng = np.random.default_rng(seed)
    return bench, rng, Allocator(rng)


def new_jobs(bench, allocator, specs, first_id=1):
    """Jobs from (regs, planes, side) in coding order; each P frame predicts from the job before it"""
    jobs = []
    for index, (regs, planes, side) in enumerate(specs):
        ref = jobs[-1] if jobs and regs.frame_type == 2 else None
        job = make_job(regs, planes, first_id + index, side=side, ref=ref)
        place(bench, job, allocator)
        jobs.append(job)
    return jobs


async def push(bench, job):
    reason, frame_id = await bench.push_values(frame_registers(job))
    assert frame_id == job.frame_id & 0xFFFF, f"PUSH_STATUS names frame {frame_id}, pushed {job.frame_id}"
    bench.log.info("pushed %s: reason %d", describe(job), reason)
    return reason


async def push_accepted(bench, job):
    reason = await push(bench, job)
    assert reason == REASONS["OK"], f"{describe(job)} refused with reason {reason}"


async def collect_records(bench, jobs, timeout=4_000_000):
    """Read the done record of each frame as it completes, in queue order"""
    completed = 0
    start = bench.cycle
    while completed < len(jobs):
        bench.watchdog(FRAME_CYCLES + MB_CYCLES * jobs[completed].count)
        pending = await bench.wait_interrupt(H.INT_FRAME_DONE | H.INT_FRAME_ERROR,
                                             timeout=timeout - (bench.cycle - start))
        if pending & H.INT_FRAME_ERROR:
            raise FrameError(f"frame error: {await bench.error_status()}, ERR_MB {await bench.read('ERR_MB')}")
        record = await bench.done_record()
        count = H.DONE_COUNT(record["DONE_STATUS"])
        if count - bench.done_base != completed + 1:
            raise AssertionError(f"done count {count} after {completed} records read: a record was missed")
        job = jobs[completed]
        job.done = record
        completed += 1
        bench.log.info("%s done: %d bytes, skip %d, inter %d, I16 %d, I4 %d, PCM %d", describe(job),
                       record["DONE_BYTES"], record["DONE_SKIP"], record["DONE_INTER"], record["DONE_I16"],
                       record["DONE_I4"], record["DONE_PCM"])


async def run_jobs(bench, jobs, timeout=4_000_000):
    """Push every frame, retrying while the queue is full, and read each done record"""
    bench.done_base = H.DONE_COUNT(await bench.read("DONE_STATUS"))
    collector = cocotb.start_soon(collect_records(bench, jobs, timeout))
    for job in jobs:
        values = frame_registers(job)
        while True:
            reason, frame_id = await bench.push_values(values)
            if reason != REASONS["FULL"]:
                break
            await ClockCycles(bench.dut.clk, 256)
        assert reason == REASONS["OK"], f"{describe(job)} refused with reason {reason}"
        assert frame_id == job.frame_id & 0xFFFF, f"PUSH_STATUS names frame {frame_id}, pushed {job.frame_id}"
        bench.log.info("pushed %s", describe(job))
    await collector


def verify(bench, jobs, decode=True, every_job=None):
    """Streams, REC planes, done records, the decoder's pictures and the memory footprint"""
    problems = []
    for job in jobs:
        problems += check_frame(bench, job)
    if decode:
        problems += check_decoded(bench, jobs)
    footprint = every_job if every_job is not None else jobs
    problems += check_writes(bench, footprint)
    problems += check_reads(bench, footprint)
    problems += [f"AXI: {text}" for text in bench.dram.violations[:4]]
    for line in problems:
        bench.log.error("%s", line)
    if problems:
        describe_memory(bench, jobs)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    for job in jobs:
        bench.log.info("%s matches the model", describe(job))


def describe_memory(bench, jobs):
    """Log each frame's buffers and the write bursts in its stream buffer"""
    for job in jobs:
        bench.log.info("%s: SRC 0x%08x, REC 0x%08x/0x%08x stride %d, OUT 0x%08x size %d", describe(job),
                       job.src.luma, job.rec.luma, job.rec.chroma, job.rec.stride, job.out_base, job.out_size)
        bursts = [(hex(b.address), b.beats, b.resp, b.cycle) for b in bench.dram.writes
                  if job.out_base <= b.address < job.out_base + job.out_size]
        bench.log.info("  stream bursts (address, beats, resp, cycle): %s", bursts[:8])


async def code_on(bench, allocator, specs, first_id=1, decode=True):
    """Code frames back to back on an open bench, check them and clear the burst logs"""
    jobs = new_jobs(bench, allocator, specs, first_id)
    await run_jobs(bench, jobs)
    verify(bench, jobs, decode=decode and jobs[0].regs.frame_type == 0)
    bench.dram.reads.clear()
    bench.dram.writes.clear()
    return jobs


async def code_and_check(dut, seed, specs, decode=True, **options):
    """Open a bench and code frames back to back, checking every one against the model"""
    bench, rng, allocator = await open_bench(dut, seed, **options)
    jobs = await code_on(bench, allocator, specs(rng) if callable(specs) else specs, decode=decode)
    return bench, jobs
