# Worked rules of the specification on the model

import numpy as np
import pytest

from hdrmodel import (RECIP, Curves, Frame, Globals, channel_map, curve_interp, run_frame, tone_inputs, tone_map,
                      tone_segment)

FLAT = 2048


def curves_with(**changes):
    values = {"weight": np.full(17, 256), "ghost": np.full(17, 4095), "tone": identity_tone(),
              "sigma": np.full(33, 16), "inv_sigma": np.full(33, 4096), "motion": np.full(17, 64)}
    values.update(changes)
    return Curves(**values)


def identity_tone():
    """Tone knots that give cur equal to the linear value below 2,048"""
    return np.minimum(tone_inputs(), 4095)


def single(e0, globals_=None, curves=None, ref=None, **frame):
    height, width = np.shape(e0)
    return run_frame(Frame(width=width, height=height, **frame), globals_ or Globals(), curves or curves_with(),
                     np.asarray(e0), ref=ref)


# Tone segments

@pytest.mark.parametrize("x, segment, fraction", [
    (0, 0, 0), (1, 0, 64), (3, 0, 192), (4, 1, 0), (5, 2, 0), (6, 3, 0), (7, 4, 0), (8, 5, 0), (9, 5, 128),
    (10, 6, 0), (1024, 33, 0), (1025, 33, 1), (1279, 33, 255), (2048, 37, 0), (2049, 37, 0), (2050, 37, 1),
    ((1 << 20) - 1, 72, 255), (1 << 19, 69, 0),
])
def test_tone_segment_examples(x, segment, fraction):
    index, frac = tone_segment(np.array([x]))
    assert (int(index[0]), int(frac[0])) == (segment, fraction)


def test_tone_segment_widths():
    index, _ = tone_segment(np.arange(1 << 20))
    widths = np.bincount(index, minlength=73)
    expected = [4] + [1 << (p - 2) for p in range(2, 20) for _ in range(4)]
    assert widths.tolist() == expected


def test_tone_interpolation_rounds_down_on_negative_steps():
    knots = np.zeros(74, dtype=np.int64)
    knots[5], knots[6] = 100, 50
    assert int(tone_map(knots, np.array([9]))[0]) == 75
    knots[5], knots[6] = 100, 103
    assert int(tone_map(knots, np.array([9]))[0]) == 102


def test_identity_tone_below_2048():
    x = np.arange(2048)
    assert np.array_equal(tone_map(identity_tone(), x), x)


# Curve interpolation

def test_curve_interpolation_examples():
    knots17 = np.zeros(17, dtype=np.int64)
    knots17[3], knots17[4] = 100, 103
    assert int(curve_interp(knots17, np.array([3 * 256 + 128]))[0]) == 102
    assert int(curve_interp(knots17, np.array([3 * 256 + 42]))[0]) == 100
    knots33 = np.zeros(33, dtype=np.int64)
    knots33[20], knots33[21] = 40, 41
    assert int(curve_interp(knots33, np.array([20 * 128 + 64]))[0]) == 41
    assert int(curve_interp(knots33, np.array([4095]))[0]) == 0


def test_curves_stored_after_clamp():
    curves = curves_with(weight=np.full(17, 0x3FF), motion=np.full(17, 100), ghost=np.full(17, 0x1ABC),
                         inv_sigma=np.full(33, 0x12345))
    assert curves.weight.max() == 256 and curves.motion.max() == 64
    assert curves.ghost[0] == 0xABC and curves.inv_sigma[0] == 0x2345


# Colour channels

@pytest.mark.parametrize("cfa, first_row", [(0, [0, 1]), (1, [1, 0]), (2, [2, 3]), (3, [3, 2])])
def test_cfa_phase(cfa, first_row):
    channels = channel_map(4, 2, cfa)
    assert channels[0, :2].tolist() == first_row
    assert channels[1, :2].tolist() == [c ^ 2 for c in first_row]


