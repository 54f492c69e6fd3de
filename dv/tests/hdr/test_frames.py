# HDR block frames against the model

import cocotb
import numpy as np

from hdrmodel import Frame, Globals, expose, natural_scene, run_frame, typical_curves
from hdrtb import (Allocator, HdrBench, Reason, check_output, check_reads, describe, make_job, ordering, place,
                   predict, read_output)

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
    """The same exposures with the reference off, then on with a reference near the filtered frame"""
    bench, rng = await setup(dut, 5)
    allocator = Allocator(rng)
    plain = make_job(rng, 24, 8, exposures=2, cfa=3, ref_enable=False, frame_id=0x51)
    predict(plain)
    nearby = np.clip(plain.expected.out.astype(np.int64) + rng.integers(-24, 25, size=plain.expected.out.shape), 0, 4095)
    blended = make_job(rng, 24, 8, exposures=2, cfa=3, ref_enable=True, frame_id=0x52, ref=nearby)
    blended.raws = plain.raws
    jobs = [plain, blended]
    for job in jobs:
        place(bench, job, allocator, rng=rng)
        predict(job)
    still = np.count_nonzero(blended.expected.alpha < 64)
    assert still > blended.expected.out.size // 2, f"only {still} pixels blend with the reference"
    assert not np.array_equal(plain.expected.out, blended.expected.out), "the reference changed nothing"
    await program(bench, jobs)
    await push_all(bench, jobs)
    verify(bench, jobs)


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


@cocotb.test()
async def test_static_scene_gain(dut):
    """Eight chained frames of a static noisy scene gain at least 6 dB of PSNR over their input"""
    bench, rng = await setup(dut, 10)
    allocator = Allocator(rng)
    width, height = 48, 24
    globals_ = Globals(black=(64, 60, 58, 66), sat_level=4000, dark_level=72, sigma_k=0x20)
    curves = typical_curves(read_noise=3.0, electrons_per_code=2.0)
    radiance = natural_scene(height, width, np.random.default_rng(3), peak=2500.0, floor=60.0)
    clean = run_frame(Frame(width=width, height=height), globals_, curves,
                      expose(radiance, 0x100, globals_.black)).cur
    noise = np.random.default_rng(11)
    jobs = []
    for index in range(8):
        previous = jobs[-1] if jobs else None
        job = make_job(rng, width, height, exposures=1, ref_enable=previous is not None, frame_id=0xA0 + index,
                       curves=curves, globals_=globals_, radiance=radiance,
                       ref=previous.expected.out if previous else None)
        job.raws = [expose(radiance, 0x100, globals_.black, 0, noise, read_noise=3.0, electrons_per_code=2.0)]
        place(bench, job, allocator, ref_buffer=previous.place.streams["OUT"] if previous else None, rng=rng)
        predict(job)
        jobs.append(job)
    await program(bench, jobs)
    await push_all(bench, jobs)
    verify(bench, jobs)

    def psnr(image):
        return 10.0 * np.log10(4095.0 ** 2 / np.mean((image.astype(float) - clean) ** 2))

    last = jobs[-1]
    gain = psnr(read_output(bench, last)) - psnr(last.expected.cur)
    bench.log.info("PSNR gain after eight frames: %.2f dB", gain)
    assert gain >= 6.0, f"PSNR gain {gain:.2f} dB"


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset inside a write burst with reads outstanding, an access right after it, then a clean frame"""
    bench, rng = await setup(dut, 11)
    allocator = Allocator(rng)
    old = make_job(rng, 128, 8, exposures=3, cfa=2, ref_enable=True, frame_id=0xB0)
    place(bench, old, allocator, rng=rng)
    predict(old)
    await program(bench, [old])
    await push_all_nowait(bench, [old])
    outstanding = await bench.wait_mid_burst(reads=4)
    bench.log.info("reset with %d read bursts outstanding inside a write burst", outstanding)

    value, resp, first = await bench.reset_with_access()
    bench.log.info("ID read from cycle %d after the reset: 0x%08x, response %d", first, value, resp)
    assert resp == 0 and value == 0x5148_4452, f"first access after reset answered 0x{value:08x}, response {resp}"
    assert first <= 1, f"the first access waited {first} cycles"

    old_out = bench.dram.fetch(old.place.streams["OUT"][0], old.place.streams["OUT"][1] * old.frame.height)
    await bench.write("INT_ENABLE", 0xF)
    await bench.write("CTRL", 1)
    new = make_job(rng, 40, 8, exposures=2, cfa=1, ref_enable=True, frame_id=0xB1)
    place(bench, new, allocator, rng=rng)
    predict(new)
    await program(bench, [new])
    await push_all(bench, [new])
    verify(bench, [new])
    stray = [hex(b.address) for b in bench.dram.writes
             if not (new.place.streams["OUT"][0] <= b.address < new.place.stats + 512)]
    assert not stray, f"writes after the reset outside the new frame: {stray[:4]}"
    assert bench.dram.fetch(old.place.streams["OUT"][0], len(old_out)) == old_out, "the old output changed"


async def push_all_nowait(bench, jobs):
    await bench.program_globals(jobs[0].globals_)
    for job in jobs:
        reason = await bench.push(job)
        assert reason == Reason.ACCEPTED, f"{describe(job)} refused with reason {reason}"
