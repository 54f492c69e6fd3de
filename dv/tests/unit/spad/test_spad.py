"""Scratchpad unit tests: binary gather, plane slicing, luma ring flow and destination writes"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

VEC_WORDS = 8
SEGS = 8
SUB_BANKS = 8
LINE_W = 12
WORD_BITS = 32
GATHER_LAT = 8
LUMA_RING_ROWS = 32
DST_DRAIN_CYCLES = 6
MODE_BIN = 0
MODE_PLANE = 1
MASK32 = 0xFFFFFFFF


def ceil_div(a, b):
    return -(-a // b)


def read_build(dut):
    """Take the vector and line widths of the build from the harness ports."""
    global VEC_WORDS, SEGS, LINE_W
    VEC_WORDS = len(dut.vec_data) // WORD_BITS
    SEGS = VEC_WORDS
    LINE_W = len(dut.dst_line) // SUB_BANKS


def map_pitch(width, words, k_reader):
    """Row pitch: smallest value not below width*words with the reader's residue mod 8."""
    pitch = width * words
    while pitch % 8 != (k_reader * words) % 8:
        pitch += 1
    return pitch


def map_place(linear, words, x):
    """Sub-bank and line of a linear map word."""
    sub_bank = (linear + (x if words == 8 else 0)) % 8
    return sub_bank, linear >> 3


def ring_pitch(width):
    need = ceil_div(width, 4)
    pitch = 4
    while pitch < need:
        pitch += 8
    return pitch


def software_gather(amap, width, height, words, k, s, ox, oy, chunk):
    """Chunk words, live mask and live count of one output pixel, from the layout rules."""
    pad = (k - 1) // 2
    data = 0
    live = 0
    for w in range(VEC_WORDS):
        j = chunk * VEC_WORDS + w
        if j >= k * k * words:
            continue
        tap, g = divmod(j, words)
        dy, dx = divmod(tap, k)
        iy = s * oy + dy - pad
        ix = s * ox + dx - pad
        if 0 <= iy < height and 0 <= ix < width:
            live |= 1 << w
            data |= amap[iy][ix][g] << (32 * w)
    return data, live, bin(live).count("1")


def software_planes(frame, width, height, k, s, ox, oy, plane):
    """Plane vector segments and ones counts of one tile, from the bit-plane rule."""
    pad = (k - 1) // 2
    conv_w = ceil_div(width, s)
    segments = []
    for i in range(SEGS):
        segment = 0
        if ox + i < conv_w:
            for dy in range(k):
                for dx in range(k):
                    iy = s * oy + dy - pad
                    ix = s * (ox + i) + dx - pad
                    if 0 <= iy < height and 0 <= ix < width:
                        if (frame[iy][ix] >> plane) & 1:
                            segment |= 1 << (dy * k + dx)
        segments.append(segment)
    return segments