def test_black_level_per_channel_and_high_bits_ignored():
    raw = np.full((8, 16), 500, dtype=np.int64) | 0xF000
    result = single(raw, Globals(black=(10, 20, 30, 600)), cfa=3)
    assert result.linear[0, 0] == 0 and result.linear[0, 1] == 470 and result.linear[1, 0] == 480
    assert result.linear[1, 1] == 490


# Merge rules

def merge_pair(e0_raw, e1_raw, ratio, globals_, curves):
    e0 = np.full((8, 16), e0_raw)
    e1 = np.full((8, 16), e1_raw)
    frame = Frame(width=16, height=8, exposures=2, e1_ratio=ratio)
    return run_frame(frame, globals_, curves, e0, e1)


def test_hdr1_saturated_highlight_skips_ghost():
    globals_ = Globals(black=(64, 64, 64, 64), sat_level=4000)
    curves = curves_with(ghost=np.full(17, 100))
    result = merge_pair(4095, 64 + 750, 0x800, globals_, curves)
    assert np.all(result.weights[0] == 0)
    assert np.all(result.linear == 6000)


def test_ghost_takes_longer_exposure():
    globals_ = Globals(black=(64, 64, 64, 64), sat_level=4000)
    curves = curves_with(ghost=np.full(17, 100), weight=np.full(17, 128))
    result = merge_pair(64 + 1000, 64 + 50, 0x800, globals_, curves)
    assert np.all(result.weights[0] == 256) and np.all(result.linear == 1000)


def test_weight_blend_without_ghost():
    globals_ = Globals(black=(64, 64, 64, 64), sat_level=4000)
    curves = curves_with(weight=np.full(17, 128))
    result = merge_pair(64 + 1000, 64 + 50, 0x800, globals_, curves)
    assert np.all(result.weights[0] == 128) and np.all(result.linear == 700)


@pytest.mark.parametrize("ghost, weight", [(600, 128), (599, 256)])
def test_ghost_threshold_is_strict(ghost, weight):
    globals_ = Globals(sat_level=4000)
    curves = curves_with(ghost=np.full(17, ghost), weight=np.full(17, 128))
    result = merge_pair(1000, 50, 0x800, globals_, curves)
    assert np.all(result.weights[0] == weight)
    assert np.all(result.ghost_listed)


def test_saturation_is_raw_at_or_above_level():
    globals_ = Globals(black=(100, 100, 100, 100), sat_level=3000)
    curves = curves_with(weight=np.full(17, 256))
    at = merge_pair(3000, 100 + 725, 0x400, globals_, curves)
    below = merge_pair(2999, 100 + 725, 0x400, globals_, curves)
    assert np.all(at.linear == 2900) and np.all(below.linear == 2899)


def test_second_stage_uses_e1_flag_and_ratio():
    globals_ = Globals(sat_level=4000)
    curves = curves_with(ghost=np.full(17, 50), weight=np.zeros(17, dtype=np.int64))
    shape = (8, 16)
    frame = Frame(width=16, height=8, exposures=3, e1_ratio=0x400, e2_ratio=0x1000)

    def merged(e2, e1=1500):
        return run_frame(frame, globals_, curves, np.full(shape, 4095), np.full(shape, e1), np.full(shape, e2))

    # E0 clipped, E1 clean, E2 moved: stage 2 ghost keeps the stage 1 value
    result = merged(10)
    assert np.all(result.weights[0] == 0) and np.all(result.weights[1] == 256)
    assert np.all(result.linear == 6000)

    # Threshold scales with E1's ratio: 50 codes of E1 are 200 E0 units
    assert np.all(merged(363).linear == 5808)
    assert np.all(merged(362).linear == 6000)

    # E1 clipped too: E2 alone
    result = merged(1000, e1=4001)
    assert np.all(result.weights[1] == 0) and np.all(result.linear == 16000)


# Window mirrors and sigma filter

