"""Integer transform, quantization and reconstruction of ITU-T H.264 for the transform unit tests.

The forward side follows the encoder rules of the encoder block specification (forward core
transform, multiplier table, rounding of 1/3 intra and 1/6 inter, level clamp). The inverse side
follows the decoding process of ITU-T Recommendation H.264, clauses 8.5.6 to 8.5.12, with flat
scaling matrices.
"""

LEVEL_LIMIT = 2063

# Forward multipliers by QP % 6 for positions (0,0)-class, (1,1)-class and the others
MF = [
    (13107, 5243, 8066),
    (11916, 4660, 7490),
    (10082, 4194, 6554),
    (9362, 3647, 5825),
    (8192, 3355, 5243),
    (7282, 2893, 4559),
]

# normAdjust4x4 values v of clause 8.5.9, by QP % 6 and the same three classes
NORM = [
    (10, 16, 13),
    (11, 18, 14),
    (13, 20, 16),
    (14, 23, 18),
    (16, 25, 20),
    (18, 29, 23),
]

FLAT_WEIGHT = 16

# QPc as a function of qPI (Table 8-15)
CHROMA_QP = list(range(30)) + [29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36, 36, 37, 37, 37, 38, 38,
                               38, 39, 39, 39, 39]

# Zig-zag scan (Table 8-13): scan index to (row i, column j)
ZIGZAG = [(0, 0), (0, 1), (1, 0), (2, 0), (1, 1), (0, 2), (0, 3), (1, 2), (2, 1), (3, 0), (3, 1),
          (2, 2), (1, 3), (2, 3), (3, 2), (3, 3)]

CORE = [[1, 1, 1, 1], [2, 1, -1, -2], [1, -1, -1, 1], [1, -2, 2, -1]]
HADAMARD = [[1, 1, 1, 1], [1, 1, -1, -1], [1, -1, -1, 1], [1, -1, 1, -1]]
HADAMARD2 = [[1, 1], [1, -1]]

# Pass kinds, as numbered in the encoder package
TQ_I4, TQ_INTER_LUMA, TQ_I16_LUMA, TQ_INTRA_CHROMA, TQ_INTER_CHROMA = range(5)
INTRA_KINDS = (TQ_I4, TQ_I16_LUMA, TQ_INTRA_CHROMA)
CHROMA_KINDS = (TQ_INTRA_CHROMA, TQ_INTER_CHROMA)

# Coefficient buffer rows
ROW_LUMA, ROW_LUMA_DC, ROW_CB, ROW_CR, ROW_CHROMA_DC = 1, 17, 18, 22, 26


def matmul(a, b):
    return [[sum(a[i][k] * b[k][j] for k in range(len(b))) for j in range(len(b[0]))]
            for i in range(len(a))]


def transpose(a):
    return [list(row) for row in zip(*a)]


def as_matrix(values):
    return [list(values[4 * i:4 * i + 4]) for i in range(4)]


def position_class(i, j):
    if i % 2 == 0 and j % 2 == 0:
        return 0
    if i % 2 == 1 and j % 2 == 1:
        return 1
    return 2


def sign(value):
    return -1 if value < 0 else 1


def chroma_qp(qp, offset):
    return CHROMA_QP[min(max(qp + offset, 0), 51)]


