# Seeded test scenes and the decoder comparison

import numpy as np

from encmodel import FrameRegisters, encode_frame, write_pps, write_sps
from h264_decode import decode


def texture(width, height, seed, shift=(0.0, 0.0), noise=6.0):
    """Smooth texture with some detail, sampled at an offset; returns NV12 planes"""
    rng = np.random.default_rng(seed)
    waves = rng.uniform(0.02, 0.35, (6, 2)) * rng.choice([-1, 1], (6, 2))
    phases = rng.uniform(0, 2 * np.pi, 6)
    amplitudes = rng.uniform(8, 30, 6)
    y, x = np.mgrid[0:height, 0:width].astype(float)
    x += shift[0]
    y += shift[1]
    luma = 128 + sum(a * np.sin(w[0] * x + w[1] * y + p) for a, w, p in zip(amplitudes, waves, phases))
    luma += rng.normal(0, noise, luma.shape)
    chroma_y, chroma_x = np.mgrid[0:height // 2, 0:width // 2].astype(float)
    cb = 128 + 30 * np.sin(0.11 * (chroma_x + shift[0] / 2) + 0.05 * (chroma_y + shift[1] / 2) + phases[0])
    cr = 128 + 25 * np.cos(0.07 * (chroma_x + shift[0] / 2) - 0.09 * (chroma_y + shift[1] / 2) + phases[1])
    return to_nv12(luma, cb, cr)


def to_nv12(luma, cb, cr):
    chroma = np.empty((cb.shape[0], 2 * cb.shape[1]))
    chroma[:, 0::2] = cb
    chroma[:, 1::2] = cr
    return (np.clip(np.rint(luma), 0, 255).astype(np.uint8), np.clip(np.rint(chroma), 0, 255).astype(np.uint8))


def colour_bars(width, height):
    """Eight vertical bars of full-amplitude colours"""
    colours = [(235, 128, 128), (210, 16, 146), (170, 166, 16), (145, 54, 34), (106, 202, 222),
               (81, 90, 240), (41, 240, 110), (16, 128, 128)]
    bar = (np.arange(width) * 8) // width
    table = np.array(colours)[bar]
    luma = np.tile(table[:, 0], (height, 1))
    cb = np.tile(table[0::2, 1], (height // 2, 1))
    cr = np.tile(table[0::2, 2], (height // 2, 1))
    return to_nv12(luma, cb, cr)


def noise(width, height, seed):
    rng = np.random.default_rng(seed)
    return (rng.integers(0, 256, (height, width), dtype=np.uint8),
            rng.integers(0, 256, (height // 2, width), dtype=np.uint8))


def code_sequence(frames, check=True):
    """Code (planes, regs, side) frames, each P frame on the previous reconstruction, and decode them"""
    coded = []
    for (luma, chroma), regs, side in frames:
        ref = (coded[-1].rec_y, coded[-1].rec_uv) if coded else None
        coded.append(encode_frame(luma, chroma, regs, side=side, ref=ref))
    for frame in coded:
        check_stream_bytes(frame.stream)
    if check:
        check_decode(frames[0][1], coded)
    return coded


def check_stream_bytes(stream):
    """Start codes only where slices begin, and every 00 00 03 escapes a byte of at most 03"""
    assert stream.startswith(b"\x00\x00\x00\x01")
    for unit in stream.split(b"\x00\x00\x00\x01")[1:]:
        assert unit and unit[0] in (0x65, 0x61) and unit[-1] != 0
        for index in range(1, len(unit) - 2):
            if unit[index] == 0 and unit[index + 1] == 0:
                assert unit[index + 2] >= 3, unit.hex()
                if unit[index + 2] == 3:
                    assert index + 3 < len(unit) and unit[index + 3] <= 3, unit.hex()


def check_decode(first_regs, coded):
    """The decoder must take every frame without complaint and match the model in every sample"""
    header = write_sps(first_regs.width, first_regs.height, first_regs.log2_max_frame_num)
    header += write_pps(first_regs.pps_id, first_regs.chroma_qp_offset)
    decoded = decode([header + coded[0].stream] + [frame.stream for frame in coded[1:]])
    assert len(decoded) == len(coded), f"decoder returned {len(decoded)} of {len(coded)} frames"
    for index, (frame, (luma, chroma)) in enumerate(zip(coded, decoded)):
        assert luma.shape == frame.rec_y.shape, f"frame {index}: decoded size {luma.shape}"
        assert np.array_equal(luma, frame.rec_y), f"frame {index}: luma differs at {_first(luma, frame.rec_y)}"
        assert np.array_equal(chroma, frame.rec_uv), f"frame {index}: chroma differs at {_first(chroma, frame.rec_uv)}"
    return decoded


def _first(a, b):
    rows, cols = np.nonzero(a != b)
    return (int(rows[0]), int(cols[0]))


def regs(**fields):
    return FrameRegisters(**fields)
