"""Array unit tests against a NumPy dot-product model."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

MODE_BIN = 0
MODE_PLANE = 1
MODE_SCORE = 2
LATENCY = 4
BOUND = 2304
SEG_CNT_W = 6


class Build:
    """Build parameters read from the harness port widths."""

    def __init__(self, dut):
        self.vec_bits = len(dut.vec_data)
        self.lanes = len(dut.wrow_data) // self.vec_bits
        self.words = self.vec_bits // 32
        self.segs = self.words
        self.max_chunks = (72 + self.words - 1) // self.words


def to_bits(words):
    """Unpack 32-bit words into a bit array, bit 0 of word 0 first."""
    array = np.asarray(words, dtype=np.uint32).view(np.uint8)
    return np.unpackbits(array, bitorder="little")


def pack_words(words):
    value = 0
    for index, word in enumerate(words):
        value |= int(word) << (32 * index)
    return value


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


class Vector:
    def __init__(self, data, live, ones, weights, cmd):
        self.data = data
        self.live = live
        self.ones = ones
        self.weights = weights
        self.cmd = cmd


class ArrayBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.build = Build(dut)
        self.cycle = 0
        self.expected = []
        self.errors = 0
        self.checked = 0

    async def start(self, mode):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.mode.value = mode
        dut.flush.value = 0
        self.idle_inputs()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def idle_inputs(self):
        dut = self.dut
        dut.vec_valid.value = 0
        dut.wrow_valid.value = 0
        dut.cmd_first.value = 0
        dut.cmd_last.value = 0
        dut.cmd_group_last.value = 0
        dut.cmd_layer_last.value = 0
        dut.cmd_group.value = 0
        dut.cmd_slot.value = 0
        dut.cmd_ox.value = 0
        dut.cmd_oy.value = 0
        dut.cmd_chunk.value = 0
        dut.vec_data.value = 0
        dut.vec_live.value = 0
        dut.vec_live_count.value = 0
        dut.vec_ones.value = 0
        dut.wrow_data.value = 0

    def drive(self, vector):
        dut = self.dut
        build = self.build
        dut.vec_valid.value = 1
        dut.wrow_valid.value = 1
        for name, value in vector.cmd.items():
            getattr(dut, "cmd_" + name).value = int(value)
        dut.vec_data.value = pack_words(vector.data)
        live_mask = sum(1 << w for w in range(build.words) if vector.live[w])
        dut.vec_live.value = live_mask
        dut.vec_live_count.value = int(sum(vector.live))
        dut.vec_ones.value = sum(int(count) << (SEG_CNT_W * i) for i, count in enumerate(vector.ones))
        row = 0
        for lane in range(build.lanes):
            row |= pack_words(vector.weights[lane]) << (lane * build.vec_bits)
        dut.wrow_data.value = row

    async def tick(self):
        """Advance one cycle and check whatever the array shows."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.sample()

    def sample(self):
        dut = self.dut
        build = self.build
        valid = int(dut.sum_valid.value)
        due = [item for item in self.expected if item[0] == self.cycle]
        if valid and int(dut.array_idle.value):
            self.fail("array_idle high while a sum leaves")
        if not due:
            if valid:
                self.fail(f"unexpected sum at cycle {self.cycle} ox {int(dut.sum_ox.value)}")
            return
        if len(due) > 1:
            self.fail("model expects two sums in one cycle")
        item = due[0]
        self.expected.remove(item)
        _, tag, sums = item
        if not valid:
            self.fail(f"missing sum at cycle {self.cycle} for tag {tag}")
            return
        raw = int(dut.sum_data.value)
        seen = [signed16(raw >> (16 * lane)) for lane in range(build.lanes)]
        seen_tag = {name: int(getattr(dut, "sum_" + name).value) for name in tag}
        if seen_tag != tag:
            self.fail(f"tag {seen_tag} expected {tag}")
        if seen != list(sums):
            self.fail(f"sums {seen} expected {list(sums)} for tag {tag}")
        self.checked += 1

    def fail(self, message):
        self.errors += 1
        self.dut._log.error(message)

    async def drain(self, cycles=None):
        self.idle_inputs()
        limit = cycles if cycles is not None else LATENCY + self.build.segs + 4
        for _ in range(limit):
            await self.tick()

    def finish(self):
        assert not self.expected, f"{len(self.expected)} sums never arrived"
        assert self.errors == 0, f"{self.errors} mismatches"
        assert int(self.dut.array_idle.value) == 1, "array not idle after draining"


