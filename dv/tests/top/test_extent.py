# Binary layers at the map size limits

import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

from sqbmodel import gen, layout  # noqa: E402
from sqbmodel.model import geometry  # noqa: E402
from sqbmodel.packer import CONV_BIN, CONV_PLANE8, MAX_HEIGHT, MAX_WIDTH, SCORE, Layer  # noqa: E402

from sqbtb import CAND_BASE, Testbench  # noqa: E402
from sqbtb.builds import model_build  # noqa: E402
from sqbtb.network import Runner, bits_for, check_map, preload_map, run_jobs  # noqa: E402
from sqbtb.regs import CAND_BYTES, CAND_CAP  # noqa: E402

OPCODE_NAMES = {CONV_PLANE8: "CONV_PLANE8", CONV_BIN: "CONV_BIN", SCORE: "SCORE"}

# Words checked past the end of each output map and in its row padding
GUARD_WORDS = 16

# Cases by name: seed, input width and height, layers
WIDE_CASES = {
    "k3_s1": (101, MAX_WIDTH, 3, [Layer(CONV_BIN, k=3, s=1, cin=32, cout=32)]),
    "k5_s2_pool_odd": (102, MAX_WIDTH - 1, 5, [Layer(CONV_BIN, k=5, s=2, pool=2, cin=32, cout=32)]),
    "k1_s1_pool": (103, MAX_WIDTH, 4, [Layer(CONV_BIN, k=1, s=1, pool=2, cin=32, cout=32)]),
    "k1_s1_pool_odd": (106, MAX_WIDTH - 1, 3, [Layer(CONV_BIN, k=1, s=1, pool=2, cin=32, cout=32)]),
    "k1_s2_odd": (104, MAX_WIDTH - 1, 3, [Layer(CONV_BIN, k=1, s=2, cin=64, cout=32)]),
    "k5_s1_two_rows": (105, MAX_WIDTH, 2, [Layer(CONV_BIN, k=5, s=1, cin=32, cout=64)]),
}

TALL_CASES = {
    "k3_s1": (201, 3, MAX_HEIGHT, [Layer(CONV_BIN, k=3, s=1, cin=32, cout=32)]),
    "k5_s2_pool_odd": (202, 5, MAX_HEIGHT, [Layer(CONV_BIN, k=5, s=2, pool=2, cin=32, cout=32)]),
    "k1_s1_pool_odd": (203, 2, MAX_HEIGHT, [Layer(CONV_BIN, k=1, s=1, pool=2, cin=32, cout=32)]),
    "k3_s2": (204, 4, MAX_HEIGHT - 1, [Layer(CONV_BIN, k=3, s=2, cin=32, cout=32)]),
    "k5_s1_one_column": (205, 1, MAX_HEIGHT, [Layer(CONV_BIN, k=5, s=1, cin=32, cout=32)]),
}

CROSSING_CASES = {
    "width_257_k3_s1_pool": (301, 257, 3, [Layer(CONV_BIN, k=3, s=1, pool=2, cin=32, cout=32)]),
    "width_513_k3_s2": (302, 513, 3, [Layer(CONV_BIN, k=3, s=2, cin=32, cout=32)]),
    "height_257_k5_s1": (303, 3, 257, [Layer(CONV_BIN, k=5, s=1, cin=32, cout=32)]),
    "height_513_k1_s2_pool": (304, 3, 513, [Layer(CONV_BIN, k=1, s=2, pool=2, cin=32, cout=32)]),
}

SCORE_CASES = {
    "wide_k3": (401, MAX_WIDTH, 3, [Layer(SCORE, k=3, cin=32, cout=5, cand=1)]),
    "tall_k1": (402, 2, MAX_HEIGHT, [Layer(SCORE, k=1, cin=32, cout=2, cand=1)]),
}


def named(cases):
    return [cocotb.Param(name, name) for name in cases]


async def setup(dut, seed, cand_thresh=0, watchdog=1_000_000):
    tb = Testbench(dut, seed=seed)
    await tb.start(watchdog=watchdog, cand_thresh=cand_thresh)
    return tb, Runner(tb, model_build(), cand_thresh=cand_thresh)


def shapes(network, width, height):
    """Per layer: input size, output size, words per pixel and pitch."""
    rows = []
    for position, layer in enumerate(network.layers):
        reader_k = 1 if layer.last else network.layers[position + 1].k
        _, _, out_w, out_h, per_pixel, row_pitch = geometry(layer, width, height, reader_k)
        rows.append((layer, width, height, out_w, out_h, per_pixel, row_pitch))
        width, height = out_w, out_h
    return rows


def describe(rows):
    parts = []
    for layer, in_w, in_h, out_w, out_h, _, _ in rows:
        source = "luma" if layer.opcode == CONV_PLANE8 else layer.cin
        parts.append(f"{OPCODE_NAMES[layer.opcode]} k{layer.k} s{layer.s} pool {layer.pool} "
                     f"{source}->{layer.cout} {in_w}x{in_h} to {out_w}x{out_h}")
    return ", ".join(parts)


