# Intra prediction and motion compensation

import numpy as np

VERTICAL, HORIZONTAL, DC, PLANE = 0, 1, 2, 3
CHROMA_DC, CHROMA_HORIZONTAL, CHROMA_VERTICAL, CHROMA_PLANE = 0, 1, 2, 3

# Edge samples of a 4x4 block as one vector: p[-1, 3..0], p[-1, -1], p[0..7, -1]
EDGE_CORNER = 4


def edge_index(x, y):
    if y < 0:
        return EDGE_CORNER + 1 + x
    assert x == -1
    return EDGE_CORNER - 1 - y


def _intra4x4_terms(mode, x, y):
    """Weighted edge samples, rounding and shift of one predicted sample"""
    p = edge_index

    def average3(a, b, c):
        return [(a, 1), (b, 2), (c, 1)], 2, 2

    def average2(a, b):
        return [(a, 1), (b, 1)], 1, 1

    if mode == 0:
        return [(p(x, -1), 1)], 0, 0
    if mode == 1:
        return [(p(-1, y), 1)], 0, 0
    if mode == 3:
        if x == 3 and y == 3:
            return [(p(6, -1), 1), (p(7, -1), 3)], 2, 2
        return average3(p(x + y, -1), p(x + y + 1, -1), p(x + y + 2, -1))
    if mode == 4:
        center = EDGE_CORNER + x - y
        return average3(center - 1, center, center + 1)
    if mode == 5:
        z = 2 * x - y
        if z >= 0 and z % 2 == 0:
            return average2(p(x - (y >> 1) - 1, -1), p(x - (y >> 1), -1))
        if z >= 0:
            return average3(p(x - (y >> 1) - 2, -1), p(x - (y >> 1) - 1, -1), p(x - (y >> 1), -1))
        if z == -1:
            return average3(p(-1, 0), p(-1, -1), p(0, -1))
        return average3(p(-1, y - 1), p(-1, y - 2), p(-1, y - 3))
    if mode == 6:
        z = 2 * y - x
        if z >= 0 and z % 2 == 0:
            return average2(p(-1, y - (x >> 1) - 1), p(-1, y - (x >> 1)))
        if z >= 0:
            return average3(p(-1, y - (x >> 1) - 2), p(-1, y - (x >> 1) - 1), p(-1, y - (x >> 1)))
        if z == -1:
            return average3(p(-1, 0), p(-1, -1), p(0, -1))
        return average3(p(x - 1, -1), p(x - 2, -1), p(x - 3, -1))
    if mode == 7:
        if y % 2 == 0:
            return average2(p(x + (y >> 1), -1), p(x + (y >> 1) + 1, -1))
        return average3(p(x + (y >> 1), -1), p(x + (y >> 1) + 1, -1), p(x + (y >> 1) + 2, -1))
    if mode == 8:
        z = x + 2 * y
        if z < 5 and z % 2 == 0:
            return average2(p(-1, y + (x >> 1)), p(-1, y + (x >> 1) + 1))
        if z < 5:
            return average3(p(-1, y + (x >> 1)), p(-1, y + (x >> 1) + 1), p(-1, y + (x >> 1) + 2))
        if z == 5:
            return [(p(-1, 2), 1), (p(-1, 3), 3)], 2, 2
        return [(p(-1, 3), 1)], 0, 0
    raise ValueError(mode)


def _build_intra4x4_tables():
    index = np.zeros((9, 4, 4, 3), dtype=np.int64)
    weight = np.zeros((9, 4, 4, 3), dtype=np.int64)
    rounding = np.zeros((9, 4, 4), dtype=np.int64)
    shift = np.zeros((9, 4, 4), dtype=np.int64)
    for mode in range(9):
        if mode == 2:
            continue
        for y in range(4):
            for x in range(4):
                terms, add, right = _intra4x4_terms(mode, x, y)
                for slot, (position, factor) in enumerate(terms):
                    index[mode, y, x, slot] = position
                    weight[mode, y, x, slot] = factor
                rounding[mode, y, x] = add
                shift[mode, y, x] = right
    return index, weight, rounding, shift


