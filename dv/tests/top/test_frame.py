# Reference detector over the frame pyramid

import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

import sqbmodel  # noqa: E402
from sqbmodel import gen  # noqa: E402
from sqbmodel.packer import CONV_PLANE8, Network, table_writes  # noqa: E402

from sqbtb import CAND_BASE, EVQ_BASE, FRAME_BASE, Testbench, env_flag  # noqa: E402
from sqbtb.builds import model_build  # noqa: E402
from sqbtb.network import Job, Runner, check_candidates, check_map, load_frame  # noqa: E402
from sqbtb.regs import CAND_BYTES, CAND_CAP  # noqa: E402
from sqbtb.ring import EventEntry  # noqa: E402

FRAME_WIDTH = 640
FRAME_HEIGHT = 360
MAX_WIDTH = 640
MAX_HEIGHT = 1023
FRAME_BUDGET = 7_500_000
CLOCK_MHZ = 450
CANDIDATE_TARGET = 400
SEED = 61

JOB_RING = 32
EVENT_QUEUE = 64
FRAME_SPACING = 0x4_0000
CHECK_CAND_BASE = CAND_BASE + CAND_CAP * CAND_BYTES
PREFIX_START = 4
JOB_TIMEOUT = 2_000_000
WATCHDOG = 16_000_000
NO_CANDIDATES = 0x7FFF