def bank_maps(build, network, rows):
    """Every map of the job as (bank, width, height, words per pixel, pitch), input first."""
    first = network.layers[0]
    maps = []
    if first.opcode != CONV_PLANE8:
        _, width, height = rows[0][:3]
        maps.append((first.src, width, height, first.cin // 32,
                     layout.pitch(width, first.cin // 32, first.k)))
    for layer, _, _, out_w, out_h, per_pixel, row_pitch in rows:
        maps.append((layer.dst, out_w, out_h, per_pixel, row_pitch))
    for bank, width, height, per_pixel, row_pitch in maps:
        assert height * row_pitch <= build.bank_words, \
            f"a {width}x{height} map of pitch {row_pitch} does not fit the bank"
    return maps


def inside(maps, bank, linear):
    for map_bank, width, height, per_pixel, row_pitch in maps:
        if map_bank == bank and linear // row_pitch < height and linear % row_pitch < width * per_pixel:
            return True
    return False


def guard_addresses(build, network, maps):
    """Debug addresses of the row padding of the first and last row of each output map and of
    the words past its end, leaving out words that another map of the job covers. Maps of eight
    words per pixel rotate their sub-banks and are skipped, because the linear word is the debug
    address only below eight."""
    rings = {1 - layer.dst for layer in network.layers if layer.opcode == CONV_PLANE8}
    addresses = set()
    for bank, width, height, per_pixel, row_pitch in maps[-len(network.layers):]:
        if bank in rings or per_pixel == 8:
            continue
        first_row = range(width * per_pixel, row_pitch)
        tail = range((height - 1) * row_pitch + width * per_pixel,
                     min(height * row_pitch + GUARD_WORDS, build.bank_words))
        for linear in [*first_row, *tail]:
            if not inside(maps, bank, linear):
                addresses.add((bank << layout.BANK_BIT) | linear)
    return sorted(addresses)


async def run_case(dut, label, seed, width, height, templates, cand_sigmas=None):
    """Build the network, place guard words around its maps, run one job and check it."""
    started = time.process_time()
    rng = np.random.default_rng(seed)
    build = model_build()
    network = gen.chain(rng, build, templates)

    # Set CAND_THRESH a few standard deviations of the sum above the bias of channel 0
    cand_thresh = 0
    last = network.layers[-1]
    if cand_sigmas is not None:
        bias = int(network.thresholds[-1][0])
        cand_thresh = bias + int(cand_sigmas * np.sqrt(last.k * last.k * last.cin))

    tb, runner = await setup(dut, seed, cand_thresh)
    rows = shapes(network, width, height)
    tb.log.info("%s: %s", label, describe(rows))
    maps = bank_maps(build, network, rows)
    await runner.program(network)

    # Fill the guard words with a pattern the job must leave alone
    guards = guard_addresses(build, network, maps)
    pattern = {address: int(value) for address, value in
               zip(guards, rng.integers(0, 1 << 32, size=len(guards), dtype=np.uint64))}
    await preload_map(tb, pattern)

    if network.layers[0].opcode == CONV_PLANE8:
        image = gen.random_frame(rng, height, width)
    else:
        image = bits_for(rng, network, width, height)
    (job,) = await run_jobs(tb, runner, [(runner.descriptor(width, height), image)])

    wrong = await check_map(tb, pattern, "guard words")
    assert not wrong, f"{len(wrong)} words outside the maps were written"
    stray = tb.dram.writes_in(CAND_BASE + CAND_BYTES * len(job.result.candidates),
                              CAND_BASE + CAND_BYTES * CAND_CAP)
    assert not stray, f"{len(stray)} candidate writes past the expected records"
    tb.log.info("%s: done after %d cycles and %.1f s of CPU", label, tb.cycle,
                time.process_time() - started)
    return tb, job


@cocotb.test()
@cocotb.parametrize(case=named(WIDE_CASES))
async def wide_maps(dut, case):
    """A binary layer on a map as wide as the limit and a few rows high."""
    seed, width, height, templates = WIDE_CASES[case]
    await run_case(dut, f"wide {case}", seed, width, height, templates)


@cocotb.test()
@cocotb.parametrize(case=named(TALL_CASES))
async def tall_maps(dut, case):
    """A binary layer on a map as tall as the limit and a few columns wide."""
    seed, width, height, templates = TALL_CASES[case]
    await run_case(dut, f"tall {case}", seed, width, height, templates)


@cocotb.test()
@cocotb.parametrize(case=named(CROSSING_CASES))
async def power_of_two_crossings(dut, case):
    """A binary layer whose input or output size is just past 256 or 512 pixels."""
    seed, width, height, templates = CROSSING_CASES[case]
    await run_case(dut, f"crossing {case}", seed, width, height, templates)


@cocotb.test()
@cocotb.parametrize(case=named(SCORE_CASES))
async def score_far_candidates(dut, case):
    """A SCORE layer at the limit emits candidates at coordinates past 512."""
    seed, width, height, templates = SCORE_CASES[case]
    tb, job = await run_case(dut, f"score {case}", seed, width, height, templates, cand_sigmas=2.0)
    candidates = job.result.candidates
    far = max(max(candidate.x, candidate.y) for candidate in candidates) if candidates else 0
    tb.log.info("score %s: %d candidates, farthest coordinate %d", case, len(candidates), far)
    assert 0 < len(candidates) < CAND_CAP, f"{len(candidates)} candidates"
    assert far > 512, "no candidate past coordinate 512"


@cocotb.test()
async def plane_into_full_width_binary(dut):
    """CONV_PLANE8 on a 640-wide frame feeds a CONV_BIN layer at full width."""
    templates = [Layer(CONV_PLANE8, k=5, s=1, cout=32), Layer(CONV_BIN, k=3, s=1, cout=32)]
    await run_case(dut, "plane chain", 501, MAX_WIDTH, 4, templates)