I4_INDEX, I4_WEIGHT, I4_ROUND, I4_SHIFT = _build_intra4x4_tables()


def _modes_available(top, left, corner):
    return np.array([top, left, True, top, top and left and corner, top and left and corner,
                     top and left and corner, top, left])


MODES_AVAILABLE = {(top, left, corner): _modes_available(top, left, corner)
                   for top in (False, True) for left in (False, True) for corner in (False, True)}


def intra4x4_modes_available(top, left, corner):
    return MODES_AVAILABLE[(bool(top), bool(left), bool(corner))]


def intra4x4_predictions(edge, top, left):
    """All nine 4x4 predictions from the 13 edge samples; unavailable modes give garbage"""
    edge = np.asarray(edge, dtype=np.int64)
    predictions = ((edge[I4_INDEX] * I4_WEIGHT).sum(axis=-1) + I4_ROUND) >> I4_SHIFT
    above = edge[EDGE_CORNER + 1:EDGE_CORNER + 5]
    beside = edge[:EDGE_CORNER]
    if top and left:
        dc = (above.sum() + beside.sum() + 4) >> 3
    elif left:
        dc = (beside.sum() + 2) >> 2
    elif top:
        dc = (above.sum() + 2) >> 2
    else:
        dc = 128
    predictions[2] = dc
    return predictions


def intra16x16_prediction(mode, top, left, corner):
    """16x16 prediction; top and left are arrays of 16 or None, corner an int or None"""
    if mode == VERTICAL:
        return np.tile(top, (16, 1))
    if mode == HORIZONTAL:
        return np.tile(left[:, None], (1, 16))
    if mode == DC:
        if top is not None and left is not None:
            value = (int(top.sum()) + int(left.sum()) + 16) >> 5
        elif left is not None:
            value = (int(left.sum()) + 8) >> 4
        elif top is not None:
            value = (int(top.sum()) + 8) >> 4
        else:
            value = 128
        return np.full((16, 16), value, dtype=np.int64)
    above = np.concatenate([[corner], top]).astype(np.int64)
    beside = np.concatenate([[corner], left]).astype(np.int64)
    weights = np.arange(1, 9)
    gradient_x = int((weights * (above[9:17] - above[7::-1])).sum())
    gradient_y = int((weights * (beside[9:17] - beside[7::-1])).sum())
    a = 16 * (int(left[15]) + int(top[15]))
    b = (5 * gradient_x + 32) >> 6
    c = (5 * gradient_y + 32) >> 6
    y, x = np.mgrid[0:16, 0:16]
    return np.clip((a + b * (x - 7) + c * (y - 7) + 16) >> 5, 0, 255)


def chroma_prediction(mode, top, left, corner):
    """8x8 prediction of one chroma component"""
    if mode == CHROMA_VERTICAL:
        return np.tile(top, (8, 1)).astype(np.int64)
    if mode == CHROMA_HORIZONTAL:
        return np.tile(left[:, None], (1, 8)).astype(np.int64)
    if mode == CHROMA_DC:
        out = np.zeros((8, 8), dtype=np.int64)
        for y0 in (0, 4):
            for x0 in (0, 4):
                above = None if top is None else int(top[x0:x0 + 4].sum())
                beside = None if left is None else int(left[y0:y0 + 4].sum())
                if x0 == y0 and above is not None and beside is not None:
                    value = (above + beside + 4) >> 3
                else:
                    order = [above, beside] if (x0, y0) == (4, 0) else [beside, above]
                    value = next(((total + 2) >> 2 for total in order if total is not None), 128)
                out[y0:y0 + 4, x0:x0 + 4] = value
        return out
    above = np.concatenate([[corner], top]).astype(np.int64)
    beside = np.concatenate([[corner], left]).astype(np.int64)
    weights = np.arange(1, 5)
    gradient_x = int((weights * (above[5:9] - above[3::-1])).sum())
    gradient_y = int((weights * (beside[5:9] - beside[3::-1])).sum())
    a = 16 * (int(left[7]) + int(top[7]))
    b = (34 * gradient_x + 32) >> 6
    c = (34 * gradient_y + 32) >> 6
    y, x = np.mgrid[0:8, 0:8]
    return np.clip((a + b * (x - 3) + c * (y - 3) + 16) >> 5, 0, 255)


