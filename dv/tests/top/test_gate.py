# Network on the synthesized netlist

import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

import sqbmodel  # noqa: E402
from sqbmodel import gen  # noqa: E402
from sqbmodel.packer import CONV_BIN, CONV_PLANE8, SCORE, Layer  # noqa: E402

from sqbtb import Testbench  # noqa: E402
from sqbtb.builds import build_name, model_build  # noqa: E402
from sqbtb.network import Runner, check_map, run_jobs  # noqa: E402

FRAME_WIDTH = 24
FRAME_HEIGHT = 16
SEED = 31

# Shorten the read latency to save run time, and keep some R-channel stalls for the handshake
READ_LATENCY = 24
R_STALL = 0.1


def small_network(rng, build):
    return gen.chain(rng, build, [Layer(CONV_PLANE8, k=5, s=2, pool=2, cout=32),
                                  Layer(CONV_BIN, k=3, s=2, cout=32),
                                  Layer(SCORE, k=1, cout=4, cand=1)])


def middle_threshold(build, network, desc, frame):
    """Pick a candidate threshold that some cells pass and some do not."""
    trial = sqbmodel.run_job(build, network, desc, frame, cand_thresh=0x7FFF)
    scores = np.sort(trial.scores[0].ravel())
    return int(scores[len(scores) // 2]) - 1


async def check_layer_maps(tb, result):
    """Read every word that each layer left in the banks and compare it with the model."""
    wrong = 0
    for number, run in enumerate(result.layers):
        later = set()
        for following in result.layers[number + 1:]:
            later.update(following.map)
        left = {address: word for address, word in run.map.items() if address not in later}
        overwritten = len(run.map) - len(left)
        tb.log.info("layer %d (opcode %d): %d words, %d overwritten by later layers",
                    run.position, run.layer.opcode, len(run.map), overwritten)
        if left:
            wrong += len(await check_map(tb, left, f"layer {run.position} map"))
    return wrong


@cocotb.test()
async def network_end_to_end(dut):
    """CONV_PLANE8, CONV_BIN and SCORE with candidates, from luma in DRAM to the event queue."""
    started = time.monotonic()
    rng = np.random.default_rng(SEED)
    build = model_build()
    network = small_network(rng, build)
    assert gen.fits(build, network, FRAME_WIDTH, FRAME_HEIGHT), "the network does not fit the build"
    frame = gen.random_frame(rng, FRAME_HEIGHT, FRAME_WIDTH)

    # Bring the block up with a threshold from the model
    tb = Testbench(dut, seed=SEED, read_latency=READ_LATENCY, r_stall=R_STALL)
    runner = Runner(tb, build, network)
    desc = runner.descriptor(FRAME_WIDTH, FRAME_HEIGHT)
    runner.cand_thresh = middle_threshold(build, network, desc, frame)
    tb.log.info("build %s, %dx%d frame, candidate threshold %d", build_name(), FRAME_WIDTH,
                FRAME_HEIGHT, runner.cand_thresh)
    await tb.start(watchdog=60_000, cand_thresh=runner.cand_thresh)

    # Load the network and run one job
    await runner.program()
    tb.log.info("network loaded at cycle %d", tb.cycle)
    first_cycle = tb.cycle
    (job,) = await run_jobs(tb, runner, [(desc, frame)], timeout=40_000, check_maps=False)
    tb.log.info("job done in %d cycles: %s, %d candidates", tb.cycle - first_cycle, job.event,
                len(job.result.candidates))
    assert job.result.candidates, "no cell passes the candidate threshold"
    assert len(job.result.candidates) < job.result.scores[0].size, "every cell passes the threshold"

    # Read back the maps and score sums
    assert await check_layer_maps(tb, job.result) == 0, "maps or sums differ from the model"
    tb.log.info("network checked at cycle %d after %.0f s", tb.cycle, time.monotonic() - started)
