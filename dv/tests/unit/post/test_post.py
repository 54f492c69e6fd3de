"""Post-processing unit tests against a NumPy threshold, pool, pack and score model."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

MODE_BIN = 0
MODE_PLANE = 1
MODE_SCORE = 2
POST_CREDITS = 32
SUM_DELAY = 12
THR_ENTRIES = 2048
CAND_CAP = 1024
SUB_BANKS = 8


def sat16(value):
    return max(-32768, min(32767, int(value)))


def pitch_for(width, words, reader_kernel):
    pitch = width * words
    while pitch % 8 != (reader_kernel * words) % 8:
        pitch += 1
    return pitch


def sub_bank(linear, words, x):
    return ((linear & 7) + (x & 7)) & 7 if words == 8 else linear & 7


class Layer:
    """One layer as post-processing sees it, with its expected map and candidates."""

    def __init__(self, rng, lanes, segs, mode, cout, conv_w, conv_h, pool, dst, cand=0,
                 thr_base=None, tie_rate=0.15):
        self.mode = mode
        self.cout = cout
        self.conv_w = conv_w
        self.conv_h = conv_h
        self.pool = pool
        self.dst = dst
        self.cand = cand
        self.lanes = lanes
        self.segs = segs
        if mode == MODE_SCORE:
            self.gout = (cout + 1) // 2
            self.groups = 1
        else:
            self.gout = cout // 32
            self.groups = (cout + lanes - 1) // lanes
        self.out_w = conv_w // 2 if pool else conv_w
        self.out_h = conv_h // 2 if pool else conv_h
        self.out_pitch = pitch_for(self.out_w, self.gout, rng.choice([1, 3, 5]))
        self.thr_base = rng.randrange(THR_ENTRIES) if thr_base is None else thr_base
        channels = self.groups * lanes
        span = 3000 if mode == MODE_PLANE else 400
        self.sums = np.array([[[[rng.randint(-span, span) for _ in range(lanes)]
                                for _ in range(conv_w)] for _ in range(conv_h)]
                              for _ in range(self.groups)], dtype=np.int64)
        if mode == MODE_SCORE:
            self.level = np.array([rng.randint(-200, 200) for _ in range(channels)], dtype=np.int64)
            for index in range(min(4, conv_w)):
                self.sums[0, 0, index, 0] = 32767 if index % 2 == 0 else -32768
                self.level[0] = rng.choice([300, -300, 0])
        else:
            self.level = np.array([rng.randint(-span // 2, span // 2) for _ in range(channels)],
                                  dtype=np.int64)
        self.flip = np.array([rng.randrange(2) for _ in range(channels)], dtype=np.int64)
        # Put some sums exactly on their thresholds
        for group in range(self.groups):
            for y in range(conv_h):
                for x in range(conv_w):
                    for lane in range(lanes):
                        if rng.random() < tie_rate and mode != MODE_SCORE:
                            self.sums[group, y, x, lane] = self.level[group * lanes + lane]

    def table_entries(self):
        entries = {}
        for channel in range(self.groups * self.lanes):
            value = (int(self.flip[channel]) << 16) | (int(self.level[channel]) & 0xFFFF)
            entries[(self.thr_base + channel) % THR_ENTRIES] = value
        return entries

    def expected_words(self):
        """Linear word address to value, the whole map of the layer."""
        words = {}
        if self.mode == MODE_SCORE:
            scores = self.scores()
            for y in range(self.out_h):
                for x in range(self.out_w):
                    for index in range(self.gout):
                        low = int(scores[y, x, 2 * index]) & 0xFFFF
                        high = int(scores[y, x, 2 * index + 1]) & 0xFFFF if 2 * index + 1 < self.cout else 0
                        words[(y * self.out_pitch + x * self.gout + index, x)] = low | (high << 16)
            return words
        bits = np.zeros((self.conv_h, self.conv_w, self.groups * self.lanes), dtype=np.int64)
        for group in range(self.groups):
            for lane in range(self.lanes):
                channel = group * self.lanes + lane
                values = self.sums[group, :, :, lane]
                if self.flip[channel]:
                    bits[:, :, channel] = values <= self.level[channel]
                else:
                    bits[:, :, channel] = values >= self.level[channel]
        if self.pool:
            trimmed = bits[:2 * self.out_h, :2 * self.out_w, :]
            bits = (trimmed[0::2, 0::2] | trimmed[0::2, 1::2] | trimmed[1::2, 0::2] |
                    trimmed[1::2, 1::2])
        for y in range(self.out_h):
            for x in range(self.out_w):
                for index in range(self.gout):
                    value = 0
                    for bit in range(32):
                        value |= int(bits[y, x, 32 * index + bit]) << bit
                    words[(y * self.out_pitch + x * self.gout + index, x)] = value
        return words

    def scores(self):
        scores = np.zeros((self.conv_h, self.conv_w, 16), dtype=np.int64)
        for lane in range(min(self.lanes, 16)):
            if lane < self.cout:
                scores[:, :, lane] = np.clip(self.sums[0, :, :, lane] + self.level[lane], -32768, 32767)
        return scores

    def candidates(self, cand_thresh):
        if self.mode != MODE_SCORE or not self.cand:
            return []
        scores = self.scores()
        found = []
        for y in range(self.conv_h):
            for x in range(self.conv_w):
                if scores[y, x, 0] > cand_thresh:
                    found.append((x, y, [int(v) for v in scores[y, x, :]]))
        return found


class PostBench:
    def __init__(self, dut, rng, ready_rate=0.7, dma_ready_rate=0.5):
        self.dut = dut
        self.rng = rng
        self.lanes = len(dut.sum_data) // 16
        self.segs = 8
        self.ready_rate = ready_rate
        self.dma_ready_rate = dma_ready_rate
        self.dma_drop_on_flush = False
        self.hold_until = 0
        self.cycle = 0
        self.credits = POST_CREDITS
        self.memory = {}
        self.writes = []
        self.write_cycles = []
        self.records = {}
        self.accepted = 0
        self.done_queue = []
        self.released = [0, 0]
        self.loaded_pulses = [0, 0]
        self.sum_queue = []
        self.errors = 0

    def fail(self, message):
        self.errors += 1
        self.dut._log.error(message)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in ["rst_n", "cfg_mode", "cfg_pool", "cfg_cout", "cfg_gout", "cfg_groups",
                     "cfg_conv_w", "cfg_conv_h", "cfg_out_w", "cfg_out_h", "cfg_out_pitch",
                     "cfg_dst", "cfg_cand", "job_frame_start", "job_cand_base", "job_scale",
                     "job_start", "layer_start", "flush", "cand_restore", "frame_close",
                     "cand_thresh", "sum_valid", "sum_group", "sum_slot", "sum_ox", "sum_oy",
                     "sum_group_last", "sum_layer_last", "sum_data", "tload_valid", "tload_slot",
                     "tload_thr", "table_write", "table_addr", "table_wdata", "dst_ready",
                     "cand_req_ready", "cand_done", "cand_done_resp"]:
            getattr(dut, name).value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def step(self):
        """Serve the destination port and the candidate DMA for one cycle."""
        dut = self.dut
        rng = self.rng
        ready = int(rng.random() < self.ready_rate and self.cycle >= self.hold_until)
        dut.dst_ready.value = ready
        if int(dut.dst_valid.value) and ready:
            self.record_write()
        dma_ready = int(rng.random() < self.dma_ready_rate) and not int(dut.flush.value)
        dut.cand_req_ready.value = dma_ready
        if int(dut.cand_req_valid.value) and dma_ready:
            self.record_candidate()
        done = 0
        if self.done_queue and self.done_queue[0] <= self.cycle:
            self.done_queue.pop(0)
            done = 1
        dut.cand_done.value = done
        await FallingEdge(dut.clk)
        self.cycle += 1
        if int(dut.credit_ret.value):
            self.credits += 1
        released = int(dut.tload_released.value)
        loaded = int(dut.tload_loaded.value)
        for slot in range(2):
            self.released[slot] += (released >> slot) & 1
            self.loaded_pulses[slot] += (loaded >> slot) & 1

    def record_write(self):
        dut = self.dut
        bank = int(dut.dst_bank.value)
        enable = int(dut.dst_enable.value)
        lines = int(dut.dst_line.value)
        data = int(dut.dst_data.value)
        mask = int(dut.dst_mask.value)
        line_bits = len(dut.dst_line) // SUB_BANKS
        request = []
        for index in range(SUB_BANKS):
            if not (enable >> index) & 1:
                continue
            line = (lines >> (line_bits * index)) & ((1 << line_bits) - 1)
            word = (data >> (32 * index)) & 0xFFFFFFFF
            bits = (mask >> (32 * index)) & 0xFFFFFFFF
            key = (bank, index, line)
            old = self.memory.get(key, self.garbage(key))
            self.memory[key] = (old & ~bits) | (word & bits)
            request.append(key)
        self.writes.append(request)
        self.write_cycles.append(self.cycle)

    @staticmethod
    def garbage(key):
        bank, index, line = key
        return (0x9E3779B1 * (bank * 131071 + index * 8191 + line + 7)) & 0xFFFFFFFF

    def record_candidate(self):
        dut = self.dut
        address = int(dut.cand_req_addr.value)
        beats = int(dut.cand_req_beats.value)
        data = int(dut.cand_req_data.value)
        strobes = int(dut.cand_req_strb.value)
        if beats != 4 or strobes != (1 << 64) - 1:
            self.fail(f"candidate request with {beats} beats, strobes {strobes:x}")
        words = [(data >> (32 * index)) & 0xFFFFFFFF for index in range(16)]
        self.records[address] = words
        self.accepted += 1
        self.done_queue.append(self.cycle + self.rng.randint(3, 30))

    async def write_table(self, entries):
        dut = self.dut
        for address, value in entries.items():
            dut.table_write.value = 1
            dut.table_addr.value = address
            dut.table_wdata.value = value
            await self.step()
        dut.table_write.value = 0

    async def pulse(self, name):
        getattr(self.dut, name).value = 1
        await self.step()
        getattr(self.dut, name).value = 0

    async def start_job(self, frame_start, cand_base, scale):
        dut = self.dut
        dut.job_frame_start.value = frame_start
        dut.job_cand_base.value = cand_base
        dut.job_scale.value = scale
        await self.pulse("job_start")

    def configure(self, layer):
        dut = self.dut
        dut.cfg_mode.value = layer.mode
        dut.cfg_pool.value = layer.pool
        dut.cfg_cout.value = layer.cout
        dut.cfg_gout.value = layer.gout
        dut.cfg_groups.value = layer.groups
        dut.cfg_conv_w.value = layer.conv_w
        dut.cfg_conv_h.value = layer.conv_h
        dut.cfg_out_w.value = layer.out_w
        dut.cfg_out_h.value = layer.out_h
        dut.cfg_out_pitch.value = layer.out_pitch
        dut.cfg_dst.value = layer.dst
        dut.cfg_cand.value = layer.cand

    def drive_sum(self):
        dut = self.dut
        if self.sum_queue and self.sum_queue[0][0] <= self.cycle:
            _, tag, sums = self.sum_queue.pop(0)
            dut.sum_valid.value = 1
            for name, value in tag.items():
                getattr(dut, "sum_" + name).value = value
            packed = 0
            for lane, value in enumerate(sums):
                packed |= (int(value) & 0xFFFF) << (16 * lane)
            dut.sum_data.value = packed
        else:
            dut.sum_valid.value = 0

    def issue_units(self, layer):
        """Issue units in loop order: (group, credits, pixel list)."""
        units = []
        for group in range(layer.groups):
            for y in range(layer.conv_h):
                if layer.mode == MODE_PLANE:
                    tiles = (layer.conv_w + self.segs - 1) // self.segs
                    for tile in range(tiles):
                        units.append((group, self.segs, [(tile * self.segs + i, y) for i in range(self.segs)]))
                else:
                    for x in range(layer.conv_w):
                        units.append((group, 1, [(x, y)]))
        return units

    async def run_layer(self, layer, flush_after=None, issue_gap=0.2):
        """Run one layer as the sequencer would, optionally flushing after some units."""
        dut = self.dut
        rng = self.rng
        self.configure(layer)
        await self.write_table(layer.table_entries())
        await self.pulse("layer_start")
        self.credits = POST_CREDITS
        units = self.issue_units(layer)
        released_start = list(self.released)
        loaded_start = list(self.loaded_pulses)
        slot_group = [None, None]
        next_load = 0
        loading = None
        unit_index = 0
        busy_until = 0
        final_group_of_unit = {}
        for index, unit in enumerate(units):
            final_group_of_unit[unit[0]] = index
        pixels_total = sum(len(unit[2]) for unit in units)
        while unit_index < len(units) or self.sum_queue:
            if flush_after is not None and unit_index >= flush_after:
                break
            # Load thresholds into a free slot
            dut.tload_valid.value = 0
            if loading is not None:
                slot = loading % 2
                if self.loaded_pulses[slot] > loaded_seen:
                    slot_group[slot] = loading
                    loading = None
            if loading is None and next_load < layer.groups:
                slot = next_load % 2
                in_use = slot_group[slot]
                free = in_use is None or self.released[slot] - released_start[slot] > in_use // 2
                if free and int(dut.tload_ready.value):
                    dut.tload_valid.value = 1
                    dut.tload_slot.value = slot
                    dut.tload_thr.value = (layer.thr_base + next_load * self.lanes) % THR_ENTRIES
                    loading = next_load
                    loaded_seen = self.loaded_pulses[slot]
                    slot_group[slot] = None
                    next_load += 1
            # Issue the next pixel or tile when credits and thresholds allow
            if unit_index < len(units) and self.cycle >= busy_until:
                group, need, pixels = units[unit_index]
                if self.credits >= need and slot_group[group % 2] == group and rng.random() >= issue_gap:
                    self.credits -= need
                    cycles = 8 if layer.mode == MODE_PLANE else rng.randint(1, 3)
                    busy_until = self.cycle + cycles
                    group_last = final_group_of_unit[group] == unit_index
                    layer_last = unit_index == len(units) - 1
                    for order, (x, y) in enumerate(pixels):
                        last_pixel = order == len(pixels) - 1
                        tag = {"group": group, "slot": group % 2, "ox": x, "oy": y,
                               "group_last": int(group_last and last_pixel),
                               "layer_last": int(layer_last and last_pixel)}
                        if x < layer.conv_w:
                            sums = layer.sums[group, y, x, :]
                        else:
                            sums = [rng.randint(-100, 100) for _ in range(self.lanes)]
                        self.sum_queue.append((self.cycle + cycles - 1 + SUM_DELAY + order, tag, sums))
                    unit_index += 1
            self.drive_sum()
            if self.credits < 0:
                self.fail("credits went negative")
            await self.step()
        dut.sum_valid.value = 0
        dut.tload_valid.value = 0
        if flush_after is not None:
            return pixels_total
        for _ in range(2000):
            if int(dut.post_idle.value):
                break
            await self.step()
        assert int(dut.post_idle.value), "post never went idle"
        await self.step()
        released = [self.released[s] - released_start[s] for s in range(2)]
        expected_released = [len([g for g in range(layer.groups) if g % 2 == s]) for s in range(2)]
        if released != expected_released:
            self.fail(f"released pulses {released}, expected {expected_released}")
        if self.credits != POST_CREDITS:
            self.fail(f"{self.credits} credits back at layer end, expected {POST_CREDITS}")
        return pixels_total

    def check_map(self, layer):
        expected = layer.expected_words()
        seen = 0
        for (linear, x), value in expected.items():
            key = (layer.dst, sub_bank(linear, layer.gout, x), linear >> 3)
            got = self.memory.get(key)
            if got is None:
                self.fail(f"word {linear} (x {x}) never written")
            elif got != value:
                self.fail(f"word {linear} (x {x}) is {got:08x}, expected {value:08x}")
            seen += 1
        keys = {(layer.dst, sub_bank(linear, layer.gout, x), linear >> 3) for (linear, x) in expected}
        stray = [key for key in self.memory if key not in keys]
        if stray:
            self.fail(f"{len(stray)} words written outside the map, first {stray[0]}")
        return seen

    def check_records(self, expected, base, scale, cout, first_index=0):
        for number, (x, y, scores) in enumerate(expected):
            address = base + 64 * (first_index + number)
            words = self.records.get(address)
            if words is None:
                self.fail(f"candidate {number} at {address:#x} missing")
                continue
            want = [(y << 16) | x, (cout << 8) | scale]
            for index in range(8):
                want.append((scores[2 * index] & 0xFFFF) | ((scores[2 * index + 1] & 0xFFFF) << 16))
            want += [0] * 6
            if words != want:
                self.fail(f"candidate {number} record {[hex(w) for w in words]} expected "
                          f"{[hex(w) for w in want]}")

    async def settle(self, cycles=60):
        for _ in range(cycles):
            await self.step()


def binary_layers(rng, lanes, segs):
    return [
        Layer(rng, lanes, segs, MODE_BIN, 64, 9, 7, 0, 1),
        Layer(rng, lanes, segs, MODE_BIN, 32, 11, 9, 1, 0),
        Layer(rng, lanes, segs, MODE_BIN, 96, 7, 5, 1, 1, thr_base=2040),
        Layer(rng, lanes, segs, MODE_BIN, 256, 5, 4, 0, 0),
        Layer(rng, lanes, segs, MODE_BIN, 64, 3, 3, 1, 1),
    ]


@cocotb.test()
async def binary_threshold_pool_pack(dut):
    """Binary layers: ties, flip, pooling on odd sizes, shared words, a wrapping table index."""
    bench = PostBench(dut, random.Random(101))
    await bench.start()
    for number, layer in enumerate(binary_layers(bench.rng, bench.lanes, bench.segs)):
        bench.memory = {}
        pixels = await bench.run_layer(layer)
        words = bench.check_map(layer)
        dut._log.info(f"binary layer {number}: cout {layer.cout} conv {layer.conv_w}x{layer.conv_h} "
                      f"pool {layer.pool}: {pixels} pixels, {words} words checked")
    assert bench.errors == 0, f"{bench.errors} mismatches"


@cocotb.test()
async def plane_tiles_and_masked_pixels(dut):
    """Plane-mode tiles with masked pixels past the row end, pooled and unpooled."""
    bench = PostBench(dut, random.Random(202), ready_rate=0.9)
    await bench.start()
    layers = [
        Layer(bench.rng, bench.lanes, bench.segs, MODE_PLANE, 32, 21, 6, 1, 0),
        Layer(bench.rng, bench.lanes, bench.segs, MODE_PLANE, 32, 13, 5, 0, 1),
        Layer(bench.rng, bench.lanes, bench.segs, MODE_PLANE, 64, 16, 3, 1, 1),
    ]
    for number, layer in enumerate(layers):
        bench.memory = {}
        pixels = await bench.run_layer(layer, issue_gap=0.0)
        words = bench.check_map(layer)
        dut._log.info(f"plane layer {number}: conv {layer.conv_w}x{layer.conv_h} pool {layer.pool}: "
                      f"{pixels} pixels, {words} words checked")
    assert bench.errors == 0, f"{bench.errors} mismatches"


@cocotb.test()
async def score_and_candidates(dut):
    """SCORE cells: saturation, ignored lanes, candidates above, below and equal to the threshold."""
    bench = PostBench(dut, random.Random(303), ready_rate=0.6, dma_ready_rate=0.4)
    await bench.start()
    thresh = 40
    dut.cand_thresh.value = thresh
    base = 0x10000
    await bench.start_job(1, base, 0x5A)
    assert int(dut.frame_open.value) == 1, "frame not open after a frame-start job"
    total = 0
    for number, cout in enumerate([5, 16, 1, 4]):
        cout = min(cout, bench.lanes)
        layer = Layer(bench.rng, bench.lanes, bench.segs, MODE_SCORE, cout, 9, 6, 0, number % 2, cand=1)
        # Force cells onto, just above and just below the candidate threshold
        for x in range(3):
            layer.sums[0, 1, x, 0] = thresh - layer.level[0] + x - 1
        bench.memory = {}
        await bench.run_layer(layer)
        words = bench.check_map(layer)
        expected = layer.candidates(thresh)
        await bench.settle()
        bench.check_records(expected, base, 0x5A, cout, first_index=total)
        total += len(expected)
        count = int(dut.cand_count.value)
        if count != total:
            bench.fail(f"candidate count {count}, expected {total}")
        dut._log.info(f"score layer {number}: cout {cout}: {words} words, {len(expected)} candidates")
    if bench.accepted != total:
        bench.fail(f"{bench.accepted} candidate writes, expected {total}")
    assert int(dut.cand_trunc.value) == 0
    assert bench.errors == 0, f"{bench.errors} mismatches"


@cocotb.test()
async def candidate_cap_and_truncation(dut):
    """More than 1,024 candidates in a frame set truncation; a new frame starts over."""
    bench = PostBench(dut, random.Random(404), ready_rate=0.9, dma_ready_rate=0.9)
    await bench.start()
    dut.cand_thresh.value = 0x8000
    base = 0x40000
    await bench.start_job(1, base, 3)
    layer = Layer(bench.rng, bench.lanes, bench.segs, MODE_SCORE, 2, 40, 30, 0, 0, cand=1)
    layer.sums[0, :, :, 0] = np.maximum(layer.sums[0, :, :, 0], -30000)
    await bench.run_layer(layer, issue_gap=0.0)
    await bench.settle()
    expected = layer.candidates(-32768)
    dut._log.info(f"{len(expected)} candidates offered, cap {CAND_CAP}")
    assert len(expected) > CAND_CAP
    bench.check_records(expected[:CAND_CAP], base, 3, 2)
    assert bench.accepted == CAND_CAP, f"{bench.accepted} candidate writes"
    assert int(dut.cand_count.value) == CAND_CAP
    assert int(dut.cand_trunc.value) == 1, "truncation flag not set"
    # A continuing job adds nothing past the cap
    await bench.start_job(0, 0, 3)
    small = Layer(bench.rng, bench.lanes, bench.segs, MODE_SCORE, 2, 3, 2, 0, 1, cand=1)
    await bench.run_layer(small)
    await bench.settle()
    assert bench.accepted == CAND_CAP, "candidate written past the cap"
    assert int(dut.cand_trunc.value) == 1
    # A new frame clears count and flag
    bench.records = {}
    await bench.start_job(1, 0x80000, 4)
    assert int(dut.cand_count.value) == 0 and int(dut.cand_trunc.value) == 0
    await bench.run_layer(small)
    await bench.settle()
    bench.check_records(small.candidates(-32768), 0x80000, 4, 2)
    assert int(dut.cand_count.value) == len(small.candidates(-32768))
    assert bench.errors == 0, f"{bench.errors} mismatches"


@cocotb.test()
async def save_restore_and_frame_close(dut):
    """A failed job's candidates are overwritten by the next job; frame close and reset close the frame."""
    bench = PostBench(dut, random.Random(505), dma_ready_rate=0.3)
    await bench.start()
    assert int(dut.frame_open.value) == 0, "frame open out of reset"
    thresh = -50
    dut.cand_thresh.value = thresh & 0xFFFF
    base = 0x2000
    await bench.start_job(1, base, 9)
    first = Layer(bench.rng, bench.lanes, bench.segs, MODE_SCORE, 3, 6, 4, 0, 0, cand=1)
    await bench.run_layer(first)
    await bench.settle()
    kept = first.candidates(thresh)
    assert int(dut.cand_count.value) == len(kept)
    dut._log.info(f"first job wrote {len(kept)} candidates")
    # The second job fails part way through its layer
    await bench.start_job(0, 0, 9)
    failing = Layer(bench.rng, bench.lanes, bench.segs, MODE_SCORE, 3, 12, 8, 0, 1, cand=1)
    failing.sums[0, :, :, 0] = 2000
    await bench.run_layer(failing, flush_after=60)
    dut.flush.value = 1
    bench.sum_queue = []
    # The DMA drops accepted requests whose address it had not issued, with no response
    dropped = len(bench.done_queue) // 2
    bench.done_queue = bench.done_queue[:len(bench.done_queue) - dropped]
    await bench.step()
    for _ in range(200):
        if int(dut.post_idle.value):
            break
        await bench.step()
    assert int(dut.post_idle.value), "post not idle under flush"
    for _ in range(40):
        await bench.step()
    dut.flush.value = 0
    await bench.pulse("cand_restore")
    assert int(dut.cand_count.value) == len(kept), "count not restored"
    dut._log.info(f"flushed after {bench.accepted - len(kept)} candidate writes, count restored")
    # The next job writes over the failed job's records
    await bench.start_job(0, 0, 9)
    third = Layer(bench.rng, bench.lanes, bench.segs, MODE_SCORE, 3, 6, 4, 0, 0, cand=1)
    bench.memory = {}
    await bench.run_layer(third)
    await bench.settle()
    bench.check_map(third)
    bench.check_records(kept, base, 9, 3)
    bench.check_records(third.candidates(thresh), base, 9, 3, first_index=len(kept))
    assert int(dut.cand_count.value) == len(kept) + len(third.candidates(thresh))
    assert int(dut.frame_open.value) == 1
    await bench.pulse("frame_close")
    assert int(dut.frame_open.value) == 0, "frame still open after frame_close"
    await bench.start_job(1, base, 9)
    assert int(dut.frame_open.value) == 1
    dut.rst_n.value = 0
    await bench.step()
    dut.rst_n.value = 1
    await bench.step()
    assert int(dut.frame_open.value) == 0, "frame still open after reset"
    assert bench.errors == 0, f"{bench.errors} mismatches"