def _six_tap(samples, axis):
    """Six-tap sums between sample k and k + 1 along an axis, for k = 2 .. n - 4"""
    count = samples.shape[axis] - 5

    def take(offset):
        return np.take(samples, np.arange(offset, offset + count), axis=axis)

    return take(0) - 5 * take(1) + 20 * take(2) + 20 * take(3) - 5 * take(4) + take(5)


def luma_prediction(reference, x0, y0, vector, size=16):
    """Quarter-sample luma prediction of a size x size block at (x0, y0)"""
    height, width = reference.shape
    x_int, x_frac = x0 + (vector[0] >> 2), vector[0] & 3
    y_int, y_frac = y0 + (vector[1] >> 2), vector[1] & 3
    rows = np.clip(np.arange(y_int - 2, y_int + size + 4), 0, height - 1)
    cols = np.clip(np.arange(x_int - 2, x_int + size + 4), 0, width - 1)
    patch = reference[np.ix_(rows, cols)].astype(np.int64)

    # Full samples G, H (right) and M (below)
    full = patch[2:2 + size, 2:2 + size]
    if x_frac == 0 and y_frac == 0:
        return full.copy()
    right = patch[2:2 + size, 3:3 + size]
    below = patch[3:3 + size, 2:2 + size]

    # Half samples b, s (horizontal), h, m (vertical) and j (centre)
    horizontal = _six_tap(patch, axis=1)[:, :size + 1]
    vertical = _six_tap(patch, axis=0)[:size + 1, :]
    centre = _six_tap(horizontal, axis=0)[:size, :size]
    b = np.clip((horizontal[2:2 + size, :size] + 16) >> 5, 0, 255)
    s = np.clip((horizontal[3:3 + size, :size] + 16) >> 5, 0, 255)
    h = np.clip((vertical[:size, 2:2 + size] + 16) >> 5, 0, 255)
    m = np.clip((vertical[:size, 3:3 + size] + 16) >> 5, 0, 255)
    j = np.clip((centre + 512) >> 10, 0, 255)

    samples = {
        (0, 1): (full, h), (0, 2): (h,), (0, 3): (below, h),
        (1, 0): (full, b), (1, 1): (b, h), (1, 2): (h, j), (1, 3): (h, s),
        (2, 0): (b,), (2, 1): (b, j), (2, 2): (j,), (2, 3): (j, s),
        (3, 0): (right, b), (3, 1): (b, m), (3, 2): (j, m), (3, 3): (m, s),
    }[(x_frac, y_frac)]
    if len(samples) == 1:
        return samples[0]
    return (samples[0] + samples[1] + 1) >> 1


def chroma_prediction_inter(reference, x0, y0, vector, size=8):
    """Eighth-sample prediction of one chroma component at chroma position (x0, y0)"""
    height, width = reference.shape
    x_int, x_frac = x0 + (vector[0] >> 3), vector[0] & 7
    y_int, y_frac = y0 + (vector[1] >> 3), vector[1] & 7
    rows = np.clip(np.arange(y_int, y_int + size + 1), 0, height - 1)
    cols = np.clip(np.arange(x_int, x_int + size + 1), 0, width - 1)
    patch = reference[np.ix_(rows, cols)].astype(np.int64)
    a = patch[:size, :size]
    b = patch[:size, 1:]
    c = patch[1:, :size]
    d = patch[1:, 1:]
    return ((8 - x_frac) * (8 - y_frac) * a + x_frac * (8 - y_frac) * b + (8 - x_frac) * y_frac * c
            + x_frac * y_frac * d + 32) >> 6
