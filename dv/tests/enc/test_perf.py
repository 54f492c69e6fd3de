# Encoder throughput, frame gap and performance counters

import os

import cocotb
import numpy as np

from encmodel import FLAG_CANDIDATE, IDR, P_FRAME
from enctb import describe, make_job, new_jobs, open_bench, place, predict, run_jobs, verify
from enctb.frames import first_difference, load_reference, mb_columns, mb_rows, parameter_sets, read_stream
from enctb.scenes import moved, regs, side_for, texture
from h264_decode import DecodeError, decode

LONG = os.environ.get("ENC_LONG", "0") not in ("", "0")
FULL_SIZE = LONG or os.environ.get("ENC_FULL_SIZE", "0") not in ("", "0")
CYCLES_PER_MB = 1000
FRAME_GAP = 64


def frame_start(bench, job):
    """Cycle of a frame's first read request, found by its source addresses"""
    spans = [(job.src.luma, job.src.luma + job.src.stride * job.height),
             (job.src.chroma, job.src.chroma + job.src.stride * job.height // 2)]
    own = [cycle for cycle, address in bench.ar_starts if any(low <= address < high for low, high in spans)]
    assert own, f"frame {job.frame_id} issued no source read"
    return own[0]


async def measure(bench, job):
    """Code one frame alone and return its cycles from first AR to last B and its counters"""
    bench.clear_trace()
    await run_jobs(bench, [job], timeout=4_000_000 + 2 * CYCLES_PER_MB * job.count)
    first = bench.ar_starts[0][0]
    last = bench.b_cycles[-1]
    counters = await bench.perf()
    return last - first + 1, counters


@cocotb.test()
async def test_counters(dut):
    """PERF_CYCLES covers the first AR to the last B within the specified bounds, and PERF_DROPPED counts
    candidates past the reach"""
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
    assert inter.expected.dropped == 5, "the side records do not drop five candidates in the model"
    problems = []
    for job in (intra, inter):
        cycles, counters = await measure(bench, job)
        bench.log.info("frame %d: %d cycles first AR to last B, counters %s", job.frame_id, cycles, counters)
        # The count runs from the cycle after the take, before the first read, to the completion, at
        # most 8 cycles after the last write response. The take comes at most FRAME_GAP cycles
        # before the first read, as the frame gap target bounds it.
        if not cycles <= counters["PERF_CYCLES"] <= cycles + 8 + FRAME_GAP:
            problems.append(f"frame {job.frame_id}: PERF_CYCLES {counters['PERF_CYCLES']}, first AR to last B "
                            f"{cycles}, allowed up to {cycles + 8 + FRAME_GAP}")
        if counters["PERF_WAIT_FETCH"] >= cycles or counters["PERF_WAIT_STREAM"] >= cycles:
            problems.append(f"frame {job.frame_id}: a wait counter exceeds the frame's cycles")
        if counters["PERF_DROPPED"] != job.expected.dropped:
            problems.append(f"frame {job.frame_id}: PERF_DROPPED {counters['PERF_DROPPED']}, "
                            f"model {job.expected.dropped}")
    held = await bench.perf()
    await bench.cycles(500)
    if await bench.perf() != held:
        problems.append("the counters moved while idle")
    for line in problems:
        bench.log.error("%s", line)
    verify(bench, [intra, inter])
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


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
    jobs = new_jobs(bench, allocator, specs)
    await run_jobs(bench, jobs)
    gaps = []
    for job in jobs[1:]:
        # The frame before completes at its last write response, and no read of this frame comes earlier
        source = frame_start(bench, job)
        last_b = max(cycle for cycle in bench.b_cycles if cycle < source)
        start = min(cycle for cycle, _ in bench.ar_starts if cycle > last_b)
        gaps.append(start - last_b)
    bench.log.info("frame gaps (last B to next first AR): %s cycles, target %d", gaps, FRAME_GAP)
    verify(bench, jobs)
    assert max(gaps) <= FRAME_GAP, f"frame gap {max(gaps)} cycles over {FRAME_GAP}"


def scene(width, height, shift):
    return texture(width, height, 320, shift=shift, noise=4.0)


def decode_after(bench, intra, job):
    """Decode the model's IDR stream and the block's P stream, and compare with the model"""
    units = [parameter_sets(job.regs) + intra.stream, read_stream(bench, job, job.done["DONE_BYTES"])]
    try:
        decoded = decode(units)
    except DecodeError as error:
        return [f"decoder: {error}"]
    if len(decoded) != 2:
        return [f"decoder returned {len(decoded)} of 2 frames"]
    (ref_luma, _), (luma, chroma) = decoded
    if not np.array_equal(ref_luma, intra.rec_y):
        return ["decoded IDR luma differs from the model"]
    if not np.array_equal(luma, job.expected.rec_y):
        return [f"{describe(job)}: decoded luma differs at {first_difference(luma, job.expected.rec_y)}"]
    if not np.array_equal(chroma, job.expected.rec_uv):
        return [f"{describe(job)}: decoded chroma differs at {first_difference(chroma, job.expected.rec_uv)}"]
    return []


async def throughput(dut, frame_type, width=640, height=360):
    count = mb_columns(width) * mb_rows(height)
    bench, rng, allocator = await open_bench(dut, 320, watchdog=4 * CYCLES_PER_MB * count, r_stall=0.3,
                                             b_stall=0.0, request_stall=0.0)
    first = scene(width, height, (0.0, 0.0))
    intra = None
    if frame_type == IDR:
        job = make_job(regs(frame_type=IDR, width=width, height=height, qp=26), first, 1)
    else:
        side = side_for(width, height)
        side["flags"] = FLAG_CANDIDATE
        side["mv_x"] = 5 + (np.arange(count) % 3) - 1
        side["mv_y"] = 2
        bench.log.info("modelling the %dx%d IDR frame that the P frame predicts from", width, height)
        intra = predict(make_job(regs(frame_type=IDR, width=width, height=height, qp=26), first, 0))
        job = make_job(regs(frame_type=P_FRAME, frame_num=1, width=width, height=height, qp=26, side_enable=True),
                       scene(width, height, (1.25, 0.5)), 2, side=side, ref=(intra.rec_y, intra.rec_uv))
        load_reference(bench, job, allocator)
    bench.log.info("modelling %s", describe(job))
    place(bench, job, allocator, ref_planes=job.ref_planes)
    cycles, counters = await measure(bench, job)
    per_mb = cycles / job.count
    bench.log.info("%s: %d cycles first AR to last B, %.1f cycles per MB (target %d), counters %s, done %s",
                   describe(job), cycles, per_mb, CYCLES_PER_MB, counters, job.done)
    verify(bench, [job], decode=frame_type == IDR)
    if intra is not None:
        problems = decode_after(bench, intra, job)
        assert not problems, problems[0]
        bench.log.info("%s matches the decoder", describe(job))
    assert per_mb <= CYCLES_PER_MB, f"{per_mb:.1f} cycles per MB over the target of {CYCLES_PER_MB}"


@cocotb.test(skip=not FULL_SIZE)
async def test_throughput_i_frame(dut):
    await throughput(dut, IDR)


@cocotb.test(skip=not FULL_SIZE)
async def test_throughput_p_frame(dut):
    await throughput(dut, P_FRAME)


@cocotb.test(skip=not LONG)
async def test_throughput_p_frame_1080p(dut):
    await throughput(dut, P_FRAME, 1920, 1080)
