"""The unit tests' CAVLC writer against FFmpeg's H.264 decoder.

I_PCM macroblocks sit between coded ones, so a code of a wrong length or value shows as wrong PCM
samples after it, or as a decoder error.
"""

import random

import av
import numpy as np
import pytest

from cavlc_ref import frame_stream, sps_pps
from mbgen import decodable, random_mb

COLUMNS = 6
ROWS = 4
WIDTH = 16 * COLUMNS
HEIGHT = 16 * ROWS


def decode(stream):
    codec = av.CodecContext.create("h264", "r")
    codec.options = {"err_detect": "explode"}
    pictures = []
    for packet in codec.parse(stream) + codec.parse(None):
        pictures.extend(codec.decode(packet))
    pictures.extend(codec.decode(None))
    return [p.to_ndarray(format="yuv420p") for p in pictures]


def pcm_planes(mb):
    luma = np.array(mb["pcm"][:256], dtype=np.uint8).reshape(16, 16)
    cb = np.array(mb["pcm"][256:320], dtype=np.uint8).reshape(8, 8)
    cr = np.array(mb["pcm"][320:], dtype=np.uint8).reshape(8, 8)
    return luma, cb, cr


def check_pcm(picture, mbs):
    """Compare every I_PCM MB of a decoded picture with its samples; return how many."""
    checked = 0
    for address, mb in enumerate(mbs):
        if mb["kind"] != "PCM":
            continue
        mx, my = address % COLUMNS, address // COLUMNS
        luma, cb, cr = pcm_planes(mb)
        got_luma = picture[16 * my:16 * my + 16, 16 * mx:16 * mx + 16]
        chroma_base = HEIGHT
        got_cb = picture[chroma_base + 4 * my:chroma_base + 4 * my + 4, :].reshape(8, -1)
        got_cb = got_cb[:, 8 * mx:8 * mx + 8]
        got_cr = picture[chroma_base + HEIGHT // 4 + 4 * my:chroma_base + HEIGHT // 4 + 4 * my + 4, :]
        got_cr = got_cr.reshape(8, -1)[:, 8 * mx:8 * mx + 8]
        assert np.array_equal(got_luma, luma), f"PCM luma of MB {address}"
        assert np.array_equal(got_cb, cb), f"PCM Cb of MB {address}"
        assert np.array_equal(got_cr, cr), f"PCM Cr of MB {address}"
        checked += 1
    return checked


def frame_mbs(rng, kinds):
    mbs = []
    for address in range(COLUMNS * ROWS):
        kind = "PCM" if address % 2 else rng.choice(kinds)
        mbs.append(decodable(random_mb(rng, kind)))
    return mbs


@pytest.mark.parametrize("seed", range(6))
def test_intra_then_inter(seed):
    rng = random.Random(seed)
    frames = [
        ({"type": "IDR", "qp": rng.randrange(52), "pps_id": 0, "frame_num": 0,
          "log2_max_frame_num": 4, "idr_pic_id": seed}, frame_mbs(rng, ["I16", "I4X4", "I16"])),
        ({"type": "P", "qp": rng.randrange(52), "pps_id": 0, "frame_num": 1,
          "log2_max_frame_num": 4, "idr_pic_id": 0},
         frame_mbs(rng, ["INTER", "INTER", "SKIP", "SKIP", "I16", "I4X4"])),
    ]
    stream = sps_pps(WIDTH, HEIGHT, 4)
    slice_rows = 1 + seed % 3
    for frame, mbs in frames:
        stream += frame_stream(frame, mbs, COLUMNS, slice_rows)
    pictures = decode(stream)
    assert len(pictures) == 2
    checked = sum(check_pcm(p, mbs) for p, (_, mbs) in zip(pictures, frames))
    print(f"seed {seed}: {checked} PCM MBs decoded exactly, stream {len(stream)} bytes")
    assert checked == len(frames) * COLUMNS * ROWS // 2


def test_decoder_sees_a_planted_table_fault():
    """A wrong coeff_token length must show, or the check above proves nothing."""
    import cavlc_ref

    rng = random.Random(7)
    frame = {"type": "IDR", "qp": 26, "pps_id": 0, "frame_num": 0, "log2_max_frame_num": 4,
             "idr_pic_id": 0}
    mbs = frame_mbs(rng, ["I16"])
    saved = cavlc_ref.TOKEN_LEN[0][0]
    cavlc_ref.TOKEN_LEN[0][0] = saved + 1
    try:
        stream = sps_pps(WIDTH, HEIGHT, 4) + frame_stream(frame, mbs, COLUMNS)
    finally:
        cavlc_ref.TOKEN_LEN[0][0] = saved
    try:
        pictures = decode(stream)
    except av.error.FFmpegError:
        return
    assert not pictures or any(not _pcm_ok(p, mbs) for p in pictures)


def _pcm_ok(picture, mbs):
    try:
        check_pcm(picture, mbs)
    except AssertionError:
        return False
    return True
