# Integer transforms, quantization and SATD

import numpy as np

from .tables import DEQUANT_V, DEQUANT_V_4X4, LEVEL_LIMIT, QUANT_MF, QUANT_MF_4X4

CORE = np.array([[1, 1, 1, 1], [2, 1, -1, -2], [1, -1, -1, 1], [1, -2, 2, -1]], dtype=np.int64)
HADAMARD4 = np.array([[1, 1, 1, 1], [1, 1, -1, -1], [1, -1, -1, 1], [1, -1, 1, -1]], dtype=np.int64)
HADAMARD2 = np.array([[1, 1], [1, -1]], dtype=np.int64)


def split_blocks(plane):
    """Split an (N*4, M*4) array into (N, M, 4, 4) blocks"""
    rows, cols = plane.shape[-2] // 4, plane.shape[-1] // 4
    shaped = plane.reshape(plane.shape[:-2] + (rows, 4, cols, 4))
    return np.swapaxes(shaped, -3, -2)


def join_blocks(blocks):
    rows, cols = blocks.shape[-4], blocks.shape[-3]
    return np.swapaxes(blocks, -3, -2).reshape(blocks.shape[:-4] + (rows * 4, cols * 4))


def satd4(difference):
    """Hadamard SATD of every 4x4 block in the last two axes"""
    transformed = HADAMARD4 @ difference.astype(np.int64) @ HADAMARD4.T
    return (np.abs(transformed).sum(axis=(-2, -1)) + 1) >> 1


def satd_plane(difference):
    """Sum of the 4x4 SATDs over the last two axes of a plane"""
    return satd4(split_blocks(difference)).sum(axis=(-2, -1))


def forward4x4(residual):
    return CORE @ residual.astype(np.int64) @ CORE.T


def quantize4x4(coefficients, qp, intra):
    qbits = 15 + qp // 6
    offset = (1 << qbits) // (3 if intra else 6)
    magnitude = (np.abs(coefficients) * QUANT_MF_4X4[qp % 6] + offset) >> qbits
    return np.sign(coefficients) * np.minimum(LEVEL_LIMIT, magnitude)


def dequantize4x4(levels, qp):
    return (levels * DEQUANT_V_4X4[qp % 6]) << (qp // 6)


def inverse4x4(d):
    """Inverse 4x4 transform with the final rounding, rows first"""
    d = d.astype(np.int64)
    f = np.empty_like(d)
    e0 = d[..., 0] + d[..., 2]
    e1 = d[..., 0] - d[..., 2]
    e2 = (d[..., 1] >> 1) - d[..., 3]
    e3 = d[..., 1] + (d[..., 3] >> 1)
    f[..., 0] = e0 + e3
    f[..., 1] = e1 + e2
    f[..., 2] = e1 - e2
    f[..., 3] = e0 - e3
    h = np.empty_like(d)
    g0 = f[..., 0, :] + f[..., 2, :]
    g1 = f[..., 0, :] - f[..., 2, :]
    g2 = (f[..., 1, :] >> 1) - f[..., 3, :]
    g3 = f[..., 1, :] + (f[..., 3, :] >> 1)
    h[..., 0, :] = g0 + g3
    h[..., 1, :] = g1 + g2
    h[..., 2, :] = g1 - g2
    h[..., 3, :] = g0 - g3
    return (h + 32) >> 6


def quantize_luma_dc(dc, qp):
    """Luma DC levels of an I16x16 MB from the 4x4 array of block DC coefficients"""
    transformed = HADAMARD4 @ dc.astype(np.int64) @ HADAMARD4
    halved = np.sign(transformed) * (np.abs(transformed) >> 1)
    qbits = 15 + qp // 6
    offset = (1 << (qbits + 1)) // 3
    magnitude = (np.abs(halved) * QUANT_MF[qp % 6][0] + offset) >> (qbits + 1)
    return np.sign(halved) * np.minimum(LEVEL_LIMIT, magnitude)


def dequantize_luma_dc(levels, qp):
    f = HADAMARD4 @ levels.astype(np.int64) @ HADAMARD4
    scale = 16 * DEQUANT_V[qp % 6][0]
    if qp >= 36:
        return (f * scale) << (qp // 6 - 6)
    return (f * scale + (1 << (5 - qp // 6))) >> (6 - qp // 6)


def quantize_chroma_dc(dc, qp, intra):
    """Chroma DC levels from the 2x2 array of block DC coefficients of one component"""
    transformed = HADAMARD2 @ dc.astype(np.int64) @ HADAMARD2
    qbits = 15 + qp // 6
    offset = (1 << (qbits + 1)) // (3 if intra else 6)
    magnitude = (np.abs(transformed) * QUANT_MF[qp % 6][0] + offset) >> (qbits + 1)
    return np.sign(transformed) * np.minimum(LEVEL_LIMIT, magnitude)


def dequantize_chroma_dc(levels, qp):
    f = HADAMARD2 @ levels.astype(np.int64) @ HADAMARD2
    return ((f * 16 * DEQUANT_V[qp % 6][0]) << (qp // 6)) >> 5
