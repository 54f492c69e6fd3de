# Model streams against the reference decoder

import numpy as np
import pytest

from encmodel import (FLAG_CANDIDATE, FLAG_FORCE_INTRA, I4X4, I16X16, I_FRAME, I_PCM, IDR, P_FRAME, P_L0_16X16,
                      P_SKIP, side_records, write_pps, write_sps)
from encmodel.predict import chroma_prediction_inter, luma_prediction
from h264_decode import decode
from scenes import check_decode, check_stream_bytes, code_sequence, colour_bars, noise, regs, texture, to_nv12

INTRA = (I4X4, I16X16, I_PCM)
INTER = (P_L0_16X16, P_SKIP)


def kinds(frame):
    return [mb.kind for mb in frame.mbs]


def mb_count(width, height):
    return (width // 16) * ((height + 15) // 16)


def moved(planes, dx, dy, seed):
    """A frame shifted by whole samples with a little noise"""
    rng = np.random.default_rng(seed)
    luma = np.roll(planes[0], (dy, dx), axis=(0, 1)).astype(int) + rng.integers(-2, 3, planes[0].shape)
    chroma = np.roll(planes[1], (dy // 2, dx), axis=(0, 1))
    return np.clip(luma, 0, 255).astype(np.uint8), chroma


def predicted_frame(reference, vectors, columns, rows):
    """A frame that each MB's vector predicts exactly from the reference"""
    ref_y, ref_uv = reference
    luma = np.zeros((16 * rows, 16 * columns))
    cb = np.zeros((8 * rows, 8 * columns))
    cr = np.zeros_like(cb)
    for address, vector in enumerate(vectors):
        mx, my = address % columns, address // columns
        luma[16 * my:16 * my + 16, 16 * mx:16 * mx + 16] = luma_prediction(ref_y.astype(np.int64), 16 * mx, 16 * my,
                                                                            vector)
        for plane, samples in ((cb, ref_uv[:, 0::2]), (cr, ref_uv[:, 1::2])):
            plane[8 * my:8 * my + 8, 8 * mx:8 * mx + 8] = chroma_prediction_inter(samples.astype(np.int64), 8 * mx,
                                                                                 8 * my, vector)
    return to_nv12(luma, cb, cr)


def test_idr_p_i_p_frames():
    width, height = 64, 48
    first = texture(width, height, 1)
    frames = [
        (first, regs(width=width, height=height, qp=28, idr_pic_id=3), None),
        (moved(first, 0, 0, 2), regs(frame_type=P_FRAME, frame_num=1, width=width, height=height, qp=28), None),
        (texture(width, height, 3), regs(frame_type=I_FRAME, frame_num=2, width=width, height=height, qp=30), None),
        (moved(texture(width, height, 3), 0, 0, 4),
         regs(frame_type=P_FRAME, frame_num=3, width=width, height=height, qp=30), None),
    ]
    coded = code_sequence(frames)
    print("kinds per frame:", [coded_frame.done for coded_frame in coded])
    assert all(kind in INTRA for kind in kinds(coded[0]) + kinds(coded[2]))
    assert coded[0].stream[4] == 0x65 and coded[2].stream[4] == 0x61 and coded[1].stream[4] == 0x61
    assert any(kind in INTER for kind in kinds(coded[1]))


def test_every_intra_mode_reached():
    """I16x16, I4x4 and chroma modes over a set of intra frames"""
    width, height = 96, 64
    i16_modes, i4_modes, chroma_modes = set(), set(), set()
    y, x = np.mgrid[0:height, 0:width]
    cy, cx = np.mgrid[0:height // 2, 0:width // 2]
    gradient = to_nv12(40 + x + y, 60 + 2 * cx, 200 - 2 * cy)
    stripes = to_nv12(np.where((x // 3) % 2, 200, 50), 128 + 40 * ((cy // 2) % 2), 128 + 40 * ((cx // 2) % 2))
    diagonal = to_nv12(128 + 90 * np.sin((x + y) / 2.1), 128 + 20 * np.sin(cy / 3.0), 128 + 20 * np.sin(cx / 3.0))
    anti = to_nv12(128 + 90 * np.sin((x - y) / 2.1), 100 + 0 * cx, 150 + 0 * cy)
    scenes = [texture(width, height, seed) for seed in (11, 12)] + [gradient, stripes, diagonal, anti]
    for index, planes in enumerate(scenes):
        for qp in (16, 30, 44):
            frame = code_sequence([(planes, regs(width=width, height=height, qp=qp, idr_pic_id=index), None)])[0]
            for mb in frame.mbs:
                if mb.kind == I16X16:
                    i16_modes.add(mb.i16_mode)
                if mb.kind == I4X4:
                    i4_modes.update(mb.i4_modes)
                if mb.kind in (I4X4, I16X16):
                    chroma_modes.add(mb.chroma_mode)
    print("I16x16 modes", sorted(i16_modes), "I4x4 modes", sorted(i4_modes), "chroma modes", sorted(chroma_modes))
    assert i16_modes == {0, 1, 2, 3}
    assert i4_modes == set(range(9))
    assert chroma_modes == {0, 1, 2, 3}


# Blocks whose top-right samples are never available inside the MB
NO_TOP_RIGHT = {3, 7, 11, 13, 15}


def test_intra4x4_without_top_right_and_at_slice_top():
    width, height = 64, 64
    y, x = np.mgrid[0:height, 0:width]
    planes = to_nv12(128 + 90 * np.sin((x + y) / 1.7), np.full((32, 32), 120), np.full((32, 32), 140))
    frame = code_sequence([(planes, regs(width=width, height=height, qp=24, slice_rows=2), None)])[0]
    columns = width // 16
    diagonal_without_top_right = [
        (mb.address, block) for mb in frame.mbs if mb.kind == I4X4 for block, mode in enumerate(mb.i4_modes)
        if mode in (3, 7) and (block in NO_TOP_RIGHT or (block == 5 and mb.address % columns == columns - 1))]
    slice_top = [mb for mb in frame.mbs if mb.kind == I4X4 and mb.address // columns == 2]
    print("diagonal blocks without top-right:", len(diagonal_without_top_right), "I4x4 at slice top:", len(slice_top))
    assert diagonal_without_top_right
    assert slice_top
    assert all(mb.i4_modes[block] in (1, 2, 8) for mb in slice_top for block in (0, 1, 4, 5))


def test_last_column_with_intra_neighbour_d():
    """The top-left neighbour D of the last column is intra while A and B carry vectors"""
    width, height = 64, 64
    columns, rows = width // 16, (height + 15) // 16
    first = texture(width, height, 21)
    side = side_records(columns * rows)
    side["flags"] = FLAG_CANDIDATE
    vectors = [((address * 7) % 23 - 11, (address * 5) % 17 - 8) for address in range(columns * rows)]

    # A larger than B, so that a wrong D (taken from A) would change the median
    for my in (1, 3):
        vectors[my * columns + columns - 2] = (13, -9)
        vectors[(my - 1) * columns + columns - 1] = (5, -2)
    side["mv_x"] = [vector[0] for vector in vectors]
    side["mv_y"] = [vector[1] for vector in vectors]
    for my in (0, 2):
        side["flags"][my * columns + columns - 2] = FLAG_FORCE_INTRA
    i_frame = code_sequence([(first, regs(width=width, height=height, qp=24), None)], check=False)[0]
    target = predicted_frame((i_frame.rec_y, i_frame.rec_uv), vectors, columns, rows)
    frames = [(first, regs(width=width, height=height, qp=24), None),
              (target, regs(frame_type=P_FRAME, frame_num=1, width=width, height=height, qp=24,
                            intra_penalty=2000, side_enable=True), side)]
    coded = code_sequence(frames)
    mbs = coded[1].mbs
    for my in (1, 3):
        last = mbs[my * columns + columns - 1]
        a, b, d = mbs[my * columns + columns - 2], mbs[(my - 1) * columns + columns - 1], mbs[
            (my - 1) * columns + columns - 2]
        print("row", my, "last column", last.kind, last.vector, last.mvd, "A", a.vector, "B", b.vector, "D", d.kind)
        assert d.kind in INTRA and a.kind == P_L0_16X16 and b.kind == P_L0_16X16 and last.kind == P_L0_16X16

        # D stands in for C with refIdx -1, so the predictor is the median of A, B and zero
        expected = tuple(sorted([a.vector[i], b.vector[i], 0])[1] for i in range(2))
        assert (last.vector[0] - last.mvd[0], last.vector[1] - last.mvd[1]) == expected
        assert expected != a.vector


def test_vectors_at_every_phase_and_the_window_reach():
    width, height = 128, 64
    columns, rows = width // 16, (height + 15) // 16
    inside = [(4 * (address % 7) - 12 + (address % 4), 4 * (address // 7) - 8 + (address // 4) % 4)
              for address in range(16)]
    reach = [(-128, 0), (127, 3), (0, -96), (2, 95), (-128, -96), (127, 95)]
    beyond = [(-129, 0), (128, 1), (0, -97), (5, 96)]
    chosen = inside + reach + beyond
    chosen += [(1 + address % 3, 2) for address in range(columns * rows - len(chosen))]
    first = texture(width, height, 31)
    i_frame = code_sequence([(first, regs(width=width, height=height, qp=20), None)], check=False)[0]
    target = predicted_frame((i_frame.rec_y, i_frame.rec_uv), [v if v not in beyond else (0, 0) for v in chosen],
                             columns, rows)
    side = side_records(columns * rows)
    side["flags"] = FLAG_CANDIDATE
    side["mv_x"] = [vector[0] for vector in chosen]
    side["mv_y"] = [vector[1] for vector in chosen]
    frames = [(first, regs(width=width, height=height, qp=20), None),
              (target, regs(frame_type=P_FRAME, frame_num=1, width=width, height=height, qp=20,
                            intra_penalty=5000, side_enable=True), side)]
    coded = code_sequence(frames)
    p_frame = coded[1]
    used = [mb.vector for mb in p_frame.mbs if mb.kind in INTER]
    phases = {(vector[0] & 3, vector[1] & 3) for vector in used}
    print("phases", sorted(phases), "dropped", p_frame.dropped)
    assert len(phases) == 16
    for vector in reach:
        assert vector in used, f"vector {vector} at the reach was not chosen"
    assert p_frame.dropped == len(beyond)


@pytest.mark.parametrize("width, height, slice_rows", [(80, 40, 0), (16, 16, 0), (48, 80, 1), (64, 80, 2),
                                                       (32, 80, 3)])
def test_sizes_and_slices(width, height, slice_rows):
    first = texture(width, height, width + height)
    frames = [(first, regs(width=width, height=height, qp=26, slice_rows=slice_rows), None),
              (moved(first, 1, 0, 5), regs(frame_type=P_FRAME, frame_num=1, width=width, height=height, qp=26,
                                           slice_rows=slice_rows), None)]
    coded = code_sequence(frames)
    rows = (height + 15) // 16
    slices = 1 if slice_rows in (0,) or slice_rows >= rows else -(-rows // slice_rows)
    for frame in coded:
        assert frame.stream.count(b"\x00\x00\x00\x01") == slices
        assert frame.done.bytes == len(frame.stream)


def test_qp_offsets_at_the_extremes():
    """MB QPs 0 and 51 side by side, so that mb_qp_delta wraps"""
    width, height = 64, 48
    columns = width // 16
    count = mb_count(width, height)
    offsets = [(-128, 127, -6, 127, 0, 25, -26)[address % 7] for address in range(count)]
    side = side_records(count)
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
    frames = [(first, regs(width=width, height=height, qp=26, side_enable=True), side),
              (moved(first, 2, 1, 6), regs(frame_type=P_FRAME, frame_num=1, width=width, height=height, qp=26,
                                           side_enable=True), side)]
    coded = code_sequence(frames)
    qps = [mb.qp for mb in coded[0].mbs]
    print("MB QPs", qps, "kinds", kinds(coded[0]))
    assert 0 in qps and 51 in qps
    assert any(abs(b - a) > 26 for a, b in zip([26] + qps, qps))


@pytest.mark.parametrize("mode_enable", range(16))
def test_mode_enable(mode_enable):
    width, height = 48, 32
    first = texture(width, height, 50 + mode_enable)
    count = mb_count(width, height)
    side = side_records(count)
    side["flags"] = FLAG_CANDIDATE
    side["mv_x"] = 6
    side["mv_y"] = -3
    frames = [(first, regs(width=width, height=height, qp=28, mode_enable=mode_enable), None),
              (moved(first, 1, -1, 7), regs(frame_type=P_FRAME, frame_num=1, width=width, height=height, qp=28,
                                            mode_enable=mode_enable, side_enable=True), side)]
    coded = code_sequence(frames)
    i_frame, p_frame = coded
    if not mode_enable & 1:
        assert I4X4 not in kinds(i_frame)
    if not mode_enable & 2:
        assert I4X4 not in kinds(p_frame)
    if not mode_enable & 4:
        assert all(mb.i16_mode == 2 for frame in coded for mb in frame.mbs if mb.kind == I16X16)
    if not mode_enable & 8:
        assert all(mb.vector != (6, -3) for mb in p_frame.mbs)


def test_forced_intra():
    width, height = 64, 48
    count = mb_count(width, height)
    first = texture(width, height, 61)
    side = side_records(count)
    forced = [address for address in range(count) if address % 3 == 1]
    side["flags"][forced] = FLAG_FORCE_INTRA
    frames = [(first, regs(width=width, height=height, qp=26), None),
              (first, regs(frame_type=P_FRAME, frame_num=1, width=width, height=height, qp=26, side_enable=True),
               side)]
    coded = code_sequence(frames)
    p_kinds = kinds(coded[1])
    assert all(p_kinds[address] in INTRA for address in forced)
    assert all(p_kinds[address] == P_SKIP for address in range(count) if address not in forced)


def test_skip_runs_at_slice_and_frame_end():
    width, height = 96, 64
    first = texture(width, height, 71)
    columns = width // 16
    changed = first[0].copy()
    changed[:8, :40] = 255 - changed[:8, :40]
    changed[32:40, :40] = 255 - changed[32:40, :40]
    frames = [(first, regs(width=width, height=height, qp=26, slice_rows=2), None),
              ((changed, first[1]), regs(frame_type=P_FRAME, frame_num=1, width=width, height=height, qp=26,
                                         slice_rows=2), None)]
    coded = code_sequence(frames)
    p_kinds = kinds(coded[1])
    print("P kinds", p_kinds)
    for end in (2 * columns, 4 * columns):
        assert all(kind == P_SKIP for kind in p_kinds[end - columns - 3:end])
    assert p_kinds[0] != P_SKIP and p_kinds[2 * columns] != P_SKIP


def test_colour_bars_and_noise_at_qp0():
    width, height = 128, 32
    bars = colour_bars(width, height)
    frames = [(bars, regs(width=width, height=height, qp=0), None),
              (noise(width, height, 81), regs(frame_type=I_FRAME, frame_num=1, width=width, height=height, qp=0),
               None)]
    coded = code_sequence(frames)
    largest = max(int(np.abs(part).max()) for mb in coded[0].mbs if mb.levels
                  for part in mb.levels if part is not None)
    print("bars", coded[0].done, "largest level", largest, "noise", coded[1].done)
    assert largest == 2063
    assert coded[1].done.pcm > 0
    assert all(mb.bits <= 3200 for frame in coded for mb in frame.mbs)


def test_back_to_back_frames():
    width, height = 64, 48
    first = texture(width, height, 91)
    frames = [(first, regs(width=width, height=height, qp=30), None)]
    for index in range(1, 5):
        frames.append((moved(first, index, 0, 90 + index),
                       regs(frame_type=P_FRAME, frame_num=index, width=width, height=height, qp=30), None))
    coded = code_sequence(frames)
    assert all(any(kind in INTER for kind in kinds(frame)) for frame in coded[1:])


def test_frame_num_wrap_and_parameter_set_fields():
    width, height = 32, 32
    first = texture(width, height, 95)
    fields = dict(width=width, height=height, qp=22, log2_max_frame_num=5, pps_id=7, chroma_qp_offset=-12)
    frames = [(first, regs(idr_pic_id=65535, **fields), None)]
    for index in range(1, 3):
        frames.append((moved(first, index, index, index), regs(frame_type=P_FRAME, frame_num=31 if index == 1 else 0,
                                                               **fields), None))
    code_sequence(frames)
    positive = dict(fields, chroma_qp_offset=12)
    code_sequence([(first, regs(**positive), None),
                   (moved(first, 1, 1, 3), regs(frame_type=P_FRAME, frame_num=1, **positive), None)])


def test_cost_sum_and_counts():
    width, height = 64, 48
    first = texture(width, height, 99)
    coded = code_sequence([(first, regs(width=width, height=height, qp=26), None),
                           (moved(first, 1, 0, 1), regs(frame_type=P_FRAME, frame_num=1, width=width,
                                                        height=height, qp=26), None)])
    for frame in coded:
        counts = [kinds(frame).count(kind) for kind in (P_SKIP, P_L0_16X16, I16X16, I4X4, I_PCM)]
        done = frame.done
        assert counts == [done.skip, done.inter, done.i16, done.i4, done.pcm]
        assert done.cost == sum(mb.cost for mb in frame.mbs) % (1 << 32)


@pytest.mark.parametrize("height", [16, 34, 40, 46, 48])
def test_cropped_height(height):
    """Without the coded-size option the decoder crops to the frame height from the SPS"""
    width = 32
    first = texture(width, height, height)
    frame = code_sequence([(first, regs(width=width, height=height, qp=26), None)])[0]
    luma, chroma = decode([write_sps(width, height) + write_pps() + frame.stream], crop=True)[0]
    assert luma.shape == (height, width) and chroma.shape == (height // 2, width)
    assert np.array_equal(luma, frame.rec_y[:height]) and np.array_equal(chroma, frame.rec_uv[:height // 2])


def test_decoder_check_can_fail():
    """A one-bit change in a coded stream must make the decoder check fail"""
    width, height = 32, 32
    frame = code_sequence([(texture(width, height, 7), regs(width=width, height=height, qp=26), None)])[0]
    damaged = bytearray(frame.stream)
    damaged[len(damaged) // 2] ^= 0x08
    frame.stream = bytes(damaged)
    with pytest.raises(AssertionError):
        check_decode(regs(width=width, height=height, qp=26), [frame])



def _random_planes(rng, width, height):
    """Texture with flat areas and noise patches"""
    luma, chroma = texture(width, height, int(rng.integers(1 << 30)), noise=float(rng.uniform(0, 12)))
    luma, chroma = luma.copy(), chroma.copy()
    for _ in range(int(rng.integers(0, 4))):
        x, y = int(rng.integers(0, width)), int(rng.integers(0, height))
        size = int(rng.integers(4, 24))
        if rng.random() < 0.5:
            luma[y:y + size, x:x + size] = rng.integers(0, 256)
        else:
            patch = luma[y:y + size, x:x + size]
            patch[:] = rng.integers(0, 256, patch.shape)
    return luma, chroma


@pytest.mark.parametrize("seed", range(24))
def test_random_sequences(seed):
    """Random sizes, QPs, slices, mode enables and side information over four frames"""
    rng = np.random.default_rng(1000 + seed)
    width = 16 * int(rng.integers(1, 8))
    height = 2 * int(rng.integers(8, 41))
    count = mb_count(width, height)
    common = dict(width=width, height=height, chroma_qp_offset=int(rng.integers(-12, 13)),
                  log2_max_frame_num=int(rng.integers(4, 17)), pps_id=int(rng.integers(0, 256)))
    planes = _random_planes(rng, width, height)
    frames = []
    for index in range(4):
        frame_type = IDR if index == 0 else int(rng.choice([I_FRAME, P_FRAME, P_FRAME]))
        side = side_records(count)
        side["mv_x"] = rng.integers(-140, 141, count)
        side["mv_y"] = rng.integers(-110, 111, count)
        side["qp_offset"] = rng.integers(-128, 128, count) * (rng.random(count) < 0.3)
        side["flags"] = rng.integers(0, 4, count)
        fields = dict(common, frame_type=frame_type, frame_num=index, qp=int(rng.integers(0, 52)),
                      slice_rows=int(rng.integers(0, 4)), mode_enable=int(rng.integers(0, 16)),
                      intra_penalty=int(rng.integers(0, 200)), side_enable=bool(rng.random() < 0.7))
        frames.append((planes, regs(**fields), side))
        dx, dy = (int(value) for value in rng.integers(-3, 4, 2))
        planes = moved(planes, dx, 2 * dy, seed + index)
    coded = code_sequence(frames)
    print("seed", seed, f"{width}x{height}", [frame.done for frame in coded])
    assert all(mb.bits <= 3200 for frame in coded for mb in frame.mbs)


@pytest.mark.parametrize("payload", ["1100000180", "1100000305", "1100000280", "11000000"])
def test_stream_byte_check_can_fail(payload):
    with pytest.raises(AssertionError):
        check_stream_bytes(bytes.fromhex("0000000165" + payload))
