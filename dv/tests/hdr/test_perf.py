# HDR block throughput, frame gap and output backpressure

import os
import time
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles

from hdrtb import describe
from hdrtb.monitor import w_hold
from hdrtb.steps import load_curves, new_job, open_bench, push_accepted, verify

THROUGHPUT = 0.95
FRAME_GAP = 32
COUNTER_SLACK = 4
LONG = os.environ.get("HDR_LONG") == "1"
PUSH = 0x018

# The memory holds R in 30 % of its cycles at random, so at least a quarter of the due cycles must be seen stalled
R_STALL_SEEN = 0.25


def frame_span(monitor, job):
    """First read handshake and last write response of a frame, from the memory port"""
    inputs = []
    for name in job.used_streams():
        if name != "OUT":
            base, stride = job.place.streams[name]
            inputs.append((base, base + stride * job.frame.height))
    reads = [r for r in monitor.ar if any(low <= r.address < high for low, high in inputs)]
    requests = [cycle for cycle in monitor.ar_requests if cycle <= reads[0].cycle]
    out_base, out_stride = job.place.streams["OUT"]
    writes = [index for index, w in enumerate(monitor.aw)
              if out_base <= w.address < out_base + out_stride * job.frame.height
              or job.place.stats <= w.address < job.place.stats + 512]
    return {"first_request": requests[-1], "first_read": reads[0].cycle, "last_response": monitor.b[writes[-1]],
            "reads": reads, "writes": [monitor.aw[index] for index in writes]}


async def check_counters(bench, monitor, job, span):
    """PERF_CYCLES against the frame's span, for a frame pushed while the block was idle"""
    push = max(cycle for cycle, address in monitor.lite_aw if address == PUSH and cycle < span["first_request"])
    perf = {name: await bench.read(name) for name in ("PERF_CYCLES", "PERF_WAIT_E0", "PERF_WAIT_E1",
                                                        "PERF_WAIT_E2", "PERF_WAIT_REF", "PERF_WAIT_OUT")}
    shortest = span["last_response"] - span["first_request"]
    longest = span["last_response"] - push
    bench.log.info("PERF_CYCLES %d, span %d from the first read request, %d from the push; waits %s",
                   perf["PERF_CYCLES"], shortest, longest, {k: v for k, v in perf.items() if k != "PERF_CYCLES"})
    assert shortest - COUNTER_SLACK <= perf["PERF_CYCLES"] <= longest + COUNTER_SLACK, \
        f"PERF_CYCLES {perf['PERF_CYCLES']} outside [{shortest}, {longest}] +- {COUNTER_SLACK}"
    waits = [value for name, value in perf.items() if name != "PERF_CYCLES"]
    assert all(value <= perf["PERF_CYCLES"] for value in waits), f"a wait counter exceeds PERF_CYCLES: {perf}"
    return perf


async def throughput(dut, seed, width, height, watchdog):
    bench, monitor, rng, allocator = await open_bench(dut, seed, watchdog=watchdog, read_latency=120, r_stall=0.3,
                                                      request_stall=0.0)
    started = time.time()
    job = new_job(bench, rng, allocator, width, height, exposures=3, ref_enable=True, cfa=1, frame_id=0x5000 + seed)
    bench.log.info("%s prepared in %.0f s", describe(job), time.time() - started)
    await load_curves(bench, [job])
    await bench.program_globals(job.globals_)

    started = time.time()
    await push_accepted(bench, job)
    done = await bench.wait_frames(1, timeout=watchdog)
    assert done["FRAME_ID"] == job.frame.frame_id
    span = frame_span(monitor, job)
    cycles = span["last_response"] - span["first_read"]
    rate = width * height / cycles
    withheld = monitor.r_withheld / (monitor.r_withheld + monitor.r_beats)
    bench.log.info("%dx%d: %d cycles from the first AR to the last B, %.4f output pixels per cycle (target %.2f), "
                   "%.0f s of simulation; %d R beats, R withheld in %.1f %% of the cycles with data due, "
                   "rready low in %d", width, height, cycles, rate, THROUGHPUT, time.time() - started,
                   monitor.r_beats, 100 * withheld, monitor.r_ready_low)
    print(f"measured throughput {width}x{height}: {rate:.4f} pixels/cycle over {cycles} cycles")
    assert withheld >= R_STALL_SEEN, f"R withheld in only {100 * withheld:.1f} % of the cycles with data due"
    assert monitor.r_ready_low == 0, f"rready low in {monitor.r_ready_low} cycles with rvalid high"
    verify(bench, [job], every_job=[job])
    await check_counters(bench, monitor, job, span)
    assert monitor.irq_rises and monitor.irq_rises[-1] > span["last_response"], \
        "FRAME_DONE raised before the last write response"
    assert rate >= THROUGHPUT, f"throughput {rate:.4f} below {THROUGHPUT}"


@cocotb.test(skip=LONG)
async def test_throughput_640x360(dut):
    """Three exposures and the reference at 640x360 reach 0.95 output pixels per cycle"""
    await throughput(dut, 1, 640, 360, watchdog=2_000_000)