class Bench:
    """Cycle-stepped driver: every agent drives after the edge and observes in the read-only phase."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.agents = []
        read_build(dut)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        defaults = dict(rst_n=0, cfg_mode=0, cfg_k=1, cfg_s=1, cfg_pad=0, cfg_gin=1, cfg_groups=1,
                        cfg_window_words=1, cfg_src=0, cfg_dst=1, cfg_in_w=1, cfg_in_h=1,
                        cfg_in_pitch=8, cfg_conv_w=1, cfg_conv_h=1, cfg_ring_pitch=4,
                        job_frame_base=0, job_line_stride=0, layer_start=0, flush=0,
                        issue_valid=0, issue_group=0, issue_ox=0, issue_oy=0, issue_chunk=0,
                        issue_first=0, issue_last=0, dst_valid=0, dst_bank=0, dst_enable=0,
                        dst_line=0, dst_data=0, dst_mask=0, dbg_req=0, dbg_write=0, dbg_addr=0,
                        dbg_wdata=0, luma_req_ready=0, luma_rsp_valid=0, luma_rsp_data=0)
        for name, value in defaults.items():
            getattr(dut, name).value = value
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def step(self, drives=None):
        """Run one cycle: apply drives, let agents drive, then sample."""
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        for name, value in (drives or {}).items():
            getattr(self.dut, name).value = value
        for agent in self.agents:
            agent.drive(self)
        await ReadOnly()
        for agent in self.agents:
            agent.observe(self)

    def get(self, name):
        return int(getattr(self.dut, name).value)


class Watchdog:
    """Cycle budget of one wait, so that a stuck unit fails the test instead of hanging it."""

    FACTOR = 20

    def __init__(self, bench, expected, what):
        self.bench = bench
        self.what = what
        self.expected = expected
        self.deadline = bench.cycle + self.FACTOR * expected

    def check(self):
        assert self.bench.cycle <= self.deadline, (
            f"{self.what} not done after {self.FACTOR * self.expected} cycles "
            f"({self.FACTOR} times the expected {self.expected})")


class DebugPort:
    """Physical-address debug accesses, one per cycle."""

    @staticmethod
    def address(bank, line, sub_bank):
        return (bank << 15) | (line * 8 + sub_bank)

    @staticmethod
    async def write_words(bench, writes):
        for bank, line, sub_bank, value in writes:
            await bench.step(dict(dbg_req=1, dbg_write=1,
                                  dbg_addr=DebugPort.address(bank, line, sub_bank), dbg_wdata=value))
        await bench.step(dict(dbg_req=0, dbg_write=0))

    @staticmethod
    async def read_words(bench, places):
        results = []
        pending = list(places)
        issued = 0
        watchdog = Watchdog(bench, len(places) + 4, "debug reads")
        while len(results) < len(places):
            watchdog.check()
            drives = dict(dbg_req=0, dbg_write=0)
            if issued < len(pending):
                bank, line, sub_bank = pending[issued]
                drives = dict(dbg_req=1, dbg_write=0, dbg_addr=DebugPort.address(bank, line, sub_bank))
                issued += 1
            await bench.step(drives)
            if bench.get("dbg_rvalid"):
                results.append(bench.get("dbg_rdata"))
        await bench.step(dict(dbg_req=0))
        return results


class LumaMemory:
    """DMA read model: in-order beats after a random delay, random request ready."""

    def __init__(self, memory, rng, latency=(2, 40), ready_rate=0.7, beat_rate=0.8):
        self.memory = memory
        self.rng = rng
        self.latency = latency
        self.ready_rate = ready_rate
        self.beat_rate = beat_rate
        self.ready = 0
        self.queue = []
        self.sending = False
        self.requests = []

    def beat(self, address):
        value = 0
        for b in range(16):
            value |= self.memory.get(address + b, 0) << (8 * b)
        return value

    def drive(self, bench):
        dut = bench.dut
        self.ready = 1 if self.rng.random() < self.ready_rate else 0
        dut.luma_req_ready.value = self.ready
        self.sending = False
        if self.queue and self.queue[0][0] <= bench.cycle and self.rng.random() < self.beat_rate:
            due, address, left = self.queue[0]
            dut.luma_rsp_valid.value = 1
            dut.luma_rsp_data.value = self.beat(address)
            self.sending = True
            if left == 1:
                self.queue.pop(0)
            else:
                self.queue[0] = (due, address + 16, left - 1)
        else:
            dut.luma_rsp_valid.value = 0

    def observe(self, bench):
        if self.ready and bench.get("luma_req_valid"):
            address = bench.get("luma_req_addr")
            beats = bench.get("luma_req_beats")
            assert address % 16 == 0, f"luma request at {address:#x} is not 16-byte aligned"
            assert 1 <= beats <= 1023
            self.requests.append((address, beats))
            due = bench.cycle + self.rng.randint(*self.latency)
            if self.queue:
                due = max(due, self.queue[-1][0])
            self.queue.append((due, address, beats))


def layer_fields(mode, k, s, cin, width, height, pitch, src, groups=1):
    words = cin // 32 if mode != MODE_PLANE else 1
    return dict(cfg_mode=mode, cfg_k=k, cfg_s=s, cfg_pad=(k - 1) // 2, cfg_gin=words, cfg_groups=groups,
                cfg_window_words=k * k * words, cfg_src=src, cfg_dst=1 - src, cfg_in_w=width,
                cfg_in_h=height, cfg_in_pitch=pitch, cfg_conv_w=ceil_div(width, s),
                cfg_conv_h=ceil_div(height, s), cfg_ring_pitch=ring_pitch(width))


async def start_layer(bench, fields, job=None):
    drives = dict(fields)
    drives.update(job or {})
    drives["layer_start"] = 1
    await bench.step(drives)
    await bench.step(dict(layer_start=0))
    assert bench.get("spad_ready") == 0, "spad_ready stayed high after layer start"
    waited = 0
    while not bench.get("spad_ready"):
        await bench.step()
        waited += 1
        assert waited < 200, "spad_ready never rose"
    return waited


async def run_binary_case(bench, rng, cin, k, s, width, height, gap_rate=0.2):
    words = cin // 32
    pitch = map_pitch(width, words, k)
    src = rng.randint(0, 1)
    amap = [[[rng.getrandbits(32) for _ in range(words)] for _ in range(width)] for _ in range(height)]
    writes = []
    for y in range(height):
        for x in range(width):
            for g in range(words):
                linear = y * pitch + x * words + g
                sub_bank, line = map_place(linear, words, x)
                writes.append((src, line, sub_bank, amap[y][x][g]))
    await DebugPort.write_words(bench, writes)
    await start_layer(bench, layer_fields(MODE_BIN, k, s, cin, width, height, pitch, src))

    chunks = ceil_div(k * k * words, VEC_WORDS)
    commands = [(ox, oy, c) for oy in range(ceil_div(height, s)) for ox in range(ceil_div(width, s))
                for c in range(chunks)]
    issued = {}
    seen = 0
    index = 0
    watchdog = Watchdog(bench, int(len(commands) / (1 - gap_rate)) + GATHER_LAT, "binary layer")
    while seen < len(commands):
        watchdog.check()
        drives = dict(issue_valid=0)
        if index < len(commands) and rng.random() >= gap_rate:
            ox, oy, c = commands[index]
            drives = dict(issue_valid=1, issue_ox=ox, issue_oy=oy, issue_chunk=c,
                          issue_first=int(c == 0), issue_last=int(c == chunks - 1))
            issued[bench.cycle + 1] = commands[index]
            index += 1
        await bench.step(drives)
        if bench.get("vec_valid"):
            origin = bench.cycle - GATHER_LAT
            assert origin in issued, f"vector at cycle {bench.cycle} has no issue {GATHER_LAT} cycles earlier"
            ox, oy, c = issued.pop(origin)
            got = (bench.get("vec_ox"), bench.get("vec_oy"), bench.get("vec_chunk"))
            assert got == (ox, oy, c), f"command {got} copied for {(ox, oy, c)}"
            data, live, count = software_gather(amap, width, height, words, k, s, ox, oy, c)
            got_live = bench.get("vec_live")
            assert got_live == live, f"cin {cin} k {k} s {s} pixel ({ox},{oy}) chunk {c}: live {got_live:#x}, expected {live:#x}"
            assert bench.get("vec_live_count") == count
            got_data = bench.get("vec_data")
            for w in range(VEC_WORDS):
                if (live >> w) & 1:
                    assert (got_data >> (32 * w)) & MASK32 == (data >> (32 * w)) & MASK32, \
                        f"cin {cin} k {k} s {s} pixel ({ox},{oy}) chunk {c} word {w}"
            seen += 1
    for _ in range(3):
        await bench.step()
    assert bench.get("spad_idle") == 1, "spad_idle low after the last vector"
    return len(commands)


@cocotb.test()
async def test_binary_sweep(dut):
    """Every cin, k and stride on a small map with borders."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(11)
    total = 0
    for cin in range(32, 257, 32):
        for k in (1, 3, 5):
            if k * k * cin > 2304:
                continue
            for s in (1, 2):
                width = rng.choice([3, 5, 6, 7])
                height = rng.choice([3, 4, 5])
                total += await run_binary_case(bench, rng, cin, k, s, width, height)
                dut._log.info(f"binary cin {cin} k {k} s {s} on {width}x{height}: ok")
    dut._log.info(f"checked {total} vectors")


