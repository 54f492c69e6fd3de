# HDR block frames against the model

import cocotb
import numpy as np

from hdrmodel import Globals, natural_scene, typical_curves
from hdrtb import (Allocator, HdrBench, Reason, check_output, check_reads, describe, make_job, ordering, place,
                   predict)

FRAME_GAP = 32


async def setup(dut, seed, watchdog=600_000):
    bench = HdrBench(dut, seed=seed)
    await bench.start(watchdog=watchdog)
    rng = np.random.default_rng(seed)
    return bench, rng


async def program(bench, jobs):
    for bank in sorted({job.frame.bank for job in jobs}):
        await bench.program_curves(bank, next(job.curves for job in jobs if job.frame.bank == bank))


async def push_all(bench, jobs):
    """Push every frame, waiting for a completion whenever the queue is full"""
    done = 0
    written = None
    for job in jobs:
        if job.globals_ != written:
            await bench.program_globals(job.globals_)
            written = job.globals_
        while True:
            reason = await bench.push(job)
            if reason == Reason.ACCEPTED:
                break
            assert reason == Reason.FULL, f"{describe(job)} refused with reason {reason}"
            done = (await bench.wait_frames(done + 1))["COUNT"]
    return await bench.wait_frames(len(jobs))


def verify(bench, jobs):
    problems = []
    for job in jobs:
        problems += check_output(bench, job)
    problems += check_reads(bench, jobs)
    problems += [f"AXI: {text}" for text in bench.dram.violations[:4]]
    for line in problems:
        bench.log.error("%s", line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    for job in jobs:
        bench.log.info("%s matches the model", describe(job))


async def run_independent(dut, seed, specs):
    """Frames with their own inputs and references, pushed back to back"""
    bench, rng = await setup(dut, seed)
    allocator = Allocator(rng)
    jobs = []
    for frame_id, spec in enumerate(specs):
        job = make_job(rng, frame_id=0x100 * seed + frame_id, **spec)
        place(bench, job, allocator, rng=rng)
        predict(job)
        jobs.append(job)
    await program(bench, jobs)
    done = await push_all(bench, jobs)
    assert done["FRAME_ID"] == jobs[-1].frame.frame_id, f"DONE_STATUS names frame {done['FRAME_ID']}"
    verify(bench, jobs)
    return bench, jobs


@cocotb.test()
async def test_one_exposure(dut):
    await run_independent(dut, 1, [dict(width=32, height=8, exposures=1, cfa=0)])


@cocotb.test()
async def test_two_exposures(dut):
    await run_independent(dut, 2, [dict(width=32, height=10, exposures=2, cfa=1, ref_enable=True)])


@cocotb.test()
async def test_three_exposures(dut):
    await run_independent(dut, 3, [dict(width=48, height=8, exposures=3, cfa=2)])


@cocotb.test()
async def test_cfa_phases(dut):
    await run_independent(dut, 4, [dict(width=16, height=8, exposures=1 + cfa % 3, cfa=cfa, ref_enable=cfa % 2 == 1,
                                        globals_=Globals(black=(70, 50, 40, 90), sat_level=3900, dark_level=80,
                                                         sigma_k=0x60))
                                   for cfa in range(4)])


@cocotb.test()
async def test_reference_on_off(dut):
    bench, rng = await setup(dut, 5)
    allocator = Allocator(rng)
    first = make_job(rng, 24, 8, exposures=2, cfa=3, ref_enable=True, frame_id=0x51)
    second = make_job(rng, 24, 8, exposures=2, cfa=3, ref_enable=False, frame_id=0x52)
    second.raws = first.raws
    jobs = [first, second]
    for job in jobs:
        place(bench, job, allocator, rng=rng)
        predict(job)
    await program(bench, jobs)
    await push_all(bench, jobs)
    verify(bench, jobs)
    assert not np.array_equal(first.expected.out, second.expected.out), "the reference changed nothing"


@cocotb.test()
async def test_width_not_multiple_of_eight(dut):
    await run_independent(dut, 6, [dict(width=38, height=8, exposures=2, cfa=1, ref_enable=True),
                                   dict(width=22, height=10, exposures=3, cfa=2)])


@cocotb.test()
async def test_smallest_frame(dut):
    await run_independent(dut, 7, [dict(width=16, height=8, exposures=3, cfa=0, ref_enable=True),
                                   dict(width=16, height=8, exposures=1, cfa=3)])


@cocotb.test()
async def test_chained_queue(dut):
    """Four queued frames of a static noisy scene, each taking the previous output as its reference"""
    bench, rng = await setup(dut, 8)
    allocator = Allocator(rng)
    width, height = 24, 8
    radiance = natural_scene(height, width, np.random.default_rng(80), peak=3000.0)
    curves = typical_curves(read_noise=3.0)
    jobs = []
    for index in range(4):
        previous = jobs[-1] if jobs else None
        job = make_job(rng, width, height, exposures=2, cfa=1, ref_enable=previous is not None, frame_id=0x80 + index,
                       curves=curves, radiance=radiance, ref=previous.expected.out if previous else None)
        place(bench, job, allocator, ref_buffer=previous.place.streams["OUT"] if previous else None, rng=rng)
        predict(job)
        jobs.append(job)
    await program(bench, jobs)
    await push_all(bench, jobs)
    verify(bench, jobs)

    # Reads of a frame only after the previous frame's last write response
    first_read, last_write = ordering(bench, jobs)
    gaps = []
    for previous, job in zip(jobs, jobs[1:]):
        start, end = first_read[job.frame.frame_id], last_write[previous.frame.frame_id]
        assert start > end, f"frame {job.frame.frame_id} read at cycle {start}, before the last write response " \
                            f"of frame {previous.frame.frame_id} at cycle {end}"
        gaps.append(start - end)
    bench.log.info("frame gaps %s cycles", gaps)
    assert max(gaps) <= FRAME_GAP, f"frame gaps {gaps} exceed {FRAME_GAP} cycles"


@cocotb.test()
async def test_wide_frame(dut):
    await run_independent(dut, 9, [dict(width=640, height=8, exposures=3, cfa=1, ref_enable=True)])