@cocotb.test(skip=not LONG)
async def test_throughput_1920x1080(dut):
    """Three exposures and the reference at 1920x1080 reach 0.95 output pixels per cycle"""
    await throughput(dut, 2, 1920, 1080, watchdog=8_000_000)


@cocotb.test(skip=LONG)
async def test_frame_gap(dut):
    """Each queued frame's first read request follows the previous frame's last write response within 32 cycles"""
    bench, monitor, rng, allocator = await open_bench(dut, 3, watchdog=600_000)
    jobs = [new_job(bench, rng, allocator, 96, 16, exposures=3, ref_enable=True, frame_id=0x5101),
            new_job(bench, rng, allocator, 48, 8, exposures=1, cfa=2, frame_id=0x5102),
            new_job(bench, rng, allocator, 64, 10, exposures=2, ref_enable=True, cfa=3, frame_id=0x5103),
            new_job(bench, rng, allocator, 16, 8, exposures=3, frame_id=0x5104)]
    await load_curves(bench, jobs)
    await bench.program_globals(jobs[0].globals_)
    for job in jobs[:3]:
        await push_accepted(bench, job)
    await bench.wait_frames(1)
    await push_accepted(bench, jobs[3])
    await bench.wait_frames(4)
    verify(bench, jobs, every_job=jobs)

    gaps = []
    pushes = [cycle for cycle, address in monitor.lite_aw if address == PUSH]
    for index, (previous, job) in enumerate(zip(jobs, jobs[1:])):
        before, after = frame_span(monitor, previous), frame_span(monitor, job)
        assert pushes[index + 1] < before["last_response"], \
            f"frame {job.frame.frame_id:#x} was pushed after the frame before it completed; enlarge that frame"
        gap = after["first_request"] - before["last_response"]
        assert gap > 0, f"frame {job.frame.frame_id:#x} requested a read {-gap} cycles before the last write " \
                        f"response of frame {previous.frame.frame_id:#x}"
        gaps.append(gap)
    bench.log.info("frame gaps %s cycles (target %d)", gaps, FRAME_GAP)
    print(f"measured frame gaps: {gaps} cycles")
    assert max(gaps) <= FRAME_GAP, f"frame gaps {gaps} exceed {FRAME_GAP} cycles"


@cocotb.test(skip=LONG)
async def test_output_backpressure(dut):
    """Width 640 with W held as the OUT buffer first fills and again during the flush rows"""
    bench, monitor, rng, allocator = await open_bench(dut, 4, watchdog=600_000)
    job = new_job(bench, rng, allocator, 640, 8, exposures=3, ref_enable=True, cfa=2, frame_id=0x5201)
    await load_curves(bench, [job])
    await bench.program_globals(job.globals_)
    hold = w_hold(bench)
    out_base, out_stride = job.place.streams["OUT"]
    first_hold, flush_hold = 3000, 6000

    await push_accepted(bench, job)
    await monitor.until(lambda m: m.writes_in(out_base, out_base + out_stride * job.frame.height),
                        timeout=100_000, what="the first output burst")
    bench.log.info("holding W for %d cycles at the first output burst", first_hold)
    hold.hold_for(first_hold)
    flush_row = out_base + out_stride * (job.frame.height - 2)
    await monitor.until(lambda m: m.writes_in(flush_row, flush_row + out_stride), timeout=200_000,
                        what="the first burst of the flush rows")
    bench.log.info("holding W for %d cycles in the flush rows", flush_hold)
    hold.hold_for(flush_hold)
    await bench.wait_frames(1)
    await ClockCycles(dut.clk, 100)
    verify(bench, [job])

    # Every beat of every row and the record exactly once
    span = frame_span(monitor, job)
    announced = sum(w.beats for w in span["writes"])
    assert announced == len(monitor.w_beats), f"{len(monitor.w_beats)} W beats against {announced} announced"
    assert monitor.r_ready_low == 0, f"rready low in {monitor.r_ready_low} cycles with rvalid high"
    beats = Counter()
    for burst in span["writes"]:
        for index in range(burst.beats):
            beats[burst.address + 16 * index] += 1
    row_beats = (job.frame.width + 7) // 8
    expected = {out_base + row * out_stride + 16 * index for row in range(job.frame.height) for index in range(row_beats)}
    expected |= {job.place.stats + 16 * index for index in range(17)}
    twice = sorted(address for address, count in beats.items() if count > 1)
    assert set(beats) == expected and not twice, \
        f"{len(expected - set(beats))} beats missing, {len(set(beats) - expected)} extra, {len(twice)} written twice"

    record = [(w.address - job.place.stats, w.beats) for w in span["writes"]
              if job.place.stats <= w.address < job.place.stats + 512]
    assert record == [(0, 16), (256, 1)], f"record bursts (offset, beats) {record}, expected 16 beats and 1 beat"

    perf = await check_counters(bench, monitor, job, span)
    least = (first_hold - 1024) + (flush_hold - 1024)
    assert perf["PERF_WAIT_OUT"] >= least, f"PERF_WAIT_OUT {perf['PERF_WAIT_OUT']} under {least} with W held"
    print(f"measured PERF_WAIT_OUT {perf['PERF_WAIT_OUT']} with W held {first_hold + flush_hold} cycles")
