# Quality checks of the model's decisions

import numpy as np

from encmodel import FLAG_CANDIDATE, P_FRAME, P_L0_16X16, P_SKIP, side_records
from scenes import check_decode, code_sequence, regs, texture

WIDTH, HEIGHT = 320, 176


def test_static_scene_codes_skip():
    first = texture(WIDTH, HEIGHT, 101)
    coded = code_sequence([(first, regs(width=WIDTH, height=HEIGHT, qp=26), None),
                           (first, regs(frame_type=P_FRAME, frame_num=1, width=WIDTH, height=HEIGHT, qp=26), None)])
    p_frame = coded[1]
    share = p_frame.done.skip / len(p_frame.mbs)
    print(f"P_Skip share {share:.3f}")
    assert share >= 0.95


def test_pan_with_external_candidate():
    """Pan by (1.25, -0.75) samples, given as the vector (5, -3) in quarter samples"""
    first = texture(WIDTH, HEIGHT, 102, noise=0)
    panned = texture(WIDTH, HEIGHT, 102, shift=(1.25, -0.75), noise=0)
    count = len(range(0, WIDTH, 16)) * len(range(0, HEIGHT, 16))
    side = side_records(count)
    side["flags"] = FLAG_CANDIDATE
    side["mv_x"] = 5
    side["mv_y"] = -3
    coded = code_sequence([(first, regs(width=WIDTH, height=HEIGHT, qp=26), None),
                           (panned, regs(frame_type=P_FRAME, frame_num=1, width=WIDTH, height=HEIGHT, qp=26,
                                         side_enable=True), side)])
    i_frame, p_frame = coded
    inter = sum(1 for mb in p_frame.mbs if mb.kind in (P_L0_16X16, P_SKIP)) / len(p_frame.mbs)
    ratio = p_frame.done.bytes / i_frame.done.bytes
    print(f"inter share {inter:.3f}, P bytes {p_frame.done.bytes} of I bytes {i_frame.done.bytes} ({ratio:.3f})")
    assert inter >= 0.90
    assert ratio <= 0.30


def test_textured_scene_psnr():
    first = texture(WIDTH, HEIGHT, 103)
    frame_regs = regs(width=WIDTH, height=HEIGHT, qp=26)
    frame = code_sequence([(first, frame_regs, None)], check=False)[0]
    luma, _ = check_decode(frame_regs, [frame])[0]
    error = luma[:HEIGHT].astype(float) - first[0]
    psnr = 10 * np.log10(255.0 ** 2 / np.mean(error ** 2))
    print(f"luma PSNR {psnr:.2f} dB")
    assert psnr >= 34.0


def test_full_size_frames():
    """An I and a panned P frame at 640x360, which codes 23 MB rows and crops 8"""
    width, height = 640, 360
    first = texture(width, height, 104, noise=3)
    panned = texture(width, height, 104, shift=(-2.5, 0.25), noise=3)
    side = side_records((width // 16) * 23)
    side["flags"] = FLAG_CANDIDATE
    side["mv_x"] = -10
    side["mv_y"] = 1
    coded = code_sequence([(first, regs(width=width, height=height, qp=26), None),
                           (panned, regs(frame_type=P_FRAME, frame_num=1, width=width, height=height, qp=26,
                                         side_enable=True), side)])
    print("I frame", coded[0].done, "P frame", coded[1].done)
    assert coded[0].rec_y.shape == (368, 640)
    assert coded[1].done.skip + coded[1].done.inter >= 0.9 * len(coded[1].mbs)
