# Pieces of the model against the standard's own formulas and examples

import numpy as np
import pytest

from encmodel import emulation_prevention, pack_side, se_bits, se_code, side_records, ue_code
from encmodel.cavlc import block_bound, residual_block
from encmodel.predict import chroma_prediction_inter, luma_prediction
from encmodel.tables import (CHROMA_QP, COEFF_TOKEN_CHROMA_DC, COEFF_TOKEN_NC0, COEFF_TOKEN_NC2, COEFF_TOKEN_NC4,
                             COEFF_TOKEN_NC8, LAMBDA, RUN_BEFORE, TOTAL_ZEROS, TOTAL_ZEROS_CHROMA_DC, ZIGZAG)
from encmodel.transform import inverse4x4, satd4


# Exp-Golomb codes

@pytest.mark.parametrize("value, code", [(0, "1"), (1, "010"), (2, "011"), (3, "00100"), (6, "00111"),
                                         (7, "0001000"), (14, "0001111"), (15, "000010000")])
def test_ue_codes(value, code):
    assert ue_code(value) == code


@pytest.mark.parametrize("value, code_num", [(0, 0), (1, 1), (-1, 2), (2, 3), (-2, 4), (3, 5), (-26, 52)])
def test_se_mapping(value, code_num):
    assert se_code(value) == ue_code(code_num)


def test_se_bits_formula():
    for value in range(-300, 301):
        k = 2 * value - 1 if value > 0 else -2 * value
        assert se_bits(value) == len(se_code(value)) == 2 * int(np.floor(np.log2(k + 1))) + 1


# Emulation prevention

@pytest.mark.parametrize("payload, expected", [
    ("000000", "00000300"), ("000001", "00000301"), ("000002", "00000302"), ("000003", "00000303"),
    ("000004", "000004"), ("0000000000", "00000300000300"), ("00000100000200", "000003010000030200"),
])
def test_emulation_prevention_examples(payload, expected):
    assert emulation_prevention(bytes.fromhex(payload)).hex() == expected


def test_emulation_prevention_random():
    rng = np.random.default_rng(3)
    for _ in range(200):
        payload = bytes(rng.choice([0, 0, 0, 1, 2, 3, 4, 255], size=int(rng.integers(1, 40))).tolist())
        escaped = emulation_prevention(payload)
        for index in range(len(escaped) - 2):
            window = escaped[index:index + 3]
            assert window[:2] != b"\x00\x00" or window[2] >= 3, escaped.hex()

        # Remove each 03 that follows two zeros and get the payload back
        restored, zeros = bytearray(), 0
        for byte in escaped:
            if zeros == 2 and byte == 3:
                zeros = 0
                continue
            restored.append(byte)
            zeros = zeros + 1 if byte == 0 else 0
        assert bytes(restored) == payload


# Inverse transform

def test_inverse_transform_matches_matrix_form():
    """With coefficients that are multiples of 4 every shift is exact, so the matrix product must agree"""
    inverse = np.array([[1, 1, 1, 0.5], [1, 0.5, -1, -1], [1, -0.5, -1, 1], [1, -1, 1, -0.5]])
    rng = np.random.default_rng(4)
    blocks = 4 * rng.integers(-500, 500, (200, 4, 4))
    expected = np.floor((inverse @ blocks @ inverse.T + 32) / 64).astype(np.int64)
    assert np.array_equal(inverse4x4(blocks), expected)


def test_inverse_transform_dc_gain():
    for value in range(-20, 21):
        block = np.zeros((4, 4), dtype=np.int64)
        block[0, 0] = 64 * value
        assert np.array_equal(inverse4x4(block), np.full((4, 4), value))


def test_satd_of_impulse_and_flat_blocks():
    for value in (-9, 1, 7, 100):
        flat = np.full((4, 4), value)
        impulse = np.zeros((4, 4), dtype=np.int64)
        impulse[2, 1] = value
        assert satd4(flat) == 8 * abs(value)
        assert satd4(impulse) == 8 * abs(value)


# Interpolation, written sample by sample from the standard's named positions

def _clip(value):
    return min(255, max(0, value))


def _luma_sample(reference, x, y, fx, fy):
    height, width = reference.shape

    def full(dx, dy):
        return int(reference[min(max(y + dy, 0), height - 1), min(max(x + dx, 0), width - 1)])

    def tap(values):
        return values[0] - 5 * values[1] + 20 * values[2] + 20 * values[3] - 5 * values[4] + values[5]

    def b1(dy):
        return tap([full(dx, dy) for dx in range(-2, 4)])

    def h1(dx):
        return tap([full(dx, dy) for dy in range(-2, 4)])

    g_, h_, m_ = full(0, 0), full(1, 0), full(0, 1)
    b = _clip((b1(0) + 16) >> 5)
    h = _clip((h1(0) + 16) >> 5)
    s = _clip((b1(1) + 16) >> 5)
    m = _clip((h1(1) + 16) >> 5)
    j = _clip((tap([b1(dy) for dy in range(-2, 4)]) + 512) >> 10)
    table = {
        (0, 0): g_, (0, 1): (g_ + h + 1) >> 1, (0, 2): h, (0, 3): (m_ + h + 1) >> 1,
        (1, 0): (g_ + b + 1) >> 1, (1, 1): (b + h + 1) >> 1, (1, 2): (h + j + 1) >> 1, (1, 3): (h + s + 1) >> 1,
        (2, 0): b, (2, 1): (b + j + 1) >> 1, (2, 2): j, (2, 3): (j + s + 1) >> 1,
        (3, 0): (h_ + b + 1) >> 1, (3, 1): (b + m + 1) >> 1, (3, 2): (j + m + 1) >> 1, (3, 3): (m + s + 1) >> 1,
    }
    return table[(fx, fy)]