def test_mirror_taps_at_smallest_frame():
    rng = np.random.default_rng(16)
    cur = rng.integers(0, 2048, size=(8, 16))
    curves = curves_with(sigma=np.full(33, 4095))
    result = single(cur, Globals(sigma_k=0xFF), curves)
    assert np.array_equal(result.cur, cur)
    mirror_rows = {0: (2, 0, 2), 1: (1, 1, 3), 2: (0, 2, 4), 3: (1, 3, 5), 4: (2, 4, 6), 5: (3, 5, 7),
                   6: (4, 6, 6), 7: (5, 7, 5)}
    mirror_cols = {0: (2, 0, 2), 1: (1, 1, 3), 13: (11, 13, 15), 14: (12, 14, 14), 15: (13, 15, 13)}
    for x in range(2, 13):
        mirror_cols[x] = (x - 2, x, x + 2)
    for y, rows in mirror_rows.items():
        for x, cols in mirror_cols.items():
            total = sum(int(cur[r, c]) for r in rows for c in cols)
            expected = (total * 3641 + 16384) >> 15
            assert result.count[y, x] == 9 and result.out[y, x] == expected, (x, y)


@pytest.mark.parametrize("offset, count", [(100, 9), (101, 8)])
def test_sigma_threshold_is_not_rounded(offset, count):
    sigma = np.full(33, 100)
    sigma[11] = 104
    centre = 10 * 128 + 15
    cur = np.full((8, 16), centre)
    cur[4, 8] = centre + offset
    result = single(cur, Globals(sigma_k=0xFF), curves_with(sigma=sigma))
    assert result.count[4, 6] == count


def test_recip_table():
    assert RECIP[1:].tolist() == [32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096, 3641]


# Reference and blend

def test_reference_off_gives_filtered_value():
    rng = np.random.default_rng(4)
    cur = rng.integers(0, 2048, size=(8, 16))
    result = single(cur, Globals(sigma_k=0x30), curves_with(motion=np.zeros(17, dtype=np.int64)),
                    ref=np.full((8, 16), 4095))
    assert np.all(result.alpha == 64) and np.array_equal(result.out, result.sf)
    assert np.all(result.ref == 0)


def test_reference_blend():
    cur = np.full((8, 16), 1000)
    ref = np.full((8, 16), 800)
    still = single(cur, curves=curves_with(motion=np.zeros(17, dtype=np.int64)), ref=ref, ref_enable=True)
    assert np.all(still.out == 800)
    half = single(cur, curves=curves_with(motion=np.full(17, 32)), ref=ref, ref_enable=True)
    assert np.all(half.out == 900)
    quarter = single(cur, curves=curves_with(motion=np.full(17, 16)), ref=np.full((8, 16), 1003), ref_enable=True)
    assert np.all(quarter.out == 1003 + ((16 * -3 + 32) >> 6))


@pytest.mark.parametrize("motion_knots, listed", [(np.full(17, 20), False), (np.arange(17) * 4, False),
                                                  (np.minimum(np.arange(17) * 64, 64), True)])
def test_motion_listing_band(motion_knots, listed):
    cur = np.full((8, 16), 1000)
    ref = np.full((8, 16), 1100)
    result = single(cur, curves=curves_with(motion=motion_knots, inv_sigma=np.full(33, 64)), ref=ref,
                    ref_enable=True)
    assert result.motion[4, 8] == 225
    assert bool(result.listed[4, 8]) is listed


# Statistics record

def test_statistics_record():
    e0 = np.full((8, 16), 100)
    e0[0, :5] = 4000
    e1 = np.full((8, 16), 300)
    e1[1, :3] = 20
    frame = Frame(width=16, height=8, exposures=2, e1_ratio=0x100, frame_id=0x1ABCD)
    result = run_frame(frame, Globals(sat_level=4000, dark_level=20), curves_with(), e0, e1)
    record = result.stats_fields()
    assert len(result.stats) == 272
    assert record["frame_id"] == 0xABCD and record["saturated"] == 5 and record["dark"] == 3
    assert record["pixels"] == 128 and int(record["bins"].sum()) == 128
    assert np.array_equal(record["bins"], np.bincount(result.out.ravel() >> 6, minlength=64))
