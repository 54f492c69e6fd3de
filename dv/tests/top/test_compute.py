# Networks through sqb_top checked against the model

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

from sqbmodel import gen  # noqa: E402
from sqbmodel.packer import CONV_BIN, CONV_PLANE8, SCORE, Layer  # noqa: E402

from sqbtb import CAND_BASE, Testbench  # noqa: E402
from sqbtb.builds import model_build  # noqa: E402
from sqbtb.network import Runner, run_jobs  # noqa: E402


async def setup(dut, seed, watchdog=150_000, **options):
    tb = Testbench(dut, seed=seed)
    await tb.start(watchdog=watchdog, **options)
    return tb, Runner(tb, model_build(), cand_thresh=options.get("cand_thresh", 0))


def binary_input(rng, network, width, height):
    return gen.random_bits(rng, network.layers[0].cin, height, width)


async def one_network(tb, runner, network, width, height, rng, scales=1):
    """Run a network on one or more input sizes of one frame."""
    await runner.program(network)
    jobs = []
    for scale in range(scales):
        w = max(1, int(width / 1.2 ** scale))
        h = max(1, int(height / 1.2 ** scale))
        if network.layers[0].opcode == CONV_PLANE8:
            image = gen.random_frame(rng, h, w)
        else:
            image = binary_input(rng, network, w, h)
        jobs.append((runner.descriptor(w, h, scale=scale, frame_start=int(scale == 0)), image))
    return await run_jobs(tb, runner, jobs)


@cocotb.test()
async def one_layer_bin_end_to_end(dut):
    """One CONV_BIN layer from the job ring to the event queue."""
    tb, runner = await setup(dut, seed=11)
    rng = np.random.default_rng(11)
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=3, cin=32, cout=32)])
    await one_network(tb, runner, network, 12, 8, rng)
    perf = await tb.regs.perf(layers=1)
    tb.log.info("perf: total %d issue %d layer %d", perf["total"], perf["issue"], perf["layer"][0])
    assert perf["layers"] == 1 and perf["layer"][0] > 0


@cocotb.test()
@cocotb.parametrize(
    shape=[(1, 1, 64, 32, 0), (3, 1, 32, 32, 0), (5, 1, 32, 64, 0), (3, 2, 64, 32, 0),
           (1, 2, 256, 32, 2), (3, 1, 96, 64, 2), (5, 2, 32, 32, 2), (3, 1, 256, 32, 0),
           (1, 1, 32, 256, 0)])
async def conv_bin_shapes(dut, shape):
    """CONV_BIN over kernels, strides, channel counts and pooling."""
    k, s, cin, cout, pool = shape
    tb, runner = await setup(dut, seed=20 + k + s + cin)
    rng = np.random.default_rng(100 + k * 7 + s * 3 + cin + cout + pool)
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=k, s=s, pool=pool, cin=cin, cout=cout)])
    tb.log.info("CONV_BIN k%d s%d cin %d cout %d pool %d", k, s, cin, cout, pool)
    await one_network(tb, runner, network, 11, 7, rng)


@cocotb.test()
@cocotb.parametrize(shape=[(3, 1, 0, 32), (5, 1, 0, 32), (3, 2, 2, 64), (5, 2, 2, 32), (5, 1, 2, 96)])
async def conv_plane_shapes(dut, shape):
    """CONV_PLANE8 over kernels, strides and pooling, on a frame not a multiple of eight wide."""
    k, s, pool, cout = shape
    tb, runner = await setup(dut, seed=40 + k + s)
    rng = np.random.default_rng(200 + k * 5 + s * 3 + pool + cout)
    network = gen.chain(rng, runner.build, [Layer(CONV_PLANE8, k=k, s=s, pool=pool, cout=cout)])
    tb.log.info("CONV_PLANE8 k%d s%d pool %d cout %d", k, s, pool, cout)
    await one_network(tb, runner, network, 27, 11, rng)


