"""Entropy coder tests against the CAVLC writer of this folder."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import cavlc_ref
from cavlc_ref import BitWriter, SliceWriter, derive_cbp, header_row, mb_rows, new_mb
from mbgen import random_block, random_mb

OPS = {0: "code", 1: "slice_start", 2: "slice_end", 3: "align", 4: "frame_end"}
FRAME_TYPES = {"IDR": 0, "I": 1, "P": 2}
TIMEOUT_CYCLES = 400


def expected_tokens(frame, mbs, columns, slice_rows):
    """The coder's output for a frame, as text: bits, then S<mb>; A E F M marks."""
    rows = len(mbs) // columns
    per_slice = rows if slice_rows == 0 or slice_rows >= rows else slice_rows
    bw = BitWriter(marks=True)
    for first_row in range(0, rows, per_slice):
        first_mb = first_row * columns
        end = min(rows, first_row + per_slice) * columns
        bw.mark(f"S{first_mb};")
        writer = SliceWriter(bw, frame["type"] == "P", frame["qp"], columns)
        for address in range(first_mb, end):
            mx, my = address % columns, address // columns
            last = address == end - 1
            writer.write(mbs[address], mx, mx > 0, my > first_row, last)
            if last:
                bw.mark("E")
                if address == len(mbs) - 1:
                    bw.mark("F")
            bw.mark("M")
    return bw.text()


