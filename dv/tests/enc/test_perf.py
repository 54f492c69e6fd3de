# Encoder throughput, frame gap and performance counters

import os

import cocotb
import numpy as np

from encmodel import FLAG_CANDIDATE, IDR, P_FRAME
from enctb import make_job, open_bench, place, predict, push_accepted, run_jobs, verify
from enctb.frames import load_reference
from enctb.scenes import moved, regs, side_for, texture
from enctb.steps import code_on

LONG = os.environ.get("ENC_LONG", "0") not in ("", "0")
CYCLES_PER_MB = 1000
FRAME_GAP = 64


def frame_span(bench, job):
    """First read request and last write response of a frame, found by its source addresses"""
    low = min(job.src.luma, job.src.chroma)
    high = max(job.src.luma, job.src.chroma) + job.src.stride * job.height
    own = [cycle for cycle, address in bench.ar_starts if low <= address < high]
    assert own, f"frame {job.frame_id} issued no source read"
    first = own[0]
    later = [cycle for cycle, _ in bench.ar_starts if cycle > first]
    return first, later


async def measure(bench, job):
    """Code one frame alone and return its cycles from first AR to last B and its counters"""
    bench.clear_trace()
    await run_jobs(bench, [job])
    first = bench.ar_starts[0][0]
    last = bench.b_cycles[-1]
    counters = await bench.perf()
    return last - first + 1, counters


@cocotb.test()
async def test_counters(dut):
    """PERF_CYCLES spans the first AR to the last B, and PERF_DROPPED counts candidates past the reach"""
    bench, rng, allocator = await open_bench(dut, 301)
    width, height = 48, 32
    first = texture(width, height, 301)
    side = side_for(width, height)
    side["flags"] = FLAG_CANDIDATE
    side["mv_x"] = [3, 200, -129, 4, 0, 128]
    side["mv_y"] = [1, 0, 5, -97, 96, 0]
    intra = make_job(regs(frame_type=IDR, width=width, height=height), first, 1)
    place(bench, intra, allocator)
    inter = make_job(regs(frame_type=P_FRAME, frame_num=1, width=width, height=height, side_enable=True),
                     moved(first, 1, 0, 302), 2, side=side, ref=intra)
    place(bench, inter, allocator)
    for job in (intra, inter):
        cycles, counters = await measure(bench, job)
        bench.log.info("frame %d: %d cycles first AR to last B, counters %s", job.frame_id, cycles, counters)
        assert counters["PERF_CYCLES"] == cycles, f"PERF_CYCLES {counters['PERF_CYCLES']}, measured {cycles}"
        assert counters["PERF_WAIT_FETCH"] < cycles and counters["PERF_WAIT_STREAM"] < cycles
        assert counters["PERF_DROPPED"] == job.expected.dropped, \
            f"PERF_DROPPED {counters['PERF_DROPPED']}, model {job.expected.dropped}"
    assert inter.expected.dropped == 4, "the side records do not drop four candidates in the model"
    held = await bench.perf()
    await bench.cycles(500)
    assert await bench.perf() == held, "the counters moved while idle"
    verify(bench, [intra, inter])


@cocotb.test()
async def test_frame_gap(dut):
    """Queued frames start within 64 cycles of the previous frame's last write response"""
    bench, rng, allocator = await open_bench(dut, 310, r_stall=0.3, b_stall=0.0, request_stall=0.0)
    first = texture(32, 32, 310)
    specs = [(regs(frame_type=IDR, width=32, height=32), first, None)]
    planes = first
    for index in range(1, 4):
        planes = moved(planes, 1, index % 2, 310 + index)
        specs.append((regs(frame_type=P_FRAME, frame_num=index, width=32, height=32), planes, None))
    bench.clear_trace()
    jobs = await code_on(bench, allocator, specs)
    gaps = []
    for job in jobs[1:]:
        start, _ = frame_span(bench, job)
        last_b = max(cycle for cycle in bench.b_cycles if cycle < start)
        gaps.append(start - last_b)
    bench.log.info("frame gaps (last B to next first AR): %s cycles, target %d", gaps, FRAME_GAP)
    assert max(gaps) <= FRAME_GAP, f"frame gap {max(gaps)} cycles over {FRAME_GAP}"


def scene(shift):
    return texture(640, 360, 320, shift=shift, noise=4.0)


async def throughput(dut, frame_type):
    bench, rng, allocator = await open_bench(dut, 320, watchdog=20_000_000, r_stall=0.3, b_stall=0.0,
                                             request_stall=0.0)
    first = scene((0.0, 0.0))
    if frame_type == IDR:
        job = make_job(regs(frame_type=IDR, width=640, height=360, qp=26), first, 1)
    else:
        count = 40 * 23
        side = side_for(640, 360)
        side["flags"] = FLAG_CANDIDATE
        side["mv_x"] = 5 + (np.arange(count) % 3) - 1
        side["mv_y"] = 2
        intra = predict(make_job(regs(frame_type=IDR, width=640, height=360, qp=26), first, 0))
        job = make_job(regs(frame_type=P_FRAME, frame_num=1, width=640, height=360, qp=26, side_enable=True),
                       scene((1.25, 0.5)), 2, side=side, ref=(intra.rec_y, intra.rec_uv))
        load_reference(bench, job, allocator)
    place(bench, job, allocator, ref_planes=job.ref_planes)
    cycles, counters = await measure(bench, job)
    per_mb = cycles / job.count
    bench.log.info("%s 640x360 QP 26: %d cycles, %.1f cycles per MB (target %d), counters %s, done %s",
                   "IDR" if frame_type == IDR else "P", cycles, per_mb, CYCLES_PER_MB, counters, job.done)
    verify(bench, [job], decode=frame_type == IDR)
    assert per_mb <= CYCLES_PER_MB, f"{per_mb:.1f} cycles per MB over the target of {CYCLES_PER_MB}"


@cocotb.test(skip=not LONG)
async def test_throughput_i_frame(dut):
    await throughput(dut, IDR)


@cocotb.test(skip=not LONG)
async def test_throughput_p_frame(dut):
    await throughput(dut, P_FRAME)
