# Frame budget of the reference detector

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

import sqbmodel  # noqa: E402
from sqbmodel import gen  # noqa: E402
from sqbmodel.packer import CONV_PLANE8  # noqa: E402

from sqbtb import Testbench, env_flag  # noqa: E402
from sqbtb.builds import model_build  # noqa: E402
from sqbtb.network import Runner, check_map, run_jobs  # noqa: E402

FRAME_WIDTH = 640
FRAME_HEIGHT = 360
MAX_WIDTH = 640
MAX_HEIGHT = 1023
FRAME_BUDGET = 7_500_000
CANDIDATE_TARGET = 300
SEED = 61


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


def candidate_threshold(build, network, desc, image):
    """Pick CAND_THRESH so that a few hundred cells, well under the cap, become candidates."""
    result = sqbmodel.run_job(build, network, desc, image, sqbmodel.FrameState())
    scores = np.sort(result.scores[0].ravel())[::-1]
    return int(scores[min(CANDIDATE_TARGET, len(scores) - 1)])


@cocotb.test(skip=not env_flag("SQB_LONG"))
async def reference_detector_frame(dut):
    """The reference detector over the 640x360 pyramid fits 7.5 M cycles.

    One full-size scale runs through the block and is checked against the model.
    Each layer's measured cycles are then scaled to every pyramid scale by the
    ratio of its issue count at that scale to its issue count at full size. The
    issue count is groups x output pixels x chunks for binary and SCORE layers,
    and groups x rows x tiles x 8 for the plane layer. The job's fixed overhead
    (total cycles minus the sum of layer cycles) is added once per scale, and the
    scales are summed.
    """
    build = model_build()
    rng = np.random.default_rng(SEED)
    network = gen.reference_detector(rng, build)
    image = gen.random_frame(rng, FRAME_HEIGHT, FRAME_WIDTH)

    # Size the pyramid and check each scale is a legal job
    scales = pyramid(build, network)
    for scale, width, height, _ in scales:
        assert 1 <= width <= MAX_WIDTH and 1 <= height <= MAX_HEIGHT, \
            f"scale {scale} frame {width}x{height} is outside the descriptor limits"
        assert gen.fits(build, network, width, height), \
            f"scale {scale} ({width}x{height}) would be rejected"

    # Choose a threshold that leaves the candidate list untruncated
    tb = Testbench(dut, seed=SEED, read_latency=120, r_stall=0.3, b_stall=0.3)
    runner = Runner(tb, build, network)
    desc = runner.descriptor(FRAME_WIDTH, FRAME_HEIGHT)
    runner.cand_thresh = candidate_threshold(build, network, desc, image)

    # Run the full-size scale
    await tb.start(watchdog=5_000_000, cand_thresh=runner.cand_thresh)
    await runner.program()
    tb.log.info("%d scales from %dx%d, CAND_THRESH %d; running the full-size scale",
                len(scales), FRAME_WIDTH, FRAME_HEIGHT, runner.cand_thresh)
    start = tb.cycle
    (job,) = await run_jobs(tb, runner, [(desc, image)], timeout=3_000_000, check_maps=False)
    tb.log.info("job finished after %d cycles, %d candidates", tb.cycle - start,
                len(job.result.candidates))

    # Check the score map
    score_map = job.result.layers[-1].map
    assert not await check_map(tb, score_map, "score map"), "the score map differs from the model"
    count = len(job.result.candidates)
    assert 0 < count < 1024, f"{count} candidates leave the candidate check without a case"

    # Read the counters
    layers = len(network.layers)
    perf = await tb.regs.perf(layers=network.base + layers)
    measured = perf["layer"][network.base:network.base + layers]
    overhead = perf["total"] - sum(measured)
    tb.log.info("total %d, issue %d, stalls weight %d input %d credit %d bank %d, largest gap %d",
                perf["total"], perf["issue"], perf["stall_weight"], perf["stall_input"],
                perf["stall_credit"], perf["stall_bank"], perf["max_gap"])

    # Compare the full-size layers with their ideal issue counts
    full = scales[0][3]
    print("full-size layer cycles against ideal issue counts:")
    for position, (layer, cycles, issues) in enumerate(zip(network.layers, measured, full)):
        print(f"  layer {position} opcode {layer.opcode} k{layer.k} {layer.cin}->{layer.cout}: "
              f"{cycles} cycles, {issues} issues, {issues / cycles:.3f} issues per cycle")
    print(f"  job total {perf['total']} cycles, layers {sum(measured)}, overhead {overhead}, "
          f"issued {perf['issue']} of {sum(full)}")

    # Scale the measured layers over the pyramid
    fixed = max(overhead, 0)
    frame = 0
    print("pyramid estimate:")
    for scale, width, height, issues in scales:
        cycles = fixed + sum(measured[n] * issues[n] / full[n] for n in range(layers))
        frame += cycles
        print(f"  scale {scale:2d} {width:3d}x{height:3d}: {sum(issues):8d} issues, "
              f"{cycles:10.0f} cycles")
    print(f"measured frame: {frame:.0f} cycles over {len(scales)} scales "
          f"(target {FRAME_BUDGET}), {frame * 2.222e-6:.2f} ms at 450 MHz")
    tb.log.info("frame estimate %.0f cycles against %d", frame, FRAME_BUDGET)

    assert perf["layers"] == layers, f"{perf['layers']} layers completed, expected {layers}"
    assert all(cycles > 0 for cycles in measured), f"a layer counter reads 0: {measured}"
    assert perf["issue"] == sum(full), \
        f"{perf['issue']} vectors issued, the loop nest gives {sum(full)}"
    assert frame <= FRAME_BUDGET, f"frame takes {frame:.0f} cycles, above {FRAME_BUDGET}"
