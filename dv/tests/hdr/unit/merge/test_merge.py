"""Merge and tone unit tests against the integer algorithm of the specification."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

PIX_MAX = 4095
LIN_LIMIT = 1 << 20
MERGE_KNOTS = 17
TONE_KNOTS = 74
WEIGHT_W = 9
GHOST_W = 12
TONE_W = 12
PIX_W = 12
DRAIN_CYCLES = 40


# Reference model, written from the Processing section of the specification

def channel(cfa, x, y):
    return 2 * ((y & 1) ^ (cfa >> 1)) + ((x & 1) ^ (cfa & 1))


def interp(knots, u, frac_bits=8):
    i = u >> frac_bits
    f = u & ((1 << frac_bits) - 1)
    num = knots[i] * (1 << frac_bits) + (knots[i + 1] - knots[i]) * f
    return (num + (1 << (frac_bits - 1))) >> frac_bits


def merge_stage(longer, v_s, r_s, v_l, sat_l, r_l, cfg):
    scaled = (v_s * r_s + 128) >> 8
    diff = longer - scaled
    if sat_l:
        weight = 0
    elif 256 * abs(diff) > interp(cfg["ghost"], v_l) * r_l:
        weight = 256
    else:
        weight = interp(cfg["weight"], v_l)
    return scaled + ((weight * diff + 128) >> 8)


def merge(cfg, x, y, raw):
    black = cfg["black"][channel(cfg["cfa"], x, y)]
    level = [max(r - black, 0) for r in raw[:3]]
    sat = [r >= cfg["sat"] for r in raw[:3]]
    value = level[0]
    if cfg["exposures"] >= 2:
        value = merge_stage(value, level[1], cfg["r1"], level[0], sat[0], 256, cfg)
    if cfg["exposures"] == 3:
        value = merge_stage(value, level[2], cfg["r2"], level[1], sat[1], cfg["r1"], cfg)
    return value


def counts(cfg, raw):
    return raw[0] >= cfg["sat"], raw[cfg["exposures"] - 1] <= cfg["dark"]


def tone(knots, x):
    if x < 4:
        i, f = 0, x << 6
    else:
        p = x.bit_length() - 1
        n = (x >> (p - 2)) & 3
        low = x & ((1 << (p - 2)) - 1)
        i = 4 * (p - 2) + 1 + n
        f = low << (10 - p) if p <= 10 else low >> (p - 10)
    return knots[i] + (((knots[i + 1] - knots[i]) * f + 128) >> 8)


# Stimulus

def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


def random_ratio(rng):
    kind = rng.random()
    if kind < 0.15:
        return 0x100
    if kind < 0.25:
        return 0xFFFF
    return min(0xFFFF, int(256 * 2 ** rng.uniform(0, 8)))


def random_curves(rng, cfg):
    style = rng.choice(["random", "ramp", "extreme"])
    if style == "random":
        cfg["weight"] = [rng.randrange(0, 257) for _ in range(MERGE_KNOTS)]
        cfg["ghost"] = [rng.randrange(0, 4096) for _ in range(MERGE_KNOTS)]
        cfg["tone"] = [rng.randrange(0, 4096) for _ in range(TONE_KNOTS)]
    elif style == "ramp":
        cfg["weight"] = sorted((rng.randrange(0, 257) for _ in range(MERGE_KNOTS)), reverse=True)
        cfg["ghost"] = sorted(rng.randrange(0, 1024) for _ in range(MERGE_KNOTS))
        cfg["tone"] = sorted(rng.randrange(0, 4096) for _ in range(TONE_KNOTS))
    else:
        cfg["weight"] = [256 * (k & 1) for k in range(MERGE_KNOTS)]
        cfg["ghost"] = [4095 * (k & 1) for k in range(MERGE_KNOTS)]
        cfg["tone"] = [4095 * (k & 1) for k in range(TONE_KNOTS)]


def random_config(rng, exposures, cfa):
    cfg = {"exposures": exposures, "cfa": cfa}
    if rng.random() < 0.2:
        cfg["black"] = [rng.randrange(0, 4096) for _ in range(4)]
    else:
        cfg["black"] = [rng.randrange(0, 512) for _ in range(4)]
    cfg["sat"] = rng.choice([4095, rng.randrange(2048, 4096), rng.randrange(0, 4096)])
    cfg["dark"] = rng.randrange(0, 600)
    cfg["r1"] = random_ratio(rng)
    cfg["r2"] = random_ratio(rng)
    random_curves(rng, cfg)
    return cfg


def scene_sample(rng, cfg, x, y):
    """Raw samples of one scene value seen through every exposure."""
    black = cfg["black"][channel(cfg["cfa"], x, y)]
    value = int(2 ** rng.uniform(0, 20))
    raw = []
    for ratio in (256, cfg["r1"], cfg["r2"]):
        noise = rng.randrange(-8, 9)
        raw.append(min(max(value * 256 // ratio + black + noise, 0), PIX_MAX))
    return raw


def random_sample(rng, cfg, x, y):
    kind = rng.random()
    if kind < 0.5:
        raw = scene_sample(rng, cfg, x, y)
    elif kind < 0.8:
        raw = [rng.randrange(0, 4096) for _ in range(3)]
    else:
        black = cfg["black"][channel(cfg["cfa"], x, y)]
        edges = [0, PIX_MAX, black, black - 1, black + 1, cfg["sat"], cfg["sat"] - 1, cfg["dark"],
                 cfg["dark"] + 1]
        raw = [min(max(rng.choice(edges), 0), PIX_MAX) for _ in range(3)]
    return raw + [rng.randrange(0, 4096)]


def raster(rng, width, pixels):
    """Slot positions of a frame holding the pixels, with the flush columns and rows."""
    height = -(-len(pixels) // width)
    height += height & 1
    slots = []
    index = 0
    for y in range(height + 2):
        for x in range(width + 2):
            if x < width and y < height:
                raw = pixels[index % len(pixels)]
                index += 1
                slots.append({"x": x, "y": y, "flush": False, "raw": raw})
            else:
                junk = [rng.randrange(0, 4096) for _ in range(4)]
                slots.append({"x": x, "y": y, "flush": True, "raw": junk})
    return slots


class MergeBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cfg = None
        self.errors = 0
        self.checked = {"lin": 0, "count": 0, "tone": 0, "flush": 0}
        self.lin_expected = deque()
        self.count_expected = deque()
        self.tone_expected = deque()

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        self.idle()
        dut.direct.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def idle(self):
        dut = self.dut
        dut.slot_valid.value = 0
        dut.direct_valid.value = 0
        dut.slot_x.value = self.rng.randrange(0, 64)
        dut.slot_y.value = self.rng.randrange(0, 64)
        dut.slot_flush.value = self.rng.randrange(0, 2)
        dut.slot_sample.value = self.rng.getrandbits(48)
        dut.direct_linear.value = self.rng.getrandbits(20)

    def configure(self, cfg):
        dut = self.dut
        self.cfg = cfg
        dut.cfa.value = cfg["cfa"]
        dut.exposures.value = cfg["exposures"]
        dut.e1_ratio.value = cfg["r1"]
        dut.e2_ratio.value = cfg["r2"]
        dut.black.value = pack(cfg["black"], PIX_W)
        dut.sat_level.value = cfg["sat"]
        dut.dark_level.value = cfg["dark"]
        dut.weight_knots.value = pack(cfg["weight"], WEIGHT_W)
        dut.ghost_knots.value = pack(cfg["ghost"], GHOST_W)
        dut.tone_knots.value = pack(cfg["tone"], TONE_W)

    def fail(self, message):
        self.errors += 1
        if self.errors <= 10:
            self.dut._log.error(message)

    def drive_slot(self, slot):
        dut = self.dut
        cfg = self.cfg
        x, y, flush, raw = slot["x"], slot["y"], slot["flush"], slot["raw"]
        dut.slot_valid.value = 1
        dut.slot_x.value = x
        dut.slot_y.value = y
        dut.slot_flush.value = int(flush)
        dut.slot_sample.value = pack(raw, PIX_W)
        if flush:
            linear, reference = 0, 0
        else:
            linear, reference = merge(cfg, x, y, raw), raw[3]
            self.count_expected.append(counts(cfg, raw))
        self.lin_expected.append((x, y, flush, linear, reference, raw))
        current = 0 if flush else tone(cfg["tone"], linear)
        self.tone_expected.append((x, y, flush, current, reference, linear))

    def drive_direct(self, slot):
        dut = self.dut
        x, y, flush, linear, reference = slot
        dut.slot_x.value = x
        dut.slot_y.value = y
        dut.slot_flush.value = int(flush)
        dut.slot_sample.value = reference << (3 * PIX_W)
        dut.direct_valid.value = 1
        dut.direct_linear.value = linear
        current = 0 if flush else tone(self.cfg["tone"], linear)
        self.tone_expected.append((x, y, flush, current, reference, linear))

    def sample_outputs(self):
        dut = self.dut
        if int(dut.lin_valid.value):
            got = (int(dut.lin_x.value), int(dut.lin_y.value), bool(int(dut.lin_flush.value)),
                   int(dut.lin_linear.value), int(dut.lin_reference.value))
            if not self.lin_expected:
                self.fail(f"merge output {got} with no slot issued")
            else:
                x, y, flush, linear, reference, raw = self.lin_expected.popleft()
                if got != (x, y, flush, linear, reference):
                    self.fail(f"merge ({x}, {y}) flush {flush} raw {raw}: got {got[2:]}, "
                              f"expected linear {linear} reference {reference}")
                self.checked["flush" if flush else "lin"] += 1
        if int(dut.count_valid.value):
            got = (bool(int(dut.count_saturated.value)), bool(int(dut.count_dark.value)))
            if not self.count_expected:
                self.fail("count output with no pixel issued")
            else:
                expected = self.count_expected.popleft()
                if got != expected:
                    self.fail(f"count: got saturated, dark {got}, expected {expected}")
                self.checked["count"] += 1
        if int(dut.tone_valid.value):
            got = (int(dut.tone_x.value), int(dut.tone_y.value), bool(int(dut.tone_flush.value)),
                   int(dut.tone_current.value), int(dut.tone_reference.value))
            if not self.tone_expected:
                self.fail(f"tone output {got} with no input")
            else:
                x, y, flush, current, reference, linear = self.tone_expected.popleft()
                if got != (x, y, flush, current, reference):
                    self.fail(f"tone x {linear} at ({x}, {y}) flush {flush}: got {got[2:]}, "
                              f"expected current {current} reference {reference}")
                self.checked["tone"] += 1

    async def run(self, slots, direct=False, gap=0.2):
        """Issue the slots one a cycle with random idle cycles, then drain."""
        dut = self.dut
        dut.direct.value = int(direct)
        pending = deque(slots)
        while pending:
            await FallingEdge(dut.clk)
            self.sample_outputs()
            if pending[0] == "reset":
                pending.popleft()
                await self.reset_in_traffic()
                # Issue the next slot in the first cycle after reset
                self.drive_slot(pending.popleft())
                continue
            if self.rng.random() < gap:
                self.idle()
                continue
            self.idle()
            if direct:
                self.drive_direct(pending.popleft())
            else:
                self.drive_slot(pending.popleft())
        for _ in range(DRAIN_CYCLES):
            await FallingEdge(dut.clk)
            self.sample_outputs()
            self.idle()
        left = len(self.lin_expected) + len(self.count_expected) + len(self.tone_expected)
        if left:
            self.fail(f"{left} expected outputs never came")
            self.lin_expected.clear()
            self.count_expected.clear()
            self.tone_expected.clear()

    async def reset_in_traffic(self, cycles=2):
        """Reset with slots still in flight and issued; every one of them is dropped."""
        dut = self.dut
        dropped = len(self.lin_expected)
        self.lin_expected.clear()
        self.count_expected.clear()
        self.tone_expected.clear()
        dut.rst_n.value = 0
        for _ in range(cycles):
            self.idle()
            dut.slot_valid.value = 1
            await FallingEdge(dut.clk)
            self.sample_outputs()
        dut.rst_n.value = 1
        self.idle()
        self.dut._log.info(f"reset with {dropped} slots in flight")

    async def frame(self, cfg, pixels, width=16):
        self.configure(cfg)
        await self.run(raster(self.rng, width, pixels))

    def finish(self, minimum):
        self.dut._log.info(f"checked {self.checked['lin']} merged pixels, {self.checked['flush']} flush "
                           f"slots, {self.checked['count']} counts, {self.checked['tone']} tone outputs")
        assert self.errors == 0, f"{self.errors} mismatches"
        assert self.checked["lin"] + self.checked["tone"] >= minimum, "too few outputs checked"


def find_sample(scaled, ratio, limit):
    """A black-subtracted sample whose scaled value is exactly the target, if one exists."""
    if scaled < 0:
        return None
    guess = scaled * 256 // ratio
    for level in range(max(guess - 2, 0), guess + 3):
        if level <= limit and (level * ratio + 128) >> 8 == scaled:
            return level
    return None


@cocotb.test()
async def test_random_frames(dut):
    """Random curves and samples with 1, 2 and 3 exposures in every CFA phase"""
    rng = random.Random(101)
    bench = MergeBench(dut, rng)
    await bench.start()
    for exposures in (1, 2, 3):
        for cfa in range(4):
            cfg = random_config(rng, exposures, cfa)
            pixels = []
            for index in range(128):
                pixels.append(random_sample(rng, cfg, index % 16, index // 16))
            dut._log.info(f"frame: {exposures} exposures, CFA {cfa}, black {cfg['black']}, "
                          f"ratios {cfg['r1']:#x} {cfg['r2']:#x}, saturation {cfg['sat']}")
            await bench.frame(cfg, pixels)
    bench.finish(12 * 128)


@cocotb.test()
async def test_highlight_saturated(dut):
    """A clipped E0 highlight takes the scaled E1 value whatever the ghost curve says"""
    rng = random.Random(202)
    bench = MergeBench(dut, rng)
    await bench.start()
    cfg = {"exposures": 2, "cfa": 0, "black": [64] * 4, "sat": 4000, "dark": 0, "r1": 0x800,
           "r2": 0x100}
    random_curves(rng, cfg)
    cfg["ghost"] = [rng.randrange(0, 16) for _ in range(MERGE_KNOTS)]
    pixels = [[4095, 6000 // 8 + 64, 0, 0]]
    for _ in range(127):
        value = rng.randrange(3936, 32000)
        pixels.append([min(value + 64, PIX_MAX), value // 8 + 64, rng.randrange(0, 4096),
                       rng.randrange(0, 4096)])
    await bench.frame(cfg, pixels)
    # The scaled E1 value, from the saturation rule alone
    for raw in pixels:
        expected = ((raw[1] - 64) * 0x800 + 128) >> 8
        assert raw[0] >= 4000
        assert merge(cfg, 0, 0, raw) == expected, f"model disagrees on {raw}"
    assert merge(cfg, 0, 0, pixels[0]) == 6000
    bench.finish(128)


@cocotb.test()
async def test_ghost_edges(dut):
    """Differences on both sides of the ghost threshold in each stage"""
    rng = random.Random(303)
    bench = MergeBench(dut, rng)
    await bench.start()
    edges_seen = {"equal": 0, "above": 0, "below": 0}
    for stage in (1, 2):
        for ratio_kind in ("whole", "random"):
            cfg = random_config(rng, stage + 1, rng.randrange(0, 4))
            cfg["black"] = [rng.randrange(0, 64) for _ in range(4)]
            cfg["sat"] = 4000
            cfg["ghost"] = [rng.randrange(0, 1024) for _ in range(MERGE_KNOTS)]
            if ratio_kind == "whole":
                cfg["r1"] = 256 * rng.randrange(1, 8)
                cfg["r2"] = 256 * rng.randrange(1, 8)
            else:
                cfg["r1"] = rng.randrange(256, 2048)
                cfg["r2"] = rng.randrange(256, 2048)
            pixels = []
            while len(pixels) < 160:
                index = len(pixels)
                x, y = index % 16, index // 16
                black = cfg["black"][channel(cfg["cfa"], x, y)]
                limit = PIX_MAX - black
                if stage == 1:
                    longer_level = rng.randrange(0, cfg["sat"] - black)
                    longer = longer_level
                    threshold = interp(cfg["ghost"], longer_level) * 256
                    ratio = cfg["r1"]
                else:
                    e1_level = rng.randrange(0, cfg["sat"] - black)
                    longer_level = e1_level
                    longer = (e1_level * cfg["r1"] + 128) >> 8
                    threshold = interp(cfg["ghost"], e1_level) * cfg["r1"]
                    ratio = cfg["r2"]
                base = threshold // 256
                step = rng.choice([-1, 0, 1])
                sign = rng.choice([-1, 1])
                diff = sign * (base + step)
                level = find_sample(longer - diff, ratio, limit)
                if level is None:
                    continue
                if stage == 1:
                    raw = [longer_level + black, level + black, rng.randrange(0, 4096)]
                else:
                    raw = [4095, longer_level + black, level + black]
                margin = 256 * abs(diff) - threshold
                edges_seen["equal" if margin == 0 else "above" if margin > 0 else "below"] += 1
                pixels.append(raw + [rng.randrange(0, 4096)])
            dut._log.info(f"ghost stage {stage}, ratios {cfg['r1']:#x} {cfg['r2']:#x}")
            await bench.frame(cfg, pixels)
    dut._log.info(f"threshold cases: {edges_seen}")
    assert min(edges_seen.values()) > 0, "an edge case was never built"
    bench.finish(4 * 160)


@cocotb.test()
async def test_ratio_extremes(dut):
    """Ratios 1.0 and 255.99 in both stages, with full-scale samples"""
    rng = random.Random(404)
    bench = MergeBench(dut, rng)
    await bench.start()
    for exposures in (2, 3):
        for r1 in (0x100, 0xFFFF):
            for r2 in (0x100, 0xFFFF):
                cfg = random_config(rng, exposures, rng.randrange(0, 4))
                cfg["r1"], cfg["r2"] = r1, r2
                if rng.random() < 0.5:
                    cfg["black"] = [0] * 4
                pixels = [[4095, 4095, 4095, 4095], [0, 0, 0, 0]]
                while len(pixels) < 64:
                    index = len(pixels)
                    pixels.append(random_sample(rng, cfg, index % 16, index // 16))
                dut._log.info(f"ratios {r1:#x} {r2:#x}, {exposures} exposures")
                await bench.frame(cfg, pixels)
    bench.finish(8 * 64)


def tone_edges():
    values = set(range(8))
    for p in range(2, 20):
        for n in range(4):
            start = (1 << p) + n * (1 << max(p - 2, 0))
            values.update({start - 1, start, start + 1})
    values.add(LIN_LIMIT - 1)
    values.add(LIN_LIMIT - 2)
    return sorted(v for v in values if 0 <= v < LIN_LIMIT)


@cocotb.test()
async def test_tone_edges(dut):
    """Tone segment edges, powers of two and full scale, driven straight into tone"""
    rng = random.Random(505)
    bench = MergeBench(dut, rng)
    await bench.start()
    values = tone_edges()
    for style in range(3):
        cfg = random_config(rng, 1, 0)
        if style == 0:
            cfg["tone"] = [4095 * (k & 1) for k in range(TONE_KNOTS)]
        elif style == 1:
            cfg["tone"] = [rng.randrange(0, 4096) for _ in range(TONE_KNOTS)]
        else:
            cfg["tone"] = sorted(rng.randrange(0, 4096) for _ in range(TONE_KNOTS))
        bench.configure(cfg)
        slots = []
        for index, value in enumerate(values + [rng.randrange(0, LIN_LIMIT) for _ in range(64)]):
            flush = rng.random() < 0.1
            slots.append((index % 64, index // 64, flush, value, rng.randrange(0, 4096)))
        dut._log.info(f"tone curve {style}: {len(slots)} inputs")
        await bench.run(slots, direct=True)
    bench.finish(3 * len(values))


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-frame drops the slots in flight, and a slot right after it is merged"""
    rng = random.Random(606)
    bench = MergeBench(dut, rng)
    await bench.start()
    for exposures in (1, 2, 3):
        cfg = random_config(rng, exposures, rng.randrange(0, 4))
        pixels = [random_sample(rng, cfg, index % 16, index // 16) for index in range(64)]
        slots = raster(rng, 16, pixels)
        for cut in sorted(rng.sample(range(8, len(slots) - 8), 2), reverse=True):
            slots.insert(cut, "reset")
        bench.configure(cfg)
        await bench.run(slots)
    bench.finish(3 * 48)