@cocotb.test()
async def flush_mid_layer(dut):
    """Flush drops queued work under full backpressure; the next layer is exact."""
    bench = PostBench(dut, random.Random(606), ready_rate=0.2)
    await bench.start()
    layer = Layer(bench.rng, bench.lanes, bench.segs, MODE_BIN, 64, 12, 8, 1, 0)
    await bench.run_layer(layer, flush_after=40)
    dut.flush.value = 1
    await bench.step()
    await bench.step()
    assert int(dut.post_idle.value), "post not idle one cycle into a flush"
    assert int(dut.dst_valid.value) == 0, "destination request left up under flush"
    dut.flush.value = 0
    bench.sum_queue = []
    await bench.settle(10)
    bench.memory = {}
    bench.ready_rate = 0.7
    layer = Layer(bench.rng, bench.lanes, bench.segs, MODE_BIN, 32, 7, 7, 1, 1)
    await bench.run_layer(layer)
    words = bench.check_map(layer)
    dut._log.info(f"layer after flush: {words} words checked")
    assert bench.errors == 0, f"{bench.errors} mismatches"


@cocotb.test()
async def queue_drains_one_per_cycle(dut):
    """A full request queue drains one write per cycle once the destination takes them."""
    bench = PostBench(dut, random.Random(707), ready_rate=1.0)
    await bench.start()
    layer = Layer(bench.rng, bench.lanes, bench.segs, MODE_PLANE, 32, 64, 6, 0, 0)
    release = bench.cycle + 200
    bench.hold_until = release
    await bench.run_layer(layer, issue_gap=0.0)
    words = bench.check_map(layer)
    drained = [cycle for cycle in bench.write_cycles if cycle >= release][:POST_CREDITS - 2]
    dut._log.info(f"released at cycle {release}, first writes after it at {drained[:4]}, "
                  f"{words} words checked")
    if bench.write_cycles and bench.write_cycles[0] < release:
        bench.fail(f"write at cycle {bench.write_cycles[0]} while the destination was held")
    expected = list(range(release, release + POST_CREDITS - 2))
    if drained != expected:
        bench.fail(f"queue drained at cycles {drained}, expected one write in each of {expected}")
    assert bench.errors == 0, f"{bench.errors} mismatches"