def buffer_rows(mbs, columns, slice_rows):
    """Rows of every MB as mode decision writes them."""
    rows = len(mbs) // columns
    per_slice = rows if slice_rows == 0 or slice_rows >= rows else slice_rows
    result = []
    for address, mb in enumerate(mbs):
        mx, my = address % columns, address // columns
        first_row = (my // per_slice) * per_slice
        last_row = min(rows, first_row + per_slice) - 1
        header = header_row(mb, address, address == first_row * columns,
                            address == (last_row + 1) * columns - 1, address == len(mbs) - 1,
                            mx > 0, my > first_row)
        result.append([(0, header)] + sorted(mb_rows(mb).items()))
    return result


class CavlcBench:
    def __init__(self, dut, rng, ready_rate=0.8, gap_rate=0.1):
        self.dut = dut
        self.rng = rng
        self.ready_rate = ready_rate
        self.gap_rate = gap_rate
        self.text = []
        self.taken = 0
        self.taken_last = 0
        self.committed = 0
        self.wait_cycles = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.frame_type.value = 0
        dut.frame_qp.value = 26
        dut.frame_width.value = 16
        dut.frame_start.value = 0
        dut.frame_stop.value = 0
        dut.wr_valid.value = 0
        dut.wr_row.value = 0
        dut.wr_data.value = 0
        dut.commit.value = 0
        dut.bits_ready.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.drive_ready())

    async def drive_ready(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.dut.bits_ready.value = int(self.rng.random() < self.ready_rate)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                continue
            if int(dut.taken.value):
                self.taken += 1
                self.taken_last += int(dut.taken_last.value)
            if int(dut.wait_stream.value):
                self.wait_cycles += 1
            if not (int(dut.bits_valid.value) and int(dut.bits_ready.value)):
                continue
            op = OPS[int(dut.bits_op.value)]
            if op == "code":
                length = int(dut.bits_length.value)
                code = int(dut.bits_code.value) & ((1 << length) - 1) if length else 0
                if length:
                    self.text.append(format(code, f"0{length}b"))
                if int(dut.bits_mb_end.value):
                    self.text.append("M")
            elif op == "slice_start":
                self.text.append(f"S{int(dut.bits_first_mb.value)};")
            elif op == "slice_end":
                self.text.append("E")
            elif op == "align":
                self.text.append("A")
            else:
                self.text.append("F")

    async def begin_frame(self, frame, columns):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.frame_type.value = FRAME_TYPES[frame["type"]]
        dut.frame_qp.value = frame["qp"]
        dut.frame_width.value = 16 * columns
        dut.frame_start.value = 1
        await FallingEdge(dut.clk)
        dut.frame_start.value = 0

    async def write_mbs(self, all_rows):
        dut = self.dut
        for rows in all_rows:
            await FallingEdge(dut.clk)
            waited = 0
            while not int(dut.space.value):
                await FallingEdge(dut.clk)
                waited += 1
                assert waited < 50 * TIMEOUT_CYCLES, "no free half in the coefficient buffer"
            for row, data in self.rng.sample(rows, len(rows)):
                while self.rng.random() < self.gap_rate:
                    dut.wr_valid.value = 0
                    await FallingEdge(dut.clk)
                dut.wr_valid.value = 1
                dut.wr_row.value = row
                dut.wr_data.value = data
                await FallingEdge(dut.clk)
            dut.wr_valid.value = 0
            dut.commit.value = 1
            await FallingEdge(dut.clk)
            dut.commit.value = 0
            self.committed += 1

    async def wait_taken(self, count):
        waited = 0
        while self.taken < count:
            await RisingEdge(self.dut.clk)
            waited += 1
            assert waited < TIMEOUT_CYCLES * max(1, count), f"{self.taken} of {count} MBs taken"

    async def run_frame(self, frame, mbs, columns, slice_rows=0):
        before = len("".join(self.text))
        self.text = ["".join(self.text)]
        taken_before = self.taken
        await self.begin_frame(frame, columns)
        await self.write_mbs(buffer_rows(mbs, columns, slice_rows))
        await self.wait_taken(taken_before + len(mbs))
        for _ in range(8):
            await RisingEdge(self.dut.clk)
        got = "".join(self.text)[before:]
        want = expected_tokens(frame, mbs, columns, slice_rows)
        if got != want:
            cavlc_ref.TRACE = []
            expected_tokens(frame, [m for m in mbs], columns, slice_rows)
            for nc, coeffs, bits in cavlc_ref.TRACE[:80]:
                self.dut._log.info(f"block nC {nc} {coeffs}: {bits}")
            cavlc_ref.TRACE = None
            at = next((i for i, (a, b) in enumerate(zip(got, want)) if a != b), min(len(got), len(want)))
            index = want[:at].count("M")
            mb = mbs[index] if index < len(mbs) else {}
            mb_start = want[:at].rfind("M") + 1
            raise AssertionError(f"{frame['type']} frame differs at character {at} of {len(want)}, "
                                 f"{at - mb_start} into MB {index} ({mb.get('kind')}, cbp "
                                 f"{mb.get('cbp')}, qp {mb.get('qp')}): "
                                 f"got ...{got[max(0, at - 40):at + 40]}, "
                                 f"want ...{want[max(0, at - 40):at + 40]}")
        return len(want)


def frame_of(frame_type, qp):
    return {"type": frame_type, "qp": qp}


def random_frame(rng, frame_type, columns, rows, qp_range=(0, 51)):
    kinds = ["I4X4", "I16", "I16", "PCM"] if frame_type != "P" else \
        ["INTER", "INTER", "SKIP", "SKIP", "SKIP", "I16", "I4X4", "PCM"]
    mbs = []
    for _ in range(columns * rows):
        kind = rng.choice(kinds)
        mbs.append(random_mb(rng, kind, qp_range, empty=rng.random() < 0.15))
    return mbs


@cocotb.test()
async def test_random_frames(dut):
    """I, IDR and P frames of random MBs, slices and QPs under backpressure."""
    rng = random.Random(11)
    bench = CavlcBench(dut, rng)
    await bench.start()
    plans = [("IDR", 5, 3, 0), ("P", 5, 3, 1), ("I", 3, 4, 2), ("P", 4, 4, 3), ("P", 1, 3, 0),
             ("IDR", 2, 2, 1), ("P", 6, 2, 0)]
    for index, (frame_type, columns, rows, slice_rows) in enumerate(plans):
        frame = frame_of(frame_type, rng.randrange(52))
        mbs = random_frame(rng, frame_type, columns, rows)
        length = await bench.run_frame(frame, mbs, columns, slice_rows)
        dut._log.info(f"frame {index}: {frame_type} {columns}x{rows}, slices of {slice_rows} rows, "
                      f"{length} bits and marks match")
    assert bench.taken == bench.committed
    assert bench.taken_last == len(plans)
    dut._log.info(f"{bench.taken} MBs taken once each, {bench.wait_cycles} cycles waiting for the "
                  "stream writer")


@cocotb.test()
async def test_long_skip_runs(dut):
    """Skip runs across slices, at slice ends and over a whole slice."""
    rng = random.Random(12)
    bench = CavlcBench(dut, rng, ready_rate=1.0, gap_rate=0.0)
    await bench.start()
    columns, rows = 8, 4
    mbs = [new_mb("SKIP") for _ in range(columns * rows)]
    mbs[3] = random_mb(rng, "INTER")
    mbs[20] = random_mb(rng, "I16")
    await bench.run_frame(frame_of("P", 30), mbs, columns, 1)
    mbs = [new_mb("SKIP") for _ in range(columns * rows)]
    await bench.run_frame(frame_of("P", 30), mbs, columns, 0)
    dut._log.info("skip-only slices and trailing skip runs match")


@cocotb.test()
async def test_qp_delta_wrap(dut):
    """QP steps across the wrap of mb_qp_delta, and MBs that carry no delta."""
    rng = random.Random(13)
    bench = CavlcBench(dut, rng)
    await bench.start()
    columns = 8
    qps = [0, 51, 0, 26, 51, 25, 0, 50, 1, 51, 13, 40]
    mbs = []
    for index, qp in enumerate(qps):
        kind = ["I16", "I4X4", "INTER", "SKIP", "PCM", "INTER"][index % 6]
        mb = random_mb(rng, kind, (qp, qp), empty=(index % 4 == 2))
        mbs.append(mb)
    mbs += [random_mb(rng, "I16", (51, 51)) for _ in range(4)]
    await bench.run_frame(frame_of("P", 0), mbs, columns, 0)
    await bench.run_frame(frame_of("P", 51), mbs, columns, 1)
    dut._log.info("mb_qp_delta wraps and absences match")


def block_with(rng, total, ones, length=16, start=0, high=None):
    """Levels with exactly total nonzeros, the highest `ones` of them +-1 and the next not."""
    levels = [0] * length
    if total == 0:
        return levels
    top = high if high is not None else rng.randrange(start + total - 1, length)
    positions = sorted([top] + rng.sample(range(start, top), total - 1), reverse=True)
    for rank, pos in enumerate(positions):
        if rank < ones:
            levels[pos] = rng.choice([-1, 1])
        elif rank == ones and ones < 3:
            levels[pos] = rng.choice([-1, 1]) * rng.choice([2, 3, 5, 9, 40])
        else:
            levels[pos] = rng.choice([-1, 1]) * rng.choice([1, 2, 3, 6, 20, 700])
    return levels


def sweep_frame(rng):
    """MBs that use every coeff_token entry of every nC class, and every total_zeros entry."""
    counts = {0: [0, 1], 1: [2, 3], 2: [4, 7], 3: [8, 16]}
    targets = [(c, total, ones) for c in range(4) for total in range(17)
               for ones in range(min(total, 3) + 1)]
    zeros = [(total, z) for total in range(1, 16) for z in range(17 - total)]
    chroma = [(total, ones) for total in range(5) for ones in range(min(total, 3) + 1)]
    chroma_zeros = [(total, z) for total in range(1, 4) for z in range(5 - total)]
    mbs = []
    while targets or zeros:
        mb = new_mb("INTER", qp=26)
        if targets:
            c, total, ones = targets.pop(0)
            n = rng.choice(counts[c])
            mb["luma"][1] = block_with(rng, n, 0)
            mb["luma"][2] = block_with(rng, n, 0)
            mb["luma"][3] = block_with(rng, total, ones)
        for block in range(4, 16):
            if zeros:
                total, z = zeros.pop(0)
                mb["luma"][block] = block_with(rng, total, rng.randrange(min(total, 3) + 1),
                                               high=total + z - 1)
        if chroma:
            total, ones = chroma.pop(0)
            mb["chroma_dc"][0] = block_with(rng, total, ones, length=4)
        if chroma_zeros:
            total, z = chroma_zeros.pop(0)
            mb["chroma_dc"][1] = block_with(rng, total, 0, length=4, high=total + z - 1)
        for component in range(2):
            for block in range(4):
                mb["chroma_ac"][component][block] = random_block(rng, 16, 1)
        mb["cbp"] = derive_cbp(mb)
        mbs.append(mb)
    return mbs


def level_frame(rng, count):
    """Dense blocks of growing levels, to reach every suffix length with and without escape."""
    mbs = []
    for _ in range(count):
        mb = new_mb("I4X4", qp=20)
        for block in range(16):
            magnitudes = sorted((rng.choice([1, 2, 4, 8, 20, 50, 130, 400, 1000, 2063])
                                 for _ in range(16)))
            levels = [rng.choice([-1, 1]) * m for m in magnitudes]
            keep = rng.randrange(8, 17)
            mb["luma"][block] = levels[:keep] + [0] * (16 - keep)
            rng.shuffle(mb["luma"][block])
        mb["cbp"] = derive_cbp(mb)
        mbs.append(mb)
    return mbs


def run_frame_sweep(rng):
    """Blocks with two levels far apart, for every run_before at every zerosLeft."""
    mbs = []
    pairs = [(z, run) for z in range(1, 14) for run in range(z + 1)] + [(14, 14)]
    while pairs:
        mb = new_mb("INTER", qp=26)
        for block in range(16):
            if not pairs:
                break
            z, run = pairs.pop(0)
            levels = [0] * 16
            total = 2 if run == z else 3
            top = total - 1 + z
            levels[top] = 5
            levels[top - run - 1] = -3
            if total == 3:
                levels[0 if top - run - 1 > 0 else 1] = 2
            mb["luma"][block] = levels
        mb["cbp"] = derive_cbp(mb)
        mbs.append(mb)
    return mbs


@cocotb.test()
async def test_table_sweep(dut):
    """Every coeff_token, total_zeros and run_before entry, and level codes across suffix lengths."""
    rng = random.Random(14)
    bench = CavlcBench(dut, rng, ready_rate=0.9, gap_rate=0.0)
    await bench.start()
    cavlc_ref.SEEN.clear()
    mbs = sweep_frame(rng)
    columns = 16
    while len(mbs) % columns:
        mbs.append(new_mb("SKIP"))
    await bench.run_frame(frame_of("P", 26), mbs, columns)
    dut._log.info(f"table sweep: {len(mbs)} MBs match")
    mbs = run_frame_sweep(rng)
    while len(mbs) % 8:
        mbs.append(new_mb("SKIP"))
    await bench.run_frame(frame_of("P", 26), mbs, 8)
    mbs = level_frame(rng, 16)
    await bench.run_frame(frame_of("I", 20), mbs, 8)
    dut._log.info("run and level sweeps match")

    # Check that the sweeps reached every entry
    seen = cavlc_ref.SEEN
    missing = []
    for c in range(4):
        for total in range(17):
            for ones in range(min(total, 3) + 1):
                if ("token", c, total, ones) not in seen:
                    missing.append(("token", c, total, ones))
    for total in range(5):
        for ones in range(min(total, 3) + 1):
            if ("token", -1, total, ones) not in seen:
                missing.append(("token", -1, total, ones))
    for total in range(1, 16):
        for z in range(17 - total):
            if ("zeros", False, total, z) not in seen:
                missing.append(("zeros", total, z))
    for total in range(1, 4):
        for z in range(5 - total):
            if ("zeros", True, total, z) not in seen:
                missing.append(("chroma zeros", total, z))
    for table in range(7):
        for run in range(15 if table == 6 else table + 2):
            if ("run", table, run) not in seen:
                missing.append(("run", table, run))
    for suffix in range(7):
        for kind in (["short", "mid", "escape"] if suffix == 0 else ["short", "escape"]):
            if ("level", suffix, kind) not in seen:
                missing.append(("level", suffix, kind))
    dut._log.info(f"sweep reached {len(seen)} table entries, {len(missing)} missing")
    assert not missing, f"entries never coded: {missing[:20]}"


@cocotb.test()
async def test_stop_releases_every_mb(dut):
    """A stop while MBs wait: the coder finishes its MB and releases the rest once each."""
    rng = random.Random(15)
    bench = CavlcBench(dut, rng, ready_rate=0.3)
    await bench.start()
    columns = 4
    mbs = random_frame(rng, "P", columns, 3)
    await bench.begin_frame(frame_of("P", 26), columns)
    writer = cocotb.start_soon(bench.write_mbs(buffer_rows(mbs, columns, 0)))
    await bench.wait_taken(2)
    await FallingEdge(dut.clk)
    dut.frame_stop.value = 1
    await writer
    await bench.wait_taken(len(mbs))
    await FallingEdge(dut.clk)
    dut.frame_stop.value = 0
    assert bench.taken == bench.committed == len(mbs)
    dut._log.info(f"stop after 2 of {len(mbs)} MBs: every MB taken once")

    # The next frame codes from a clean state
    mbs = random_frame(rng, "IDR", 3, 2)
    await bench.run_frame(frame_of("IDR", 30), mbs, 3)
    dut._log.info("the frame after the stop matches")


@cocotb.test()
async def test_reset_in_mid_frame(dut):
    """A reset while an MB is coded, then a frame that starts in the first cycle after it."""
    rng = random.Random(16)
    bench = CavlcBench(dut, rng, ready_rate=0.5)
    await bench.start()
    columns = 3
    mbs = random_frame(rng, "I", columns, 2)
    await bench.begin_frame(frame_of("I", 26), columns)
    writer = cocotb.start_soon(bench.write_mbs(buffer_rows(mbs, columns, 0)))
    await bench.wait_taken(1)
    writer.cancel()
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.wr_valid.value = 0
    dut.commit.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.bits_valid.value) == 0, "codes offered during reset"
    dut.rst_n.value = 1
    bench.text = []
    bench.taken = 0
    mbs = random_frame(rng, "IDR", columns, 2)
    await bench.run_frame(frame_of("IDR", 22), mbs, columns)
    dut._log.info("frame after a mid-frame reset matches")