def quantize(value, multiplier, qbits, divisor):
    """Level of one coefficient: sign(c) * min(2063, (|c| * MF + floor(2^qbits / R)) >> qbits)."""
    magnitude = (abs(value) * multiplier + (1 << qbits) // divisor) >> qbits
    return sign(value) * min(LEVEL_LIMIT, magnitude)


def forward(residual):
    """Forward core transform of a 4x4 residual given in raster order."""
    return matmul(matmul(CORE, as_matrix(residual)), transpose(CORE))


def quantize_block(coefficients, qp, intra, skip_dc):
    divisor = 3 if intra else 6
    qbits = 15 + qp // 6
    levels = [[0] * 4 for _ in range(4)]
    for i in range(4):
        for j in range(4):
            if skip_dc and i == 0 and j == 0:
                continue
            multiplier = MF[qp % 6][position_class(i, j)]
            levels[i][j] = quantize(coefficients[i][j], multiplier, qbits, divisor)
    return levels


def level_scale(qp, i, j):
    return FLAT_WEIGHT * NORM[qp % 6][position_class(i, j)]


def scale_block(levels, qp, dc=None):
    """Clause 8.5.12.1: scaling of a 4x4 block, with the DC value already scaled when given."""
    d = [[0] * 4 for _ in range(4)]
    for i in range(4):
        for j in range(4):
            if dc is not None and i == 0 and j == 0:
                d[0][0] = dc
            elif qp >= 24:
                d[i][j] = (levels[i][j] * level_scale(qp, i, j)) << (qp // 6 - 4)
            else:
                d[i][j] = (levels[i][j] * level_scale(qp, i, j) + (1 << (3 - qp // 6))) >> (4 - qp // 6)
    return d


def inverse_core(d):
    """Clause 8.5.12.2: rows, then columns, then (h + 32) >> 6."""
    f = [[0] * 4 for _ in range(4)]
    for i in range(4):
        e0 = d[i][0] + d[i][2]
        e1 = d[i][0] - d[i][2]
        e2 = (d[i][1] >> 1) - d[i][3]
        e3 = d[i][1] + (d[i][3] >> 1)
        f[i] = [e0 + e3, e1 + e2, e1 - e2, e0 - e3]
    h = [[0] * 4 for _ in range(4)]
    for j in range(4):
        g0 = f[0][j] + f[2][j]
        g1 = f[0][j] - f[2][j]
        g2 = (f[1][j] >> 1) - f[3][j]
        g3 = f[1][j] + (f[3][j] >> 1)
        h[0][j] = g0 + g3
        h[1][j] = g1 + g2
        h[2][j] = g1 - g2
        h[3][j] = g0 - g3
    return [[(h[i][j] + 32) >> 6 for j in range(4)] for i in range(4)]


def reconstruct(residual_matrix, pred):
    return [min(255, max(0, pred[4 * i + j] + residual_matrix[i][j])) for i in range(4) for j in range(4)]


def scan(levels):
    return [levels[i][j] for i, j in ZIGZAG]


def luma_block_position(block):
    """Clause 6.4.3: the column and row, in 4x4 blocks, of luma4x4BlkIdx."""
    x = (block >> 2 & 1) * 2 + (block & 1)
    y = (block >> 3 & 1) * 2 + (block >> 1 & 1)
    return x, y


def luma_dc(dc_coefficients, qp):
    """Forward Hadamard, halving and quantization of the I16x16 DC, then its decoding (8.5.10)."""
    halved = [[sign(v) * (abs(v) >> 1) for v in row]
              for row in matmul(matmul(HADAMARD, dc_coefficients), HADAMARD)]
    qbits = 15 + qp // 6
    levels = [[quantize(v, MF[qp % 6][0], qbits + 1, 3) for v in row] for row in halved]
    f = matmul(matmul(HADAMARD, levels), HADAMARD)
    scale = level_scale(qp, 0, 0)
    if qp >= 36:
        dc = [[(v * scale) << (qp // 6 - 6) for v in row] for row in f]
    else:
        dc = [[(v * scale + (1 << (5 - qp // 6))) >> (6 - qp // 6) for v in row] for row in f]
    return levels, dc


def chroma_dc(dc_coefficients, qpc, intra):
    """Forward 2x2 transform and quantization of one chroma DC, then its decoding (8.5.11)."""
    transformed = matmul(matmul(HADAMARD2, dc_coefficients), HADAMARD2)
    qbits = 15 + qpc // 6
    divisor = 3 if intra else 6
    levels = [[quantize(v, MF[qpc % 6][0], qbits + 1, divisor) for v in row] for row in transformed]
    f = matmul(matmul(HADAMARD2, levels), HADAMARD2)
    scale = level_scale(qpc, 0, 0)
    dc = [[((v * scale) << (qpc // 6)) >> 5 for v in row] for row in f]
    return levels, dc


def count(levels):
    return sum(1 for v in levels if v != 0)


def run_pass(kind, blocks, qp, chroma_offset):
    """Levels and reconstruction of one pass.

    blocks is a list of (block number, residual, prediction), residual and prediction in raster
    order. Returns the coefficient buffer rows as {row: (scan-order levels, count)} and the
    reconstruction as {block: samples}.
    """
    intra = kind in INTRA_KINDS
    chroma = kind in CHROMA_KINDS
    block_qp = chroma_qp(qp, chroma_offset) if chroma else qp
    with_dc = kind in (TQ_I16_LUMA,) + CHROMA_KINDS
    rows = {}
    recs = {}
    coefficients = {}
    levels = {}
    for block, residual, _ in blocks:
        coefficients[block] = forward(residual)
        levels[block] = quantize_block(coefficients[block], block_qp, intra, with_dc)
        if chroma:
            row = ROW_CB + block - 16
        else:
            row = ROW_LUMA + block
        scanned = scan(levels[block])
        rows[row] = (scanned, count(scanned))

    dc_values = {}
    if kind == TQ_I16_LUMA:
        matrix = [[0] * 4 for _ in range(4)]
        for block in range(16):
            x, y = luma_block_position(block)
            matrix[y][x] = coefficients[block][0][0]
        dc_levels, dc = luma_dc(matrix, block_qp)
        scanned = scan(dc_levels)
        rows[ROW_LUMA_DC] = (scanned, count(scanned))
        for block in range(16):
            x, y = luma_block_position(block)
            dc_values[block] = dc[y][x]
    elif chroma:
        row = []
        for component in range(2):
            first = 16 + 4 * component
            matrix = [[coefficients[first][0][0], coefficients[first + 1][0][0]],
                      [coefficients[first + 2][0][0], coefficients[first + 3][0][0]]]
            dc_levels, dc = chroma_dc(matrix, block_qp, intra)
            row += [dc_levels[0][0], dc_levels[0][1], dc_levels[1][0], dc_levels[1][1]]
            for index in range(4):
                dc_values[first + index] = dc[index // 2][index % 2]
        row += [0] * 8
        rows[ROW_CHROMA_DC] = (row, count(row))

    for block, _, pred in blocks:
        d = scale_block(levels[block], block_qp, dc_values.get(block))
        recs[block] = reconstruct(inverse_core(d), pred)
    return rows, recs
