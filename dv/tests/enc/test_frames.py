# Encoder frames against the model and the reference decoder

import os

import cocotb
import numpy as np
from sqbtb.regs import Resp

from encmodel import FLAG_CANDIDATE, FLAG_FORCE_INTRA, I_FRAME, IDR, P_FRAME
from enctb import code_and_check, code_on, new_jobs, open_bench, run_jobs, verify
from enctb.frames import OutsidePlanes
from enctb.scenes import colour_bars, moved, noise, predicted, regs, side_for, texture

LONG = os.environ.get("ENC_LONG", "0") not in ("", "0")


def intra(width, height, qp=26, **fields):
    return regs(frame_type=IDR, width=width, height=height, qp=qp, **fields)


def inter(width, height, frame_num=1, qp=26, **fields):
    return regs(frame_type=P_FRAME, frame_num=frame_num, width=width, height=height, qp=qp, **fields)


def log_kinds(bench, jobs):
    for job in jobs:
        kinds = [mb.kind for mb in job.expected.mbs]
        bench.log.info("frame %d MB kinds: %s", job.frame_id, " ".join(kinds))


@cocotb.test()
async def test_idr_32x32(dut):
    first = texture(32, 32, 1)
    await code_and_check(dut, 1, [(intra(32, 32), first, None)])


@cocotb.test()
async def test_idr_p_i_p(dut):
    first = texture(64, 48, 2)
    second = moved(first, 2, 1, 3)
    third = moved(second, -1, 2, 4)
    fourth = moved(third, 3, 0, 5)
    await code_and_check(dut, 2, [
        (intra(64, 48), first, None),
        (inter(64, 48, 1), second, None),
        (regs(frame_type=I_FRAME, frame_num=2, width=64, height=48), third, None),
        (inter(64, 48, 3), fourth, None),
    ])


@cocotb.test()
async def test_smallest_frame(dut):
    first = texture(16, 16, 6)
    await code_and_check(dut, 6, [(intra(16, 16), first, None), (inter(16, 16), moved(first, 1, 1, 7), None)])


@cocotb.test()
async def test_i_then_p_48x16(dut):
    """Skip, inter and intra MBs in a small P frame, with every control output watched for x"""
    width, height = 48, 16

    # Flatten the first MB so that it codes as I16x16
    luma, chroma = texture(width, height, 141)
    luma = luma.copy()
    luma[:, :16] = 128
    first = (luma, chroma)
    vectors = [(0, 0), (6, -3), (0, 0)]

    def specs(rng):
        from encmodel import encode_frame

        # Predict the P frame from the I frame's reconstruction, then invert the last MB so that it goes intra
        i_frame = encode_frame(first[0], first[1], intra(width, height))
        target_luma, target_chroma = predicted((i_frame.rec_y, i_frame.rec_uv), vectors, width, height)
        target_luma = target_luma.copy()
        target_luma[:, 32:] = 255 - first[0][:, 32:]

        # Offer each vector as the external candidate
        side = side_for(width, height)
        side["flags"] = FLAG_CANDIDATE
        side["mv_x"] = [v[0] for v in vectors]
        side["mv_y"] = [v[1] for v in vectors]
        return [(intra(width, height), first, None),
                (inter(width, height, side_enable=True), (target_luma, target_chroma), side)]

    # Log progress often, because the synthesized netlist runs a few cycles a second
    bench, jobs = await code_and_check(dut, 141, specs, watch_controls=True, progress=1_000)

    # Check that the scene reaches the MB kinds it is meant to
    log_kinds(bench, jobs)
    assert [mb.kind for mb in jobs[0].expected.mbs] == ["I16x16", "I4x4", "I4x4"]
    assert [mb.kind for mb in jobs[1].expected.mbs] == ["P_Skip", "P_L0_16x16", "I4x4"]