def random_tag(rng, build):
    return {
        "group": rng.randrange(256 // build.lanes),
        "slot": rng.randrange(2),
        "ox": rng.randrange(640),
        "oy": rng.randrange(1023),
        "group_last": rng.randrange(2),
        "layer_last": rng.randrange(2),
    }


def binary_pixel(rng, build, style):
    """Chunks of one binary pixel and its +1/-1 dot product per lane."""
    chunks = rng.randint(1, build.max_chunks)
    vectors = []
    total = np.zeros(build.lanes, dtype=np.int64)
    tag = random_tag(rng, build)
    for chunk in range(chunks):
        weights = np.array([[rng.getrandbits(32) for _ in range(build.words)]
                            for _ in range(build.lanes)], dtype=np.uint32)
        if style == "random":
            live = [rng.random() < 0.7 for _ in range(build.words)]
            data = np.array([rng.getrandbits(32) for _ in range(build.words)], dtype=np.uint32)
        elif style == "dead":
            live = [False] * build.words
            data = np.zeros(build.words, dtype=np.uint32)
        elif style == "match":
            live = [True] * build.words
            data = weights[0].copy()
            weights[:] = data
        else:
            live = [True] * build.words
            data = weights[0].copy()
            weights[:] = ~data
        if style == "random" and rng.random() < 0.3:
            data = np.array([0 if not live[w] else data[w] for w in range(build.words)],
                            dtype=np.uint32)
        act = to_bits(data).astype(np.int64) * 2 - 1
        live_bits = np.repeat(np.array(live, dtype=np.int64), 32)
        for lane in range(build.lanes):
            weight = to_bits(weights[lane]).astype(np.int64) * 2 - 1
            total[lane] += int(np.sum(act * weight * live_bits))
        cmd = {
            "group": tag["group"], "slot": tag["slot"], "ox": tag["ox"], "oy": tag["oy"],
            "chunk": chunk, "first": int(chunk == 0), "last": int(chunk == chunks - 1),
            "group_last": tag["group_last"] if chunk == chunks - 1 else 0,
            "layer_last": tag["layer_last"] if chunk == chunks - 1 else 0,
        }
        vectors.append(Vector(data, live, [0] * build.segs, weights, cmd))
    assert np.all(np.abs(total) <= BOUND)
    return vectors, tag, total


def plane_tile(rng, build, kernel, full):
    """Eight planes of one tile and the luma dot product of each pixel."""
    taps = kernel * kernel
    luma = np.array([[255 if full else rng.randrange(256) for _ in range(taps)]
                     for _ in range(build.segs)], dtype=np.int64)
    for pixel in range(build.segs):
        for tap in range(taps):
            if not full and rng.random() < 0.1:
                luma[pixel][tap] = 0
    lane_taps = [rng.getrandbits(taps) for _ in range(build.lanes)]
    if full:
        lane_taps[0] = (1 << taps) - 1
        lane_taps[1 % build.lanes] = 0
    junk = [rng.getrandbits(32) & ~((1 << taps) - 1) for _ in range(build.lanes)]
    weights = np.array([[lane_taps[lane] | junk[lane]] * build.words for lane in range(build.lanes)],
                       dtype=np.uint64).astype(np.uint32)
    tag = random_tag(rng, build)
    tag["ox"] = 8 * rng.randrange(79)
    vectors = []
    for plane in range(8):
        segments = []
        for pixel in range(build.segs):
            word = 0
            for tap in range(taps):
                word |= ((int(luma[pixel][tap]) >> plane) & 1) << tap
            segments.append(word)
        data = np.array(segments, dtype=np.uint32)
        ones = [bin(word).count("1") for word in segments]
        cmd = {
            "group": tag["group"], "slot": tag["slot"], "ox": tag["ox"], "oy": tag["oy"],
            "chunk": plane, "first": int(plane == 0), "last": int(plane == 7),
            "group_last": tag["group_last"] if plane == 7 else 0,
            "layer_last": tag["layer_last"] if plane == 7 else 0,
        }
        vectors.append(Vector(data, [True] * build.words, ones, weights, cmd))
    sums = np.zeros((build.segs, build.lanes), dtype=np.int64)
    for pixel in range(build.segs):
        for lane in range(build.lanes):
            sign = np.array([1 if (lane_taps[lane] >> t) & 1 else -1 for t in range(taps)])
            sums[pixel][lane] = int(np.sum(luma[pixel] * sign))
    return vectors, tag, sums


async def run_binary(bench, count, gap_chance, styles):
    rng = bench.rng
    build = bench.build
    for index in range(count):
        style = styles[index % len(styles)]
        vectors, tag, total = binary_pixel(rng, build, style)
        for vector in vectors:
            bench.drive(vector)
            if vector.cmd["last"]:
                bench.expected.append((bench.cycle + LATENCY, tag, total.tolist()))
            await bench.tick()
            while rng.random() < gap_chance:
                bench.idle_inputs()
                if not vector.cmd["last"] and int(bench.dut.array_idle.value):
                    bench.fail("array_idle high inside an open pixel")
                await bench.tick()
        if index % 50 == 49:
            bench.dut._log.info(f"{index + 1} pixels issued, {bench.checked} sums checked")


async def run_plane(bench, count, gap_chance):
    rng = bench.rng
    build = bench.build
    for index in range(count):
        vectors, tag, sums = plane_tile(rng, build, rng.choice([3, 5]), index % 7 == 3)
        for vector in vectors:
            bench.drive(vector)
            if vector.cmd["last"]:
                for pixel in range(build.segs):
                    pixel_tag = dict(tag)
                    pixel_tag["ox"] = tag["ox"] + pixel
                    last_pixel = pixel == build.segs - 1
                    pixel_tag["group_last"] = tag["group_last"] if last_pixel else 0
                    pixel_tag["layer_last"] = tag["layer_last"] if last_pixel else 0
                    bench.expected.append((bench.cycle + LATENCY + pixel, pixel_tag,
                                           sums[pixel].tolist()))
            await bench.tick()
            while rng.random() < gap_chance:
                bench.idle_inputs()
                await bench.tick()
        if index % 20 == 19:
            bench.dut._log.info(f"{index + 1} tiles issued, {bench.checked} pixels checked")


@cocotb.test()
async def binary_back_to_back(dut):
    """Random binary pixels issued with no gaps."""
    bench = ArrayBench(dut, random.Random(11))
    await bench.start(MODE_BIN)
    await run_binary(bench, 200, 0.0, ["random", "random", "dead", "random", "match", "opposite"])
    await bench.drain()
    dut._log.info(f"binary back to back: {bench.checked} sums checked")
    bench.finish()


@cocotb.test()
async def binary_with_gaps(dut):
    """Binary pixels with issue gaps inside and between pixels, SCORE mode as well."""
    bench = ArrayBench(dut, random.Random(12))
    await bench.start(MODE_SCORE)
    await run_binary(bench, 120, 0.3, ["random", "match", "random", "opposite", "dead"])
    await bench.drain()
    dut._log.info(f"binary with gaps: {bench.checked} sums checked")
    bench.finish()


@cocotb.test()
async def binary_bound_extremes(dut):
    """Full-window pixels at +2304 and -2304."""
    bench = ArrayBench(dut, random.Random(13))
    await bench.start(MODE_BIN)
    build = bench.build
    for sign_style in ["match", "opposite", "match"]:
        rng = bench.rng
        vectors, tag, total = binary_pixel(rng, build, sign_style)
        while len(vectors) < build.max_chunks:
            vectors, tag, total = binary_pixel(rng, build, sign_style)
        for vector in vectors:
            bench.drive(vector)
            if vector.cmd["last"]:
                bench.expected.append((bench.cycle + LATENCY, tag, total.tolist()))
            await bench.tick()
        assert abs(int(total[0])) == BOUND
    await bench.drain()
    dut._log.info(f"bound extremes: {bench.checked} sums checked")
    bench.finish()


@cocotb.test()
async def plane_back_to_back(dut):
    """Plane tiles issued back to back, SEGS pixels leaving per tile."""
    bench = ArrayBench(dut, random.Random(21))
    await bench.start(MODE_PLANE)
    await run_plane(bench, 60, 0.0)
    await bench.drain()
    dut._log.info(f"plane back to back: {bench.checked} pixels checked")
    bench.finish()


@cocotb.test()
async def plane_with_gaps(dut):
    """Plane tiles with gaps between planes."""
    bench = ArrayBench(dut, random.Random(22))
    await bench.start(MODE_PLANE)
    await run_plane(bench, 40, 0.25)
    await bench.drain()
    dut._log.info(f"plane with gaps: {bench.checked} pixels checked")
    bench.finish()


@cocotb.test()
async def flush_mid_pixel(dut):
    """Flush with vectors in flight drops them and leaves the array idle."""
    bench = ArrayBench(dut, random.Random(31))
    await bench.start(MODE_BIN)
    build = bench.build
    rng = bench.rng
    vectors, tag, total = binary_pixel(rng, build, "random")
    while len(vectors) < 3:
        vectors, tag, total = binary_pixel(rng, build, "random")
    for vector in vectors[:2]:
        bench.drive(vector)
        await bench.tick()
    bench.idle_inputs()
    assert int(dut.array_idle.value) == 0, "array idle with a pixel open"
    dut.flush.value = 1
    await bench.tick()
    dut.flush.value = 0
    await bench.drain()
    assert int(dut.array_idle.value) == 1, "array not idle after flush"
    dut._log.info("flush dropped the open pixel, checking that the next pixels are exact")
    await run_binary(bench, 20, 0.1, ["random"])
    await bench.drain()
    bench.finish()
