# Test scenes: textures, motion, bars and noise as NV12 planes

import numpy as np

from encmodel import FrameRegisters, side_records
from encmodel.predict import chroma_prediction_inter, luma_prediction

from .frames import mb_columns, mb_rows

# The model's own scene generators
from scenes import colour_bars, noise, texture, to_nv12  # noqa: F401


def regs(**fields):
    return FrameRegisters(**fields)


def moved(planes, dx, dy, seed):
    """A frame shifted by whole samples with a little noise"""
    rng = np.random.default_rng(seed)
    luma = np.roll(planes[0], (dy, dx), axis=(0, 1)).astype(int) + rng.integers(-2, 3, planes[0].shape)
    chroma = np.roll(planes[1], (dy // 2, 2 * (dx // 2)), axis=(0, 1))
    return np.clip(luma, 0, 255).astype(np.uint8), chroma


def predicted(reference, vectors, width, height):
    """A frame that each MB's vector predicts exactly from the reference (luma, interleaved chroma)"""
    columns, rows = mb_columns(width), mb_rows(height)
    ref_y = reference[0].astype(np.int64)
    ref_cb = reference[1][:, 0::2].astype(np.int64)
    ref_cr = reference[1][:, 1::2].astype(np.int64)
    luma = np.zeros((16 * rows, 16 * columns))
    cb = np.zeros((8 * rows, 8 * columns))
    cr = np.zeros_like(cb)
    for address, vector in enumerate(vectors):
        mx, my = address % columns, address // columns
        luma[16 * my:16 * my + 16, 16 * mx:16 * mx + 16] = luma_prediction(ref_y, 16 * mx, 16 * my, vector)
        cb[8 * my:8 * my + 8, 8 * mx:8 * mx + 8] = chroma_prediction_inter(ref_cb, 8 * mx, 8 * my, vector)
        cr[8 * my:8 * my + 8, 8 * mx:8 * mx + 8] = chroma_prediction_inter(ref_cr, 8 * mx, 8 * my, vector)
    luma_planes, chroma_planes = to_nv12(luma, cb, cr)
    return luma_planes[:height], chroma_planes[:height // 2]


def side_for(width, height):
    return side_records(mb_columns(width) * mb_rows(height))
