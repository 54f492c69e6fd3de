"""Window and denoise unit tests: mirrored taps and filtered pixels against the specification"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

PIX_W = 12
PIX_MAX = (1 << PIX_W) - 1
TAPS = 9
CENTRE_TAP = 4
SIGMA_KNOTS = 33
MOTION_KNOTS = 17
SIGMA_F = 7
MOTION_F = 8
SIGMA_W = 12
INV_SIGMA_W = 16
ALPHA_W = 7
ALPHA_ONE = 64
DISTANCE_SHIFT = 15
RECIP = [0, 32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096, 3641]
DRAIN_CYCLES = 200


def mirror(u, size):
    """Same-colour mirror of a column or row index."""
    if u < 0:
        return -u
    if u > size - 1:
        return 2 * (size - 1) - u
    return u


def interp_num(knots, u, frac_bits):
    """Unrounded interpolation numerator of a curve."""
    i = u >> frac_bits
    f = u & ((1 << frac_bits) - 1)
    return knots[i] * (1 << frac_bits) + (knots[i + 1] - knots[i]) * f


def interp(knots, u, frac_bits):
    return (interp_num(knots, u, frac_bits) + (1 << (frac_bits - 1))) >> frac_bits


def window_taps(frame, cx, cy):
    """Nine same-colour taps, their differences and the centre reference."""
    cur, ref, width, height = frame["cur"], frame["ref"], frame["width"], frame["height"]
    taps, diffs = [], []
    for j in range(TAPS):
        dy = 2 * (j // 3 - 1)
        dx = 2 * (j % 3 - 1)
        u = mirror(cx + dx, width)
        v = mirror(cy + dy, height)
        reference = ref[v][u] if frame["ref_enable"] else 0
        taps.append(cur[v][u])
        diffs.append(abs(cur[v][u] - reference))
    centre_ref = ref[cy][cx] if frame["ref_enable"] else 0
    return taps, diffs, centre_ref


def denoise(taps, diffs, r, frame):
    """Output pixel from the nine taps, by the specification's integer steps."""
    curves = frame["curves"]
    c = taps[CENTRE_TAP]
    m = sum(diffs)
    n = min((m * interp(curves["inv_sigma"], c, SIGMA_F)) >> 8, PIX_MAX)
    alpha = interp(curves["motion"], n, MOTION_F) if frame["ref_enable"] else ALPHA_ONE
    threshold = frame["sigma_k"] * interp_num(curves["sigma"], c, SIGMA_F)
    included = [t for j, t in enumerate(taps)
                if j == CENTRE_TAP or abs(t - c) * (1 << DISTANCE_SHIFT) <= threshold]
    count = len(included)
    sf = (sum(included) * RECIP[count] + 16384) >> 15
    out = r + ((alpha * (sf - r) + 32) >> 6)
    return min(max(out, 0), PIX_MAX)