@cocotb.test()
async def test_intra_modes(dut):
    """Every I16x16 and chroma mode, and I4x4, under the MODE_ENABLE intra settings"""
    width, height = 64, 48
    y, x = np.mgrid[0:height, 0:width]
    gradient = (np.clip(40 + 2 * x + y, 0, 255).astype(np.uint8),
                np.clip(np.tile(np.repeat(100 + np.arange(width // 2), 2), (height // 2, 1)), 0, 255)
                .astype(np.uint8))
    textured = texture(width, height, 8, noise=12.0)
    bench, jobs = await code_and_check(dut, 8, [
        (intra(width, height, mode_enable=0b0100), gradient, None),
        (regs(frame_type=I_FRAME, frame_num=1, width=width, height=height, mode_enable=0b0001), textured, None),
        (regs(frame_type=I_FRAME, frame_num=2, width=width, height=height, mode_enable=0b0000), textured, None),
        (regs(frame_type=I_FRAME, frame_num=3, width=width, height=height, qp=20, mode_enable=0b0101), gradient,
         None),
    ])
    log_kinds(bench, jobs)
    i16 = [mb for job in jobs for mb in job.expected.mbs if mb.kind == "I16x16"]
    assert {mb.i16_mode for mb in i16} == {0, 1, 2, 3}, "the scenes do not reach every I16x16 mode"
    assert any(mb.kind == "I4x4" for mb in jobs[1].expected.mbs), "the texture reaches no I4x4 MB"
    chroma = {mb.chroma_mode for job in jobs for mb in job.expected.mbs if mb.chroma_mode is not None}
    bench.log.info("I16x16 modes %s, chroma modes %s", sorted({mb.i16_mode for mb in i16}), sorted(chroma))
    assert chroma == {0, 1, 2, 3}, f"the scenes reach only chroma modes {chroma}"


@cocotb.test()
async def test_last_column_intra_d(dut):
    """MB D of the last column is intra while A and B carry vectors"""
    width, height = 64, 64
    columns = width // 16
    first = texture(width, height, 21)

    def specs(rng):
        vectors = [((address * 7) % 23 - 11, (address * 5) % 17 - 8) for address in range(16)]
        for my in (1, 3):
            vectors[my * columns + columns - 2] = (13, -9)
            vectors[(my - 1) * columns + columns - 1] = (5, -2)
        side = side_for(width, height)
        side["flags"] = FLAG_CANDIDATE
        side["mv_x"] = [v[0] for v in vectors]
        side["mv_y"] = [v[1] for v in vectors]
        for my in (0, 2):
            side["flags"][my * columns + columns - 2] = FLAG_FORCE_INTRA
        from encmodel import encode_frame
        i_frame = encode_frame(first[0], first[1], intra(width, height, qp=24))
        target = predicted((i_frame.rec_y, i_frame.rec_uv), vectors, width, height)
        return [(intra(width, height, qp=24), first, None),
                (inter(width, height, qp=24, intra_penalty=2000, side_enable=True), target, side)]

    bench, jobs = await code_and_check(dut, 21, specs)
    mbs = jobs[1].expected.mbs
    for my in (1, 3):
        d = mbs[(my - 1) * columns + columns - 2]
        last = mbs[my * columns + columns - 1]
        assert d.kind in ("I4x4", "I16x16", "I_PCM") and last.kind == "P_L0_16x16", "the scene misses the case"


@cocotb.test()
async def test_vector_phases_and_reach(dut):
    """External candidates at every quarter phase, at the reach and beyond it"""
    width, height = 128, 64
    count = (width // 16) * (height // 16)
    inside = [(4 * (a % 7) - 12 + (a % 4), 4 * (a // 7) - 8 + (a // 4) % 4) for a in range(16)]
    reach = [(-128, 0), (127, 3), (0, -96), (2, 95), (-128, -96), (127, 95)]
    beyond = [(-129, 0), (128, 1), (0, -97), (5, 96)]
    chosen = inside + reach + beyond
    chosen += [(1 + a % 3, 2) for a in range(count - len(chosen))]
    first = texture(width, height, 31)

    def specs(rng):
        from encmodel import encode_frame
        i_frame = encode_frame(first[0], first[1], intra(width, height, qp=20))
        target = predicted((i_frame.rec_y, i_frame.rec_uv), [v if v not in beyond else (0, 0) for v in chosen],
                           width, height)
        side = side_for(width, height)
        side["flags"] = FLAG_CANDIDATE
        side["mv_x"] = [v[0] for v in chosen]
        side["mv_y"] = [v[1] for v in chosen]
        return [(intra(width, height, qp=20), first, None),
                (inter(width, height, qp=20, intra_penalty=5000, side_enable=True), target, side)]

    bench, jobs = await code_and_check(dut, 31, specs)
    used = {mb.vector for mb in jobs[1].expected.mbs if mb.kind in ("P_L0_16x16", "P_Skip")}
    assert len({(v[0] & 3, v[1] & 3) for v in used}) == 16, "the model chose fewer than 16 phases"
    dropped = await bench.read("PERF_DROPPED")
    assert dropped == jobs[1].expected.dropped, f"PERF_DROPPED {dropped}, model {jobs[1].expected.dropped}"


@cocotb.test()
async def test_odd_sizes(dut):
    """Width not a multiple of 64 and height not a multiple of 16, with the cropped SPS"""
    first = texture(48, 40, 11)
    await code_and_check(dut, 11, [(intra(48, 40), first, None), (inter(48, 40), moved(first, 1, 0, 12), None)])


@cocotb.test()
async def test_wide_frame(dut):
    first = texture(256, 16, 13)
    await code_and_check(dut, 13, [(intra(256, 16), first, None), (inter(256, 16), moved(first, -2, 1, 14), None)])


@cocotb.test()
async def test_sixteen_write_groups(dut):
    """Two rows of 64 MBs, so that the REC writes move to the second row after 16 groups of four MBs"""
    first = texture(1024, 32, 18)
    await code_and_check(dut, 18, [(intra(1024, 32), first, None)])


@cocotb.test()
async def test_slices(dut):
    """Slices of one row and of two rows, so that neighbours above are cut at slice tops"""
    first = texture(48, 48, 15)
    second = moved(first, 1, 0, 16)
    await code_and_check(dut, 15, [
        (intra(48, 48, slice_rows=1), first, None),
        (inter(48, 48, slice_rows=1), second, None),
        (regs(frame_type=I_FRAME, frame_num=2, width=48, height=48, slice_rows=2), second, None),
        (inter(48, 48, 3, slice_rows=2), moved(second, 0, 1, 17), None),
    ])


@cocotb.test()
async def test_qp_offsets_at_extremes(dut):
    """MB QPs 0 and 51 side by side, so that mb_qp_delta wraps, and chroma offsets -12 and 12"""
    width, height = 64, 48
    columns = width // 16
    offsets = [(-128, 127, -6, 127, 0, 25, -26)[a % 7] for a in range(12)]
    side = side_for(width, height)
    side["qp_offset"] = offsets
    luma, chroma = texture(width, height, 41, noise=0)
    luma = luma.copy()
    y, x = np.mgrid[0:16, 0:16]
    for address, offset in enumerate(offsets):
        block = luma[16 * (address // columns):, 16 * (address % columns):][:16, :16]
        if offset == 127:
            block[:] = np.where((x + y) % 4 < 2, 230, 20)
        elif offset == -128:
            block[:] = 128
            block[5, 9] = 150
    first = (luma, chroma)
    bench, rng, allocator = await open_bench(dut, 41)
    jobs = await code_on(bench, allocator, [
        (intra(width, height, chroma_qp_offset=-12, side_enable=True), first, side),
        (inter(width, height, chroma_qp_offset=-12, side_enable=True), moved(first, 2, 1, 6), side),
    ])
    qps = [mb.qp for mb in jobs[0].expected.mbs]
    assert 0 in qps and 51 in qps, f"MB QPs {qps} miss an extreme"
    await code_on(bench, allocator, [
        (intra(width, height, qp=51, chroma_qp_offset=12, pps_id=3), first, None),
        (inter(width, height, qp=0, chroma_qp_offset=12, pps_id=3), moved(first, 1, 1, 7), None),
    ], first_id=3)


@cocotb.test()
async def test_mode_enable(dut):
    """Every MODE_ENABLE value on an I and a P frame, with an external candidate and an intra penalty"""
    width, height = 32, 32
    side = side_for(width, height)
    side["flags"] = FLAG_CANDIDATE
    side["mv_x"] = 6
    side["mv_y"] = -3
    bench, rng, allocator = await open_bench(dut, 50)
    for mode_enable in range(15, -1, -1):
        first = texture(width, height, 50 + mode_enable)
        bench.log.info("MODE_ENABLE 0x%x", mode_enable)
        await code_on(bench, allocator, [
            (intra(width, height, qp=28, mode_enable=mode_enable), first, None),
            (inter(width, height, qp=28, mode_enable=mode_enable, intra_penalty=17 * mode_enable,
                   side_enable=True), moved(first, 1, -1, 7), side),
        ], first_id=2 * mode_enable + 1)


@cocotb.test()
async def test_forced_intra(dut):
    width, height = 64, 48
    first = texture(width, height, 61)
    side = side_for(width, height)
    side["flags"][[a for a in range(12) if a % 3 == 1]] = FLAG_FORCE_INTRA
    bench, jobs = await code_and_check(dut, 61, [(intra(width, height), first, None),
                                                 (inter(width, height, side_enable=True), first, side)])
    kinds = [mb.kind for mb in jobs[1].expected.mbs]
    assert all(kinds[a] != "P_Skip" and kinds[a] != "P_L0_16x16" for a in range(12) if a % 3 == 1)


@cocotb.test()
async def test_skip_runs_at_slice_and_frame_end(dut):
    width, height = 96, 64
    first = texture(width, height, 71)
    changed = first[0].copy()
    changed[:8, :24] = 255 - changed[:8, :24]
    changed[32:40, :24] = 255 - changed[32:40, :24]
    bench, jobs = await code_and_check(dut, 71, [
        (intra(width, height, slice_rows=2), first, None),
        (inter(width, height, slice_rows=2), (changed, first[1]), None),
    ])
    kinds = [mb.kind for mb in jobs[1].expected.mbs]
    bench.log.info("P kinds %s", kinds)
    assert kinds[2:12] == ["P_Skip"] * 10 and kinds[14:24] == ["P_Skip"] * 10, "no long skip run at a slice end"


@cocotb.test()
async def test_colour_bars_qp0(dut):
    bench, jobs = await code_and_check(dut, 81, [(intra(64, 32, qp=0), colour_bars(64, 32), None)])
    bench.log.info("colour bars: %s", jobs[0].expected.done)


@cocotb.test()
async def test_noise_qp0(dut):
    bench, jobs = await code_and_check(dut, 82, [(intra(32, 32, qp=0), noise(32, 32, 82), None)])
    assert jobs[0].expected.done.pcm > 0, "noise at QP 0 gives no I_PCM MB in the model"
    assert jobs[0].done["DONE_PCM"] > 0


@cocotb.test()
async def test_back_to_back(dut):
    """Four frames queued at once, each P frame on the REC planes of the frame before"""
    first = texture(48, 32, 91)
    second = moved(first, 1, 0, 92)
    third = moved(second, 0, 1, 93)
    await code_and_check(dut, 91, [
        (intra(48, 32, qp=30), first, None),
        (inter(48, 32, 1, qp=30), second, None),
        (inter(48, 32, 2, qp=32), third, None),
        (inter(48, 32, 3, qp=28), moved(third, 2, 2, 94), None),
    ])


@cocotb.test()
async def test_random_sequences(dut):
    """Random sizes, QPs, slices, mode enables and side information on fixed seeds"""
    bench, _, allocator = await open_bench(dut, 101)
    for seed in (101, 102, 103):
        rng = np.random.default_rng(seed)
        width = 16 * int(rng.integers(1, 5))
        height = 2 * int(rng.integers(8, 25))
        count = (width // 16) * ((height + 15) // 16)
        planes = texture(width, height, seed)
        specs = []
        for index in range(3):
            side = side_for(width, height)
            side["mv_x"] = rng.integers(-140, 141, count)
            side["mv_y"] = rng.integers(-110, 111, count)
            side["qp_offset"] = rng.integers(-128, 128, count) * (rng.random(count) < 0.3)
            side["flags"] = rng.integers(0, 4, count)
            frame_type = IDR if index == 0 else P_FRAME
            fields = dict(frame_type=frame_type, frame_num=index, width=width, height=height,
                          qp=int(rng.integers(10, 45)), slice_rows=int(rng.integers(0, 3)),
                          mode_enable=int(rng.integers(0, 16)), intra_penalty=int(rng.integers(0, 200)),
                          chroma_qp_offset=int(rng.integers(-12, 13)), side_enable=bool(rng.random() < 0.7))
            fields["pps_id"] = fields["chroma_qp_offset"] + 12
            specs.append((regs(**fields), planes, side if fields["side_enable"] else None))
            planes = moved(planes, int(rng.integers(-3, 4)), int(rng.integers(-2, 3)), seed + index)
        await code_on(bench, allocator, specs, first_id=10 * seed)


@cocotb.test(skip=not LONG)
async def test_long_wide_frame(dut):
    """The widest frame of the default build"""
    first = texture(2048, 32, 120)
    await code_and_check(dut, 120, [(intra(2048, 32), first, None), (inter(2048, 32), moved(first, 3, 1, 121), None)])


async def reads_inside_planes(dut, width, height):
    """P frames with vectors at the reach and a memory that answers DECERR outside the planes"""
    first = texture(width, height, 130)
    side = side_for(width, height)
    side["flags"] = FLAG_CANDIDATE
    corners = [(-128, -96), (127, 95), (-128, 95), (127, -96)]
    side["mv_x"] = [corners[a % 4][0] for a in range(len(side))]
    side["mv_y"] = [corners[a % 4][1] for a in range(len(side))]
    bench, rng, allocator = await open_bench(dut, 130, watchdog=20_000_000)
    jobs = new_jobs(bench, allocator, [(intra(width, height), first, None),
                                       (inter(width, height, side_enable=True), moved(first, 2, 1, 131), side)])
    bench.dram.errors.append(OutsidePlanes(jobs, Resp.DECERR))
    await run_jobs(bench, jobs)
    verify(bench, jobs)


@cocotb.test()
async def test_reads_inside_planes(dut):
    await reads_inside_planes(dut, 64, 40)


@cocotb.test(skip=not LONG)
async def test_long_reads_inside_planes(dut):
    await reads_inside_planes(dut, 640, 360)