@pytest.mark.parametrize("fx", range(4))
@pytest.mark.parametrize("fy", range(4))
def test_luma_interpolation_phase(fx, fy):
    rng = np.random.default_rng(10 + 4 * fy + fx)
    reference = rng.integers(0, 256, (32, 48)).astype(np.int64)
    for x0, y0, full_x, full_y in ((16, 16, 1, -2), (0, 0, -3, -5), (32, 16, 3, 4)):
        vector = (4 * full_x + fx, 4 * full_y + fy)
        block = luma_prediction(reference, x0, y0, vector)
        expected = [[_luma_sample(reference, x0 + full_x + x, y0 + full_y + y, fx, fy) for x in range(16)]
                    for y in range(16)]
        assert np.array_equal(block, expected)


def test_chroma_interpolation():
    rng = np.random.default_rng(20)
    reference = rng.integers(0, 256, (16, 24)).astype(np.int64)
    height, width = reference.shape
    for vector in ((0, 0), (3, 5), (-13, 7), (30, -41), (-70, 60)):
        block = chroma_prediction_inter(reference, 8, 8, vector)
        for y in range(8):
            for x in range(8):
                xi, yi = 8 + x + (vector[0] >> 3), 8 + y + (vector[1] >> 3)
                fx, fy = vector[0] & 7, vector[1] & 7

                def sample(dx, dy):
                    return int(reference[min(max(yi + dy, 0), height - 1), min(max(xi + dx, 0), width - 1)])

                value = ((8 - fx) * (8 - fy) * sample(0, 0) + fx * (8 - fy) * sample(1, 0)
                         + (8 - fx) * fy * sample(0, 1) + fx * fy * sample(1, 1) + 32) >> 6
                assert block[y, x] == value


# CAVLC tables and blocks

def _prefix_free(codes):
    codes = [code for code in codes if code is not None]
    for a in codes:
        for b in codes:
            if a is not b and b.startswith(a):
                return False
    return sum(2.0 ** -len(code) for code in codes) <= 1.0


@pytest.mark.parametrize("table", [COEFF_TOKEN_NC0, COEFF_TOKEN_NC2, COEFF_TOKEN_NC4, COEFF_TOKEN_NC8,
                                   COEFF_TOKEN_CHROMA_DC])
def test_coeff_token_table_shape(table):
    for total, row in enumerate(table):
        assert len(row) == min(total, 3) + 1
    assert _prefix_free([code for row in table for code in row])


def test_zero_and_run_tables_prefix_free():
    for table in TOTAL_ZEROS[1:] + TOTAL_ZEROS_CHROMA_DC[1:] + RUN_BEFORE[1:]:
        assert _prefix_free(table)
    for total in range(1, 16):
        assert len(TOTAL_ZEROS[total]) == 17 - total
    for total in range(1, 4):
        assert len(TOTAL_ZEROS_CHROMA_DC[total]) == 5 - total


def test_cavlc_worked_example():
    """The usual textbook block: 0 3 -1 0 / 0 -1 1 0 / 1 0 0 0 / 0 0 0 0 with nC 0"""
    block = np.array([[0, 3, -1, 0], [0, -1, 1, 0], [1, 0, 0, 0], [0, 0, 0, 0]])
    bits, total = residual_block(block.ravel()[ZIGZAG], 0)
    assert total == 5
    assert bits == "000010001110010111101101"


def test_level_clamp_fits_prefix_15():
    """2,063 fits level_prefix 15 at suffix lengths 0 and 1 without the first-level adjustment; 2,064 does not"""
    for nc in (0, 8):
        residual_block(np.array([2063, 1, 1, 1] + [0] * 12), nc)
        residual_block(np.array([-2063] * 11 + [1, 1, 1] + [0] * 2), nc)
        residual_block(np.array([-2063] * 11 + [0] * 5), nc)
        residual_block(np.array([2063] + [2] * 10 + [0] * 5), nc)
    with pytest.raises(AssertionError):
        residual_block(np.array([2064, 1, 1, 1] + [0] * 12), 0)
    with pytest.raises(AssertionError):
        residual_block(np.array([2064] + [2] * 10 + [0] * 5), 0)


def test_block_bound_covers_coded_bits():
    rng = np.random.default_rng(30)
    for _ in range(3000):
        size = int(rng.choice([4, 15, 16]))
        count = int(rng.integers(1, size + 1))
        magnitudes = rng.choice([1, 1, 2, 3, 5, 17, 200, 2063], size=count)
        levels = np.zeros(size, dtype=np.int64)
        levels[rng.choice(size, count, replace=False)] = magnitudes * rng.choice([-1, 1], count)
        for nc in ([-1] if size == 4 else [0, 2, 5, 9]):
            bits, _ = residual_block(levels, nc)
            assert len(bits) <= block_bound(levels), (levels.tolist(), nc)


# Constant tables

def test_chroma_qp_table():
    assert [CHROMA_QP[q] for q in (0, 29, 30, 34, 35, 39, 40, 45, 46, 50, 51)] == [0, 29, 29, 32, 33, 35, 36, 38,
                                                                                   38, 39, 39]


def test_lambda_examples():
    assert LAMBDA[0] == 1 and LAMBDA[12] == 1 and LAMBDA[26] == 5 and LAMBDA[51] == 83
    assert all(a <= b for a, b in zip(LAMBDA, LAMBDA[1:]))


def test_side_record_layout():
    records = side_records(2)
    records[0] = (-2, 300, -128, 3, 0)
    records[1] = (127, -96, 127, 1, 0)
    data = pack_side(records)
    assert data.hex() == "feff2c0180030000" + "7f00a0ff7f010000"