def pack(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (i * width)
    return word


def unpack(word, width, count):
    return [(word >> (i * width)) & ((1 << width) - 1) for i in range(count)]


def random_curves(rng):
    """Random sigma, inverse sigma and motion knots in their register ranges."""
    sigma_top = rng.choice([64, 512, 4095])
    inv_top = rng.choice([64, 1024, 65535])
    return {
        "sigma": [rng.randint(0, sigma_top) for _ in range(SIGMA_KNOTS)],
        "inv_sigma": [rng.randint(0, inv_top) for _ in range(SIGMA_KNOTS)],
        "motion": [rng.randint(0, ALPHA_ONE) for _ in range(MOTION_KNOTS)],
    }


def random_frame(rng, width, height, ref_enable, curves=None, sigma_k=None):
    """A frame of noise, a smooth scene or a scene with a moving patch."""
    kind = rng.choice(["noise", "scene", "motion"])
    cur = []
    ref = []
    for y in range(height):
        cur_row, ref_row = [], []
        for x in range(width):
            if kind == "noise":
                value = rng.randint(0, PIX_MAX)
                previous = rng.randint(0, PIX_MAX)
            else:
                base = (x * 37 + y * 53 + (x & 1) * 600 + (y & 1) * 300) % 3000
                value = min(max(base + rng.randint(-60, 60), 0), PIX_MAX)
                previous = min(max(value + rng.randint(-40, 40), 0), PIX_MAX)
                if kind == "motion" and (x // 6 + y // 4) % 3 == 0:
                    previous = rng.randint(0, PIX_MAX)
            cur_row.append(value)
            ref_row.append(previous)
        cur.append(cur_row)
        ref.append(ref_row)
    return {
        "width": width,
        "height": height,
        "ref_enable": ref_enable,
        "cur": cur,
        "ref": ref,
        "curves": curves if curves is not None else random_curves(rng),
        "sigma_k": sigma_k if sigma_k is not None else rng.randint(0, 255),
        "kind": kind,
    }


def edge_frame(rng, width, height, step):
    """Taps exactly at and one past a sigma threshold of `step` codes, flat curves, K of 1.0."""
    cur = []
    for y in range(height):
        row = []
        for x in range(width):
            offset = rng.choice([-step - 1, -step, 0, step, step + 1])
            row.append(2000 + offset)
        cur.append(row)
    ref = [[min(max(v + rng.randint(-3, 3), 0), PIX_MAX) for v in row] for row in cur]
    return {
        "width": width,
        "height": height,
        "ref_enable": True,
        "cur": cur,
        "ref": ref,
        "curves": {
            "sigma": [16 * step] * SIGMA_KNOTS,
            "inv_sigma": [rng.randint(0, 4096) for _ in range(SIGMA_KNOTS)],
            "motion": [rng.randint(0, ALPHA_ONE) for _ in range(MOTION_KNOTS)],
        },
        "sigma_k": 16,
        "kind": "threshold edge",
    }


def slots(frame):
    """Slots as frame control issues them: H + 2 rows of W + 2, flush slots last."""
    width, height = frame["width"], frame["height"]
    for y in range(height + 2):
        for x in range(width + 2):
            yield x, y, x >= width or y >= height


class Bench:
    """Drives cfg, curves and tone slots; records window and output pixels each cycle."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.issued = []
        self.windows = []
        self.outputs = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle()
        self.dut.cfg_start.value = 0
        self.dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    def idle(self):
        self.dut.tone_valid.value = 0
        self.dut.tone_x.value = 0
        self.dut.tone_y.value = 0
        self.dut.tone_flush.value = 0
        self.dut.tone_current.value = 0
        self.dut.tone_reference.value = 0

    def configure(self, frame):
        dut = self.dut
        dut.cfg_width.value = frame["width"]
        dut.cfg_height.value = frame["height"]
        dut.cfg_ref_enable.value = int(frame["ref_enable"])
        dut.cfg_sigma_k.value = frame["sigma_k"]
        dut.sigma_knots.value = pack(frame["curves"]["sigma"], SIGMA_W)
        dut.inv_sigma_knots.value = pack(frame["curves"]["inv_sigma"], INV_SIGMA_W)
        dut.motion_knots.value = pack(frame["curves"]["motion"], ALPHA_W)

    async def step(self):
        """Finish the cycle: sample the outputs after the clock edge."""
        await ReadOnly()
        dut = self.dut
        if dut.win_valid.value:
            self.windows.append((self.cycle, int(dut.win_x.value), int(dut.win_y.value),
                                 unpack(int(dut.win_current.value), PIX_W, TAPS),
                                 unpack(int(dut.win_difference.value), PIX_W, TAPS),
                                 int(dut.win_reference.value)))
        if dut.out_valid.value:
            self.outputs.append((self.cycle, int(dut.out_x.value), int(dut.out_y.value),
                                 int(dut.out_pixel.value)))
        await RisingEdge(dut.clk)
        self.cycle += 1

    async def run_frame(self, frame, idle_chance=0.0):
        """Start a frame, issue its slots and wait until the pipeline has drained."""
        dut = self.dut
        self.issued = []
        self.windows = []
        self.outputs = []
        self.configure(frame)
        dut.cfg_start.value = 1
        self.idle()
        await self.step()
        dut.cfg_start.value = 0
        for x, y, flush in slots(frame):
            while self.rng.random() < idle_chance:
                self.idle()
                await self.step()
            dut.tone_valid.value = 1
            dut.tone_x.value = x
            dut.tone_y.value = y
            dut.tone_flush.value = int(flush)
            if flush:
                dut.tone_current.value = self.rng.randint(0, PIX_MAX)
                dut.tone_reference.value = self.rng.randint(0, PIX_MAX)
            else:
                dut.tone_current.value = frame["cur"][y][x]
                dut.tone_reference.value = frame["ref"][y][x]
            if x >= 2 and y >= 2:
                self.issued.append(self.cycle)
            await self.step()
        self.idle()
        expected = frame["width"] * frame["height"]
        for _ in range(DRAIN_CYCLES):
            if len(self.outputs) >= expected:
                break
            await self.step()

    def check(self, frame, label):
        """Compare every window and output pixel with the specification."""
        log = self.dut._log
        width, height = frame["width"], frame["height"]
        expected = width * height
        errors = []
        if len(self.windows) != expected:
            errors.append(f"{len(self.windows)} window outputs, expected {expected}")
        if len(self.outputs) != expected:
            errors.append(f"{len(self.outputs)} output pixels, expected {expected}")
        window_latency = {w[0] - c for w, c in zip(self.windows, self.issued)}
        output_latency = {o[0] - c for o, c in zip(self.outputs, self.issued)}
        if len(window_latency) > 1 or len(output_latency) > 1:
            errors.append(f"latency varies: window {sorted(window_latency)}, "
                          f"output {sorted(output_latency)}")
        included_counts = [0] * (TAPS + 1)
        at_threshold = 0
        for index in range(min(len(self.windows), len(self.outputs), expected)):
            cy, cx = divmod(index, width)
            taps, diffs, r = window_taps(frame, cx, cy)
            pixel = denoise(taps, diffs, r, frame)
            _, wx, wy, wtaps, wdiffs, wref = self.windows[index]
            _, ox, oy, opixel = self.outputs[index]
            if (wx, wy) != (cx, cy) or (ox, oy) != (cx, cy):
                errors.append(f"pixel {index}: window at ({wx}, {wy}), output at ({ox}, {oy}), "
                              f"expected ({cx}, {cy})")
            elif wtaps != taps or wdiffs != diffs or wref != r:
                errors.append(f"({cx}, {cy}): taps {wtaps} diffs {wdiffs} ref {wref}, "
                              f"expected {taps} {diffs} {r}")
            elif opixel != pixel:
                errors.append(f"({cx}, {cy}): output {opixel}, expected {pixel}")
            c = taps[CENTRE_TAP]
            threshold = frame["sigma_k"] * interp_num(frame["curves"]["sigma"], c, SIGMA_F)
            count = sum(1 for j, t in enumerate(taps)
                        if j == CENTRE_TAP or abs(t - c) * (1 << DISTANCE_SHIFT) <= threshold)
            included_counts[count] += 1
            at_threshold += sum(1 for j, t in enumerate(taps)
                                if j != CENTRE_TAP and abs(t - c) * (1 << DISTANCE_SHIFT) == threshold)
        for error in errors[:10]:
            log.error("%s: %s", label, error)
        latency = (f"window {min(window_latency)}, output {min(output_latency)} cycles"
                   if window_latency and output_latency else "no outputs")
        log.info("%s: %dx%d %s, ref %s, K %d: %d pixels checked, %d mismatches, latency %s, "
                 "included taps histogram %s, %d taps exactly at the threshold", label, width, height,
                 frame["kind"], "on" if frame["ref_enable"] else "off", frame["sigma_k"], expected,
                 len(errors), latency, included_counts[1:], at_threshold)
        assert not errors, f"{label}: {len(errors)} mismatches"


async def new_bench(dut):
    rng = random.Random(random.getrandbits(32))
    bench = Bench(dut, rng)
    await bench.start()
    return bench


@cocotb.test()
async def test_smallest_frame(dut):
    """16x8 with the reference on and off"""
    bench = await new_bench(dut)
    for ref_enable in (True, False):
        frame = random_frame(bench.rng, 16, 8, ref_enable)
        await bench.run_frame(frame)
        bench.check(frame, "smallest")


@cocotb.test()
async def test_widths(dut):
    """Widths on and off a multiple of eight, random curves and K"""
    bench = await new_bench(dut)
    sizes = [(24, 8), (18, 10), (30, 8), (40, 12), (34, 10), (62, 8), (16, 14), (50, 16)]
    for width, height in sizes:
        frame = random_frame(bench.rng, width, height, bench.rng.random() < 0.7)
        await bench.run_frame(frame)
        bench.check(frame, f"width {width}")


@cocotb.test()
async def test_reference_off(dut):
    """Reference disabled: REF samples on the tone port are ignored and alpha is 64"""
    bench = await new_bench(dut)
    for width, height in [(20, 8), (42, 10)]:
        frame = random_frame(bench.rng, width, height, False)
        await bench.run_frame(frame)
        bench.check(frame, "reference off")


@cocotb.test()
async def test_widest_frame(dut):
    """The widest frame of the build, and two pixels narrower"""
    bench = await new_bench(dut)
    widest = int(dut.max_width.value)
    for width in (widest, widest - 2):
        frame = random_frame(bench.rng, width, 8, True)
        await bench.run_frame(frame)
        bench.check(frame, f"widest {width}")


@cocotb.test()
async def test_back_to_back(dut):
    """Frames started as soon as the previous one has drained, each with new settings"""
    bench = await new_bench(dut)
    for width, height in [(40, 12), (24, 8), (48, 10), (16, 8)]:
        frame = random_frame(bench.rng, width, height, bench.rng.random() < 0.5)
        await bench.run_frame(frame)
        bench.check(frame, f"back to back {width}x{height}")


@cocotb.test()
async def test_idle_slots(dut):
    """Frame control pauses issue on a stalled stream; the window keeps its place"""
    bench = await new_bench(dut)
    for width, height in [(26, 10), (32, 8)]:
        frame = random_frame(bench.rng, width, height, True)
        await bench.run_frame(frame, idle_chance=0.3)
        bench.check(frame, f"idle slots {width}x{height}")


@cocotb.test()
async def test_threshold_edge(dut):
    """Taps exactly at the sigma threshold are included and one code past it are not"""
    bench = await new_bench(dut)
    for step in (1, 7, 40):
        frame = edge_frame(bench.rng, 24, 10, step)
        await bench.run_frame(frame)
        bench.check(frame, f"threshold edge {step}")


@cocotb.test()
async def test_motion_extremes(dut):
    """n saturated at 4,095 and held at 0: the last and first motion segments"""
    bench = await new_bench(dut)
    for inv_top in (65535, 0):
        curves = random_curves(bench.rng)
        curves["inv_sigma"] = [inv_top] * SIGMA_KNOTS
        frame = random_frame(bench.rng, 22, 8, True, curves=curves)
        await bench.run_frame(frame)
        bench.check(frame, f"inverse sigma {inv_top}")


@cocotb.test()
async def test_reference_only(dut):
    """A motion curve that starts at 0, with n held at 0, gives alpha 0 and returns the reference"""
    bench = await new_bench(dut)
    curves = random_curves(bench.rng)
    curves["inv_sigma"] = [0] * SIGMA_KNOTS
    curves["motion"][0] = 0
    frame = random_frame(bench.rng, 20, 8, True, curves=curves)

    # Confirm from the model that every pixel takes its reference
    for y in range(frame["height"]):
        for x in range(frame["width"]):
            taps, diffs, r = window_taps(frame, x, y)
            assert denoise(taps, diffs, r, frame) == r, f"({x}, {y}) does not take the reference"

    await bench.run_frame(frame)
    bench.check(frame, "alpha 0")


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset in the middle of a frame, then a frame that starts in the first cycle after it"""
    bench = await new_bench(dut)
    frame = random_frame(bench.rng, 40, 12, True)
    issue = cocotb.start_soon(bench.run_frame(frame))
    for _ in range(frame["width"] * 6):
        await RisingEdge(dut.clk)
    issue.cancel()
    dut.rst_n.value = 0
    bench.idle()
    dut.cfg_start.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    frame = random_frame(bench.rng, 18, 8, True)
    await bench.run_frame(frame)
    bench.check(frame, "after reset")


@cocotb.test()
async def test_random_sizes(dut):
    """Random even sizes with every width residue modulo eight, settings and curves"""
    bench = await new_bench(dut)
    widest = int(dut.max_width.value)
    for residue in (0, 2, 4, 6):
        width = min(8 * bench.rng.randint(2, 12) + residue, widest)
        height = 2 * bench.rng.randint(4, 9)
        frame = random_frame(bench.rng, width, height, bench.rng.random() < 0.6)
        await bench.run_frame(frame, idle_chance=bench.rng.choice([0.0, 0.1]))
        bench.check(frame, f"random {width}x{height}")
