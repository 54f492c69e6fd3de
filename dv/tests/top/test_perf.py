# Throughput targets from the performance counters

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

from sqbmodel import gen  # noqa: E402
from sqbmodel.packer import CONV_BIN, CONV_PLANE8, Layer  # noqa: E402

from sqbtb import Testbench, env_flag  # noqa: E402
from sqbtb.builds import model_build  # noqa: E402
from sqbtb.network import Runner, layer_macs, run_jobs  # noqa: E402

MAC_TARGET = 0.90
PLANE_TARGET = 0.9
GAP_TARGET = 96


async def setup(dut, seed, watchdog):
    tb = Testbench(dut, seed=seed, read_latency=120, r_stall=0.3, b_stall=0.3)
    await tb.start(watchdog=watchdog)
    return tb, Runner(tb, model_build())


async def plane_rate(dut, seed, k, s, pool, cout, width, height):
    tb, runner = await setup(dut, seed, watchdog=300_000)
    rng = np.random.default_rng(seed)
    network = gen.chain(rng, runner.build, [Layer(CONV_PLANE8, k=k, s=s, pool=pool, cout=cout)])
    await runner.program(network)
    tb.log.info("CONV_PLANE8 k%d s%d pool %d cout %d on %dx%d", k, s, pool, cout, width, height)
    (job,) = await run_jobs(tb, runner, [(runner.descriptor(width, height),
                                          gen.random_frame(rng, height, width))])
    cycles = (await tb.regs.perf(layers=network.base + 1))["layer"][network.base]
    run = job.result.layers[0]
    pixels = run.conv_w * run.conv_h * cout / runner.build.lanes
    rate = pixels / cycles if cycles else 0.0
    tb.log.info("plane rate: %.0f pixel-groups in %d cycles, %.3f per cycle (target %.2f)",
                pixels, cycles, rate, PLANE_TARGET)
    print(f"measured plane rate k{k} s{s} cout {cout} {width}x{height}: {rate:.3f} pixels/cycle/group")
    assert rate >= PLANE_TARGET, f"plane rate {rate:.3f} below {PLANE_TARGET}"


@cocotb.test()
async def plane_rate_reference_first_layer(dut):
    """The reference first layer at full width keeps at least 0.9 pixels per cycle per group."""
    await plane_rate(dut, 51, k=5, s=2, pool=2, cout=32, width=640, height=24)


@cocotb.test()
async def plane_rate_width_160(dut):
    """The k5 s2 first layer on a 160-pixel frame keeps the rate with the 32-row ring."""
    await plane_rate(dut, 52, k=5, s=2, pool=2, cout=32, width=160, height=40)


@cocotb.test()
async def plane_rate_unpooled_256(dut):
    """An unpooled plane layer with 256 output channels keeps the rate across 16 groups."""
    await plane_rate(dut, 53, k=3, s=1, pool=0, cout=256, width=64, height=12)


@cocotb.test()
async def layer_gap(dut):
    """The gap between layers stays within 96 cycles when the next first group is prefetched."""
    tb, runner = await setup(dut, 54, watchdog=300_000)
    rng = np.random.default_rng(54)
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=3, cin=32, cout=32),
                                            Layer(CONV_BIN, k=3, cout=64),
                                            Layer(CONV_BIN, k=1, cout=32)])
    await runner.program(network)
    width, height = 24, 16
    await run_jobs(tb, runner, [(runner.descriptor(width, height),
                                 gen.random_bits(rng, 32, height, width))])
    perf = await tb.regs.perf(layers=3)
    tb.log.info("layers %d, per layer %s, largest gap %d (target %d)", perf["layers"],
                perf["layer"], perf["max_gap"], GAP_TARGET)
    print(f"measured layer gap: {perf['max_gap']} cycles")
    assert perf["layers"] == 3
    assert 0 < perf["max_gap"] <= GAP_TARGET, f"layer gap {perf['max_gap']} cycles"


@cocotb.test(skip=not env_flag("SQB_LONG"))
async def mac_efficiency_3x3_256(dut):
    """A 3x3, 256-to-256 layer on a 40x30 map reaches 90 % of peak binary MACs."""
    tb, runner = await setup(dut, 55, watchdog=20_000_000)
    rng = np.random.default_rng(55)
    network = gen.chain(rng, runner.build, [Layer(CONV_BIN, k=3, cin=256, cout=256)])
    await runner.program(network)
    width, height = 40, 30
    (job,) = await run_jobs(tb, runner, [(runner.descriptor(width, height),
                                          gen.random_bits(rng, 256, height, width))],
                            timeout=10_000_000)
    perf = await tb.regs.perf(layers=1)
    cycles = perf["layer"][0]
    macs = layer_macs(job.result.layers[0])
    peak = runner.build.lanes * runner.build.vec_bits
    efficiency = macs / (peak * cycles) if cycles else 0.0
    tb.log.info("MACs %d over %d cycles at %d per cycle: %.1f %% (issue %d, weight stalls %d, "
                "input stalls %d, credit stalls %d)", macs, cycles, peak, 100 * efficiency,
                perf["issue"], perf["stall_weight"], perf["stall_input"], perf["stall_credit"])
    print(f"measured MAC efficiency: {100 * efficiency:.1f} % of peak over {cycles} cycles")
    assert efficiency >= MAC_TARGET, f"MAC efficiency {100 * efficiency:.1f} % below 90 %"