def ceil_div(numerator, denominator):
    return -(-numerator // denominator)


def pyramid_sizes(width, height):
    """Frame sizes of scale i, floor(size / 1.2**i), in exact integer arithmetic."""
    scale = 0
    while True:
        yield scale, width * 5 ** scale // 6 ** scale, height * 5 ** scale // 6 ** scale
        scale += 1


def layer_issues(build, network, width, height):
    """Per layer (issue count, output width, output height) from the loop nest."""
    shapes = []
    for layer in network.layers:
        conv_w = ceil_div(width, layer.s)
        conv_h = ceil_div(height, layer.s)
        groups = ceil_div(layer.cout, build.lanes)
        if layer.opcode == CONV_PLANE8:
            issues = groups * conv_h * ceil_div(conv_w, 8) * 8
        else:
            chunks = ceil_div(layer.k * layer.k * (layer.cin // 32), build.vec_bits // 32)
            issues = groups * conv_w * conv_h * chunks
        width, height = (conv_w // 2, conv_h // 2) if layer.pool else (conv_w, conv_h)
        shapes.append((issues, width, height))
    return shapes


def pyramid(build, network):
    """Every scale whose final map is at least 1x1, with its per-layer issue counts."""
    scales = []
    for scale, width, height in pyramid_sizes(FRAME_WIDTH, FRAME_HEIGHT):
        shapes = layer_issues(build, network, width, height)
        if shapes[-1][1] < 1 or shapes[-1][2] < 1:
            return scales
        scales.append((scale, width, height, [issues for issues, _, _ in shapes]))


def scale_image(frame, width, height):
    """Nearest-neighbour decimation of the full frame to one pyramid scale."""
    rows = np.arange(height) * frame.shape[0] // height
    columns = np.arange(width) * frame.shape[1] // width
    return np.ascontiguousarray(frame[rows][:, columns])


def prefix_network(network, start):
    """The first two layers alone, so that both of their maps survive the job."""
    layers = [network.layers[0].replace(), network.layers[1].replace(last=1)]
    return Network(layers, network.weights[:2], network.thresholds[:2], start)


def model_job(build, network, desc, image, frame, cand_thresh, index):
    return sqbmodel.run_job(build, network, desc, image, frame, cand_thresh=cand_thresh, index=index)


def candidate_threshold(build, network, descriptors, images):
    """Pick CAND_THRESH so that a few hundred cells of the whole frame, well under the cap, pass."""
    frame = sqbmodel.FrameState()
    scores = []
    for index, (desc, image) in enumerate(zip(descriptors, images)):
        result = model_job(build, network, desc, image, frame, NO_CANDIDATES, index)
        frame = result.frame
        scores.append(result.scores[0].ravel())
    ranked = np.sort(np.concatenate(scores))[::-1]
    return int(ranked[min(CANDIDATE_TARGET, len(ranked) - 1)])


def check_event(tb, job, slot):
    """Compare an event with the model's, wrap bit included, and return the differences."""
    want = job.result.event
    errors = []
    if job.event.raw & 0xBFFFFFFF != want & 0xBFFFFFFF:
        errors.append(f"event {job.event} (0x{job.event.raw:08x}), expected {EventEntry(want)}")
    if job.event.wrap != int(slot == tb.events.size - 1):
        errors.append(f"event in slot {slot} has wrap {job.event.wrap}")
    return errors


async def wait_job(tb, job):
    """Wait for the job's event and check it and its candidate records."""
    slot = tb.events.head
    (job.event,) = await tb.events.wait(1, timeout=JOB_TIMEOUT)
    errors = check_event(tb, job, slot)
    if check_candidates(tb, job.result.candidates):
        errors.append("candidate records differ")
    return errors


def event_writes(tb):
    return tb.dram.writes_in(EVQ_BASE, EVQ_BASE + 4 * tb.events.size)


def candidate_writes(tb, base):
    return tb.dram.writes_in(base, base + CAND_CAP * CAND_BYTES)


async def timed_frame(tb, runner, plan, failures):
    """Post every scale at once and measure the frame from the first start to the last event."""
    build, network = runner.build, runner.network
    jobs = []
    frame = runner.frame
    first_write = len(event_writes(tb))

    # Place each scale and its expectation
    for number, (scale, width, height, image) in enumerate(plan):
        desc = runner.descriptor(width, height, scale=scale, frame_start=int(number == 0),
                                 frame_base=FRAME_BASE + number * FRAME_SPACING)
        load_frame(tb, image, base=desc.frame_base)
        index = (tb.jobs.producer + number) % tb.jobs.size
        job = Job(desc, image, model_job(build, network, desc, image, frame, runner.cand_thresh,
                                          index), index)
        frame = job.result.frame
        jobs.append(job)
    runner.frame = frame
    expected = sum(len(job.result.candidates) for job in jobs)
    tb.log.info("timed frame: %d jobs, %d candidates expected", len(jobs), expected)

    # Post the whole pyramid with one producer write
    await tb.jobs.post(*[job.desc for job in jobs])
    posted = tb.dram.cycle

    # Find the first job's acceptance
    while True:
        polled = tb.dram.cycle
        if (await tb.regs.status())["BUSY"]:
            break
    started = polled
    tb.log.info("first job accepted %d cycles after the producer write", started - posted)

    # Collect the events in ring order
    wall = time.time()
    for job in jobs:
        errors = await wait_job(tb, job)
        writes = event_writes(tb)[first_write:]
        finished = writes[-1].cycle if writes else tb.dram.cycle
        tb.log.info("timed job %d (scale %d, %dx%d): event at cycle %d, %d candidates, %.0f s",
                    job.index, job.desc.scale, job.desc.width, job.desc.height,
                    finished - started, len(job.result.candidates), time.time() - wall)
        for text in errors:
            tb.log.error("timed job %d: %s", job.index, text)
            failures.append(f"timed job {job.index}: {text}")

    # Count event and candidate writes
    writes = event_writes(tb)[first_write:]
    if len(writes) != len(jobs):
        failures.append(f"timed frame: {len(writes)} event writes for {len(jobs)} jobs")
    records = len(candidate_writes(tb, CAND_BASE))
    if records != expected:
        failures.append(f"timed frame: {records} candidate writes, {expected} expected")
    return started, writes[-1].cycle, jobs


async def checked_job(tb, build, network, desc, image, frame, cand_thresh):
    """Post one job alone and wait for it, returning the job and its check results."""
    index = tb.jobs.producer
    job = Job(desc, image, model_job(build, network, desc, image, frame, cand_thresh, index), index)
    await tb.jobs.post(desc)
    errors = await wait_job(tb, job)
    return job, errors


async def check_maps(tb, job, positions, label):
    """Read the maps of the given layers through the debug window and count the wrong words."""
    wrong = 0
    for position in positions:
        run = job.result.layers[position]
        wrong += len(await check_map(tb, run.map, f"{label} layer {position} map"))
    return wrong


async def checked_frame(tb, runner, plan, failures):
    """Run each scale alone, read its counters and check the map of every layer."""
    build, network = runner.build, runner.network
    prefix = prefix_network(network, PREFIX_START)
    layers = len(network.layers)
    frame = sqbmodel.FrameState()
    totals = []
    words = 0
    wall = time.time()
    for number, (scale, width, height, image) in enumerate(plan):
        frame_base = FRAME_BASE + number * FRAME_SPACING
        load_frame(tb, image, base=frame_base)
        label = f"checked scale {scale}"

        # Run the whole network
        desc = runner.descriptor(width, height, scale=scale, frame_start=int(number == 0),
                                 frame_base=frame_base, cand_base=CHECK_CAND_BASE)
        job, errors = await checked_job(tb, build, network, desc, image, frame, runner.cand_thresh)
        frame = job.result.frame

        # Read its counters
        perf = await tb.regs.perf(layers=network.base + layers)
        measured = perf["layer"][network.base:network.base + layers]
        issues = sum(layer_issues(build, network, width, height)[n][0] for n in range(layers))
        totals.append(perf["total"])
        if perf["layers"] != layers:
            errors.append(f"{perf['layers']} layers completed, expected {layers}")
        if not all(measured):
            errors.append(f"a layer counter reads 0: {measured}")
        if perf["issue"] != issues:
            errors.append(f"{perf['issue']} vectors issued, the loop nest gives {issues}")

        # Check the last map of each bank
        wrong = await check_maps(tb, job, (layers - 2, layers - 1), label)
        words += sum(len(job.result.layers[n].map) for n in (layers - 2, layers - 1))

        # Run the first two layers alone and check their maps
        desc = runner.descriptor(width, height, scale=scale, frame_start=0, frame_base=frame_base,
                                 cand_base=CHECK_CAND_BASE, table_start=PREFIX_START)
        head, head_errors = await checked_job(tb, build, prefix, desc, image, frame,
                                              runner.cand_thresh)
        frame = head.result.frame
        errors += head_errors
        wrong += await check_maps(tb, head, (0, 1), label)
        words += sum(len(head.result.layers[n].map) for n in (0, 1))
        if wrong:
            errors.append(f"{wrong} map words differ")

        tb.log.info("%s (%dx%d): total %d, layers %s, issue %d, gap %d, %d candidates, %.0f s",
                    label, width, height, perf["total"], measured, perf["issue"], perf["max_gap"],
                    len(job.result.candidates), time.time() - wall)
        print(f"  scale {scale:2d} {width:3d}x{height:3d}: job {perf['total']:8d} cycles, "
              f"layers {measured}, largest gap {perf['max_gap']}", flush=True)
        for text in errors:
            tb.log.error("%s: %s", label, text)
            failures.append(f"{label}: {text}")

    # Count candidate writes
    expected = frame.count
    records = len(candidate_writes(tb, CHECK_CAND_BASE))
    if records != expected:
        failures.append(f"checked frame: {records} candidate writes, {expected} expected")
    return totals, words


@cocotb.test(skip=not env_flag("SQB_LONG"))
async def reference_detector_frame(dut):
    """The reference detector over the 640x360 pyramid fits 7.5 M cycles.

    A timed frame posts all scales at once, with the frame-start flag on the
    first, and measures the span from the first job's acceptance to the last
    event write. A checked frame then runs each scale alone, reads its counters,
    and reads the last map of each bank through the debug window. A second job
    per scale runs the first two layers alone, so that their maps can be read
    too. Events and candidate records of both frames are checked against the
    model.
    """
    wall = time.time()
    build = model_build()
    rng = np.random.default_rng(SEED)
    network = gen.reference_detector(rng, build)
    image = gen.random_frame(rng, FRAME_HEIGHT, FRAME_WIDTH)

    # Size the pyramid and check each scale is a legal job
    scales = pyramid(build, network)
    prefix = prefix_network(network, PREFIX_START)
    plan = []
    for scale, width, height, _ in scales:
        assert 1 <= width <= MAX_WIDTH and 1 <= height <= MAX_HEIGHT, \
            f"scale {scale} frame {width}x{height} is outside the descriptor limits"
        assert gen.fits(build, network, width, height), \
            f"scale {scale} ({width}x{height}) would be rejected"
        assert gen.fits(build, prefix, width, height), \
            f"scale {scale} ({width}x{height}) would be rejected by the two-layer network"
        plan.append((scale, width, height, scale_image(image, width, height)))
    assert len(plan) < JOB_RING, f"{len(plan)} scales do not fit a ring of {JOB_RING}"

    # Choose a threshold that leaves the candidate list untruncated
    tb = Testbench(dut, seed=SEED, read_latency=120, r_stall=0.3, b_stall=0.3)
    runner = Runner(tb, build, network)
    descriptors = [runner.descriptor(width, height, scale=scale, frame_start=int(number == 0))
                   for number, (scale, width, height, _) in enumerate(plan)]
    runner.cand_thresh = candidate_threshold(build, network, descriptors,
                                             [entry[3] for entry in plan])
    tb.log.info("%d scales from %dx%d, CAND_THRESH %d", len(plan), FRAME_WIDTH, FRAME_HEIGHT,
                runner.cand_thresh)

    # Program the network and its two-layer prefix
    await tb.start(job_ring=JOB_RING, event_queue=EVENT_QUEUE, watchdog=WATCHDOG,
                   cand_thresh=runner.cand_thresh)
    await runner.program()
    for offset, value in table_writes(prefix):
        await tb.regs.write_addr(offset, value)

    # Measure the frame
    failures = []
    started, finished, jobs = await timed_frame(tb, runner, plan, failures)
    span = finished - started
    candidates = sum(len(job.result.candidates) for job in jobs)
    tb.log.info("timed frame: %d cycles from the first start to the last event", span)

    # Check every scale alone
    totals, words = await checked_frame(tb, runner, plan, failures)
    tb.check_axi()
    if tb.events.overwrites:
        failures.append("an event was written over a valid slot")

    # Report the figures
    print(f"measured frame: {span} cycles from the first job's start to the last event "
          f"over {len(plan)} scales (target {FRAME_BUDGET}), "
          f"{span / CLOCK_MHZ / 1000:.2f} ms at {CLOCK_MHZ} MHz", flush=True)
    print(f"sum of PERF_TOTAL over the checked frame's jobs: {sum(totals)} cycles, "
          f"timed span minus this sum {span - sum(totals)} cycles", flush=True)
    print(f"checked: {len(jobs)} events and {candidates} candidate records in each of two frames, "
          f"{words} map words through the debug window, wall time {time.time() - wall:.0f} s",
          flush=True)

    for text in failures:
        tb.log.error("%s", text)
    assert not failures, f"{len(failures)} checks failed: " + "; ".join(failures[:8])
    assert span <= FRAME_BUDGET, f"frame takes {span} cycles, above {FRAME_BUDGET}"