@cocotb.test()
async def score_with_candidates(dut):
    """SCORE writes its scores to the bank and emits candidates above CAND_THRESH."""
    tb, runner = await setup(dut, seed=5, cand_thresh=-4)
    rng = np.random.default_rng(5)
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=3, cin=64, cout=32),
                                            Layer(SCORE, k=3, cout=5, cand=1)])
    jobs = await one_network(tb, runner, network, 13, 9, rng)
    assert jobs[0].result.candidates, "the case emits no candidate"


@cocotb.test()
async def candidate_cap_per_frame(dut):
    """The 1,024 cap runs across the scales of a frame, then the truncation flag is set."""
    tb, runner = await setup(dut, seed=6, cand_thresh=-32768)
    rng = np.random.default_rng(6)
    network = gen.chain(rng, runner.build, [Layer(SCORE, k=1, cin=32, cout=3, cand=1)],
                        bias_range=(200, 300))
    await runner.program(network)
    jobs = []
    for scale in range(3):
        jobs.append((runner.descriptor(32, 14, scale=scale, frame_start=int(scale == 0)),
                     binary_input(rng, network, 32, 14)))
    results = await run_jobs(tb, runner, jobs, check_maps=False)
    counts = [(job.event.count, job.event.truncated) for job in results]
    tb.log.info("frame counts %s", counts)
    assert counts[-1] == (1024, 1), f"cap not reached as expected: {counts}"
    highest = max(b.address for b in tb.dram.writes_in(CAND_BASE, CAND_BASE + 0x20000))
    assert highest < CAND_BASE + 64 * 1024, "a record was written past the cap"


@cocotb.test()
async def chain_plane_bin_score(dut):
    """A three-layer chain from luma to candidates."""
    tb, runner = await setup(dut, seed=7, cand_thresh=-12)
    rng = np.random.default_rng(7)
    network = gen.chain(rng, runner.build, [Layer(CONV_PLANE8, k=3, s=1, pool=2, cout=32),
                                            Layer(CONV_BIN, k=3, cout=64),
                                            Layer(SCORE, k=1, cout=4, cand=1)])
    await one_network(tb, runner, network, 30, 18, rng)


@cocotb.test()
async def reference_detector_reduced(dut):
    """The reference detector over three reduced pyramid scales of one frame."""
    tb, runner = await setup(dut, seed=8, cand_thresh=-40)
    rng = np.random.default_rng(8)
    network = gen.reference_detector(rng, runner.build)
    await one_network(tb, runner, network, 64, 36, rng, scales=3)


@cocotb.test()
@cocotb.parametrize(seed=[1, 2, 3, 4, 5, 6])
async def random_networks(dut, seed):
    """Random legal networks on fixed seeds."""
    tb, runner = await setup(dut, seed=seed)
    rng = np.random.default_rng(1000 + seed)
    width, height = int(rng.integers(8, 33)), int(rng.integers(4, 17))
    network = gen.random_network(rng, runner.build, width, height)
    tb.log.info("seed %d: %dx%d, layers %s", seed, width, height,
                [(layer.opcode, layer.k, layer.s, layer.pool, layer.cin, layer.cout)
                 for layer in network.layers])
    await one_network(tb, runner, network, width, height, rng)


@cocotb.test()
async def two_networks_in_one_table(dut):
    """Jobs alternate between two networks placed at different table starts."""
    tb, runner = await setup(dut, seed=9)
    rng = np.random.default_rng(9)
    first = gen.chain(rng, runner.build, [Layer(CONV_PLANE8, k=5, s=2, cout=32),
                                          Layer(CONV_BIN, k=1, cout=32)])
    second = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=3, cin=32, cout=64)], base=10,
                       thr_start=512, wt_start=4096)
    await runner.program(first)
    await runner.program(second)
    for network, width, height in ((first, 20, 12), (second, 9, 6), (first, 17, 9)):
        runner.network = network
        image = gen.random_frame(rng, height, width) if network is first else \
            binary_input(rng, network, width, height)
        await run_jobs(tb, runner, [(runner.descriptor(width, height), image)])