@cocotb.test()
async def test_binary_corners(dut):
    """Stride 2 on an odd width, and a 3x3 kernel on 32 channels (two chunks)."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(12)
    await run_binary_case(bench, rng, 64, 3, 2, 9, 7, gap_rate=0.0)
    dut._log.info("stride 2 on width 9: ok")
    await run_binary_case(bench, rng, 32, 3, 1, 6, 5, gap_rate=0.0)
    dut._log.info("3x3 on 32 channels: ok")
    await run_binary_case(bench, rng, 256, 3, 1, 4, 3, gap_rate=0.0)
    dut._log.info("3x3 on 256 channels: ok")


class PlaneIssuer:
    """Sequencer stand-in: issues a tile when the luma rows it needs are reported complete."""

    def __init__(self, width, height, k, s, groups, rng, gap_rate=0.0):
        self.width = width
        self.height = height
        self.k = k
        self.s = s
        self.pad = (k - 1) // 2
        self.rng = rng
        self.gap_rate = gap_rate
        conv_w = ceil_div(width, s)
        conv_h = ceil_div(height, s)
        self.commands = []
        for group in range(groups):
            for oy in range(conv_h):
                for tile in range(ceil_div(conv_w, SEGS)):
                    for plane in range(8):
                        self.commands.append((group, tile * SEGS, oy, plane))
        self.index = 0
        self.luma_rows = 0
        self.issued = {}
        self.first_cycle = None
        self.last_cycle = None
        self.max_rows = 0

    def need(self, group, oy):
        return group * self.height + min(self.s * oy + self.k - 1 - self.pad, self.height - 1) + 1

    def drive(self, bench):
        dut = bench.dut
        dut.issue_valid.value = 0
        if self.index >= len(self.commands):
            return
        group, ox, oy, plane = self.commands[self.index]
        if plane == 0 and self.luma_rows < self.need(group, oy):
            return
        if plane == 0 and self.rng.random() < self.gap_rate:
            return
        dut.issue_valid.value = 1
        dut.issue_group.value = group
        dut.issue_ox.value = ox
        dut.issue_oy.value = oy
        dut.issue_chunk.value = plane
        dut.issue_first.value = int(plane == 0)
        dut.issue_last.value = int(plane == 7)
        self.issued[bench.cycle] = self.commands[self.index]
        if self.first_cycle is None:
            self.first_cycle = bench.cycle
        self.last_cycle = bench.cycle
        self.index += 1

    def observe(self, bench):
        rows = bench.get("luma_rows")
        assert rows >= self.luma_rows, "luma_rows went backwards"
        self.luma_rows = rows


async def run_plane_case(bench, rng, width, height, k, s, base_offset, groups=2, latency=(2, 40),
                         gap_rate=0.0, stride_extra=None):
    dut = bench.dut
    stride = width + (stride_extra if stride_extra is not None else rng.randint(0, 40))
    frame_base = 0x10000 + base_offset
    frame = [[rng.getrandbits(8) for _ in range(width)] for _ in range(height)]
    memory = {}
    for y in range(height):
        for x in range(width):
            memory[frame_base + y * stride + x] = frame[y][x]
    luma = LumaMemory(memory, rng, latency=latency)
    issuer = PlaneIssuer(width, height, k, s, groups, rng, gap_rate)
    bench.agents = [luma]
    src = rng.randint(0, 1)
    fields = layer_fields(MODE_PLANE, k, s, 32, width, height, 0, src, groups=groups)
    await start_layer(bench, fields, dict(job_frame_base=frame_base, job_line_stride=stride))
    bench.agents.append(issuer)
    total = len(issuer.commands)
    seen = 0

    # Budget each luma row a full memory latency plus its beats at half a beat per cycle
    row_beats = ceil_div(width + 15, 16)
    row_cycles = latency[1] + 2 * row_beats
    watchdog = Watchdog(bench, total + groups * height * row_cycles, "plane layer")
    while seen < total:
        watchdog.check()
        await bench.step()
        if bench.get("vec_valid"):
            origin = bench.cycle - GATHER_LAT
            assert origin in issuer.issued, f"plane vector at cycle {bench.cycle} has no issue"
            group, ox, oy, plane = issuer.issued.pop(origin)
            got = (bench.get("vec_ox"), bench.get("vec_oy"), bench.get("vec_chunk"), bench.get("vec_group"))
            assert got == (ox, oy, plane, group), f"command {got} copied for {(ox, oy, plane, group)}"
            expected = software_planes(frame, width, height, k, s, ox, oy, plane)
            data = bench.get("vec_data")
            ones = bench.get("vec_ones")
            for i in range(SEGS):
                segment = (data >> (32 * i)) & MASK32
                assert segment == expected[i], (
                    f"plane w{width} k{k} s{s} base+{base_offset} tile ({ox},{oy}) group {group} plane {plane} "
                    f"segment {i}: {segment:#x}, expected {expected[i]:#x}")
                count = (ones >> (6 * i)) & 0x3F
                assert count == bin(expected[i]).count("1"), f"ones[{i}] {count}"
            assert bench.get("vec_live") == (1 << VEC_WORDS) - 1
            seen += 1
    bench.agents = []
    for _ in range(4):
        await bench.step(dict(issue_valid=0, luma_rsp_valid=0))
    assert bench.get("spad_idle") == 1, "spad_idle low after the plane layer"
    pixels = groups * ceil_div(width, s) * ceil_div(height, s)
    span = issuer.last_cycle - issuer.first_cycle + 1
    return pixels / span, total / span


@cocotb.test()
async def test_plane_slices(dut):
    """Plane vectors and ones counts for k 3 and 5, s 1 and 2, odd widths and every base alignment."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(21)
    for offset in range(16):
        k = (3, 5)[offset % 2]
        s = (1, 2)[(offset // 2) % 2]
        width = rng.choice([7, 11, 13, 21, 29])
        height = rng.choice([5, 6, 7])
        await run_plane_case(bench, rng, width, height, k, s, offset)
        dut._log.info(f"plane k {k} s {s} width {width} height {height} base +{offset}: ok")


@cocotb.test()
async def test_plane_flow(dut):
    """Luma ring flow control: random fill delays, tall frames that wrap the ring, issue gaps."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(22)
    for k, s, width, height, latency in ((5, 2, 23, 70, (1, 150)), (3, 1, 17, 45, (20, 200)),
                                         (5, 1, 9, 40, (1, 3)), (3, 2, 33, 37, (50, 120))):
        rate, _ = await run_plane_case(bench, rng, width, height, k, s, rng.randint(0, 15),
                                       latency=latency, gap_rate=0.1)
        dut._log.info(f"plane flow k {k} s {s} width {width} height {height}: ok, {rate:.2f} pixels per cycle")


@cocotb.test()
async def test_plane_rate(dut):
    """Plane-mode issue rate with a 120-cycle memory, two channel groups."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(23)
    results = []
    for k, s, width, height in ((5, 2, 160, 24), (5, 2, 640, 8), (5, 2, 32, 40), (5, 2, 20, 40),
                                (3, 1, 64, 20), (5, 1, 24, 24), (3, 2, 48, 30)):
        pixels, vectors = await run_plane_case(bench, rng, width, height, k, s, rng.randint(0, 15),
                                               latency=(120, 130), stride_extra=64)
        results.append((k, s, width, pixels, vectors))
        dut._log.info(f"plane rate k {k} s {s} width {width}: {pixels:.3f} output pixels and "
                      f"{vectors:.3f} plane vectors per cycle per group")
    # A tile of SEGS pixels takes eight plane vectors, so a narrower vector lowers the pixel floor
    pixel_floor = 0.9 * SEGS / 8
    for k, s, width, pixels, vectors in results:
        assert vectors >= 0.9, f"plane vector rate {vectors:.3f} below 0.9 for k {k} s {s} width {width}"
        if ceil_div(width, s) % SEGS == 0:
            assert pixels >= pixel_floor, \
                f"plane pixel rate {pixels:.3f} below {pixel_floor:.2f} for k {k} s {s} width {width}"


@cocotb.test()
async def test_destination(dut):
    """Destination writes with and without merge, read back through the debug port."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(31)
    bank = 1
    image = {}
    lines = 16
    # Fill the area with known words
    writes = []
    for line in range(lines):
        for sub_bank in range(SUB_BANKS):
            value = rng.getrandbits(32)
            image[(line, sub_bank)] = value
            writes.append((bank, line, sub_bank, value))
    await DebugPort.write_words(bench, writes)

    requests = []
    for n in range(300):
        if n < 100:
            enable = 1 << (n % SUB_BANKS)
        else:
            enable = rng.getrandbits(SUB_BANKS) or 1
        entry = []
        for sub_bank in range(SUB_BANKS):
            line = rng.randrange(lines)
            data = rng.getrandbits(32)
            mask = MASK32 if rng.random() < 0.4 else rng.getrandbits(32)
            entry.append((line, data, mask))
        requests.append((enable, entry))

    accepted = 0
    first = None
    index = 0
    pending_ready_cycles = 0
    while index < len(requests):
        enable, entry = requests[index]
        line_bits = sum(entry[i][0] << (LINE_W * i) for i in range(SUB_BANKS))
        data_bits = sum(entry[i][1] << (WORD_BITS * i) for i in range(SUB_BANKS))
        mask_bits = sum(entry[i][2] << (WORD_BITS * i) for i in range(SUB_BANKS))
        await bench.step(dict(dst_valid=1, dst_bank=bank, dst_enable=enable, dst_line=line_bits,
                              dst_data=data_bits, dst_mask=mask_bits))
        if first is None:
            first = bench.cycle
        if bench.get("dst_ready"):
            for i in range(SUB_BANKS):
                if (enable >> i) & 1:
                    line, data, mask = entry[i]
                    old = image[(line, i)]
                    image[(line, i)] = (old & ~mask & MASK32) | (data & mask)
            accepted += 1
            index += 1
            if index == 100:
                pending_ready_cycles = bench.cycle - first + 1
        assert bench.cycle - first < 5000
    # Drain both held requests, each with a merge wait and a merge cycle
    await bench.step(dict(dst_valid=0))
    drain = 1
    while not bench.get("dst_idle") and drain < DST_DRAIN_CYCLES:
        await bench.step()
        drain += 1
    assert bench.get("dst_idle") == 1, f"destination port not idle {DST_DRAIN_CYCLES} cycles after the last request"
    dut._log.info(f"{accepted} destination requests, the first 100 on rotating sub-banks in {pending_ready_cycles} cycles")
    assert pending_ready_cycles <= 101, "single sub-bank requests on rotating sub-banks were not taken one per cycle"

    places = [(bank, line, sub_bank) for line in range(lines) for sub_bank in range(SUB_BANKS)]
    values = await DebugPort.read_words(bench, places)
    for (b, line, sub_bank), value in zip(places, values):
        assert value == image[(line, sub_bank)], f"line {line} sub-bank {sub_bank}: {value:#x}, expected {image[(line, sub_bank)]:#x}"
    dut._log.info("destination contents match after read back")


@cocotb.test()
async def test_flush_mid_layer(dut):
    """A flush in the middle of a plane layer leaves the unit idle, and the next layer runs clean."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(41)
    width, height = 27, 30
    frame_base = 0x20000
    memory = {frame_base + y * 64 + x: rng.getrandbits(8) for y in range(height) for x in range(width)}
    luma = LumaMemory(memory, rng, latency=(5, 60))
    issuer = PlaneIssuer(width, height, 5, 2, 2, rng)
    bench.agents = [luma]
    await start_layer(bench, layer_fields(MODE_PLANE, 5, 2, 32, width, height, 0, 0, groups=2),
                      dict(job_frame_base=frame_base, job_line_stride=64))
    bench.agents.append(issuer)
    for _ in range(300):
        await bench.step()
    dut._log.info(f"flushing after {issuer.index} plane issues")
    bench.agents = []
    await bench.step(dict(flush=1, issue_valid=0, luma_rsp_valid=0))
    waited = 0
    while not bench.get("spad_idle"):
        await bench.step()
        waited += 1
        assert waited < 50, "spad_idle stayed low during flush"
    await bench.step(dict(flush=0))
    dut._log.info(f"idle {waited} cycles into the flush")
    await run_plane_case(bench, rng, 19, 9, 3, 1, 5)
    dut._log.info("plane layer after the flush: ok")
    await run_binary_case(bench, rng, 64, 3, 1, 5, 4)
    dut._log.info("binary layer after the flush: ok")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset during a plane layer with fills outstanding leaves the unit idle, and later layers run clean."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(51)
    width, height = 45, 40
    frame_base = 0x30000
    memory = {frame_base + y * 96 + x: rng.getrandbits(8) for y in range(height) for x in range(width)}
    luma = LumaMemory(memory, rng, latency=(20, 80))
    issuer = PlaneIssuer(width, height, 5, 1, 2, rng)
    bench.agents = [luma]
    await start_layer(bench, layer_fields(MODE_PLANE, 5, 1, 32, width, height, 0, 1, groups=2),
                      dict(job_frame_base=frame_base, job_line_stride=96))
    bench.agents.append(issuer)

    # Run until tiles are issued and several requests still owe beats
    waited = 0
    while issuer.index < 120 or len(luma.queue) < 3:
        await bench.step()
        waited += 1
        assert waited < 20_000, "plane layer never reached mid traffic"
    owed = sum(left for _, _, left in luma.queue)
    dut._log.info(f"resetting after {issuer.index} plane issues with {len(luma.queue)} requests "
                  f"and {owed} beats outstanding")

    # Hold reset for four cycles, as the soft reset does, with the memory port quiet
    bench.agents = []
    await bench.step(dict(rst_n=0, issue_valid=0, luma_rsp_valid=0, luma_req_ready=0))
    for _ in range(3):
        await bench.step()
    await bench.step(dict(rst_n=1))
    for _ in range(2):
        await bench.step()
        assert bench.get("luma_req_valid") == 0, "luma request after reset"
        assert bench.get("spad_idle") == 1, "spad_idle low after reset"
        assert bench.get("luma_rows") == 0, "luma_rows kept across reset"
        assert bench.get("vec_valid") == 0, "vector after reset"
    dut._log.info("idle after reset")

    await run_binary_case(bench, rng, 96, 3, 1, 6, 5)
    dut._log.info("binary layer after the reset: ok")
    await run_plane_case(bench, rng, 21, 9, 3, 1, 7)
    dut._log.info("plane layer after the reset: ok")


async def expect_no_vector(bench, cycles, what):
    for _ in range(cycles):
        await bench.step()
        assert bench.get("vec_valid") == 0, f"vector at cycle {bench.cycle} from an issue {what}"


@cocotb.test()
async def test_issue_in_reset_and_flush(dut):
    """An issue offered during the last reset cycles or in a one-cycle flush yields no vector."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(61)
    cin, k, s, width, height = 64, 3, 1, 6, 5
    words = cin // 32
    pitch = map_pitch(width, words, k)
    fields = layer_fields(MODE_BIN, k, s, cin, width, height, pitch, 0)
    command = dict(issue_ox=2, issue_oy=1, issue_chunk=0, issue_first=1, issue_last=0)

    # Offer an issue in the single flush cycle of a running binary layer
    await start_layer(bench, fields)
    await bench.step(dict(issue_valid=1, flush=1, **command))
    await bench.step(dict(issue_valid=0, flush=0))
    await expect_no_vector(bench, 2 * GATHER_LAT, "in a flush cycle")
    dut._log.info("issue in a flush cycle dropped")

    # Hold an issue through the last four reset cycles
    await start_layer(bench, fields)
    await bench.step(dict(rst_n=0, issue_valid=1, **command))
    for _ in range(3):
        await bench.step()
    await bench.step(dict(rst_n=1, issue_valid=0))
    await expect_no_vector(bench, 2 * GATHER_LAT, "during reset")
    dut._log.info("issue during reset dropped")

    # Check the unit still gathers correctly after both
    await run_binary_case(bench, rng, cin, k, s, width, height)
    dut._log.info("binary layer after the dropped issues: ok")
