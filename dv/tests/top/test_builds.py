# Short networks on the other builds

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

from sqbmodel import gen  # noqa: E402
from sqbmodel.packer import CONV_BIN, CONV_PLANE8, SCORE, Layer  # noqa: E402

from sqbtb import Resp, Testbench  # noqa: E402
from sqbtb.builds import build_name, expected_build, model_build  # noqa: E402
from sqbtb.network import Runner, run_jobs  # noqa: E402


async def setup(dut, seed, **options):
    tb = Testbench(dut, seed=seed)
    await tb.start(watchdog=150_000, **options)
    tb.log.info("build %s: %s", build_name(), expected_build())
    return tb, Runner(tb, model_build(), cand_thresh=options.get("cand_thresh", 0))


async def run(tb, runner, rng, layers, width, height, **chain_options):
    network = gen.chain(rng, runner.build, layers, **chain_options)
    await runner.program(network)
    if network.layers[0].opcode == CONV_PLANE8:
        image = gen.random_frame(rng, height, width)
    else:
        image = gen.random_bits(rng, network.layers[0].cin, height, width)
    return await run_jobs(tb, runner, [(runner.descriptor(width, height), image)])


@cocotb.test()
async def build_register(dut):
    """BUILD reports the parameters of the file list."""
    tb, _ = await setup(dut, 61)
    assert await tb.build() == expected_build()


@cocotb.test()
async def binary_layers(dut):
    """CONV_BIN k1, k3 and k5 layers with pooling and stride, including 3x3 on 256 channels."""
    tb, runner = await setup(dut, 62)
    rng = np.random.default_rng(62)
    await run(tb, runner, rng, [Layer(CONV_BIN, k=3, cin=256, cout=64),
                                Layer(CONV_BIN, k=5, s=2, cout=32),
                                Layer(CONV_BIN, k=1, pool=2, cout=96)], 13, 9)


@cocotb.test()
async def plane_layer(dut):
    """CONV_PLANE8 k5 s2 with pooling, then a binary layer."""
    tb, runner = await setup(dut, 63)
    rng = np.random.default_rng(63)
    await run(tb, runner, rng, [Layer(CONV_PLANE8, k=5, s=2, pool=2, cout=64),
                                Layer(CONV_BIN, k=3, cout=32)], 37, 14)


@cocotb.test()
async def score_candidates(dut):
    """SCORE with the most channels the build allows, and its candidate records."""
    tb, runner = await setup(dut, 64, cand_thresh=-6)
    rng = np.random.default_rng(64)
    channels = min(runner.build.lanes, 16)
    (job,) = await run(tb, runner, rng, [Layer(CONV_BIN, k=3, cin=32, cout=64),
                                         Layer(SCORE, k=3, cout=channels, cand=1)], 11, 8)
    assert job.result.candidates, "no candidate in this case"
    tb.check_axi()


@cocotb.test()
async def reference_detector(dut):
    """The reference detector on one reduced scale."""
    tb, runner = await setup(dut, 65, cand_thresh=-40)
    rng = np.random.default_rng(65)
    network = gen.reference_detector(rng, runner.build)
    await runner.program(network)
    await run_jobs(tb, runner, [(runner.descriptor(48, 28), gen.random_frame(rng, 28, 48))])


@cocotb.test()
async def bank_limit(dut):
    """A map that fills more than a bank is rejected, and the debug window ends at SPAD_DEPTH."""
    tb, runner = await setup(dut, 66)
    rng = np.random.default_rng(66)
    depth = runner.build.spad_depth
    side = int((8 * depth) ** 0.5) + 8
    (job,) = await run(tb, runner, rng, [Layer(CONV_PLANE8, k=3, cout=32)], side, side)
    assert job.result.reject is not None, "the case fits the bank"
    if depth < 4096:
        await tb.regs.write("DBG_ADDR", depth * 8)
        _, resp = await tb.regs.read_raw(0x0054)
        assert resp == Resp.SLVERR, "debug read past SPAD_DEPTH was not refused"
        assert await tb.regs.read("DBG_ADDR") == depth * 8, "DBG_ADDR moved on a refused access"
