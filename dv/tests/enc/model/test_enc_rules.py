# Worked decision rules of the specification on the model

import numpy as np
import pytest

from encmodel import FLAG_CANDIDATE, I16X16, P_FRAME, P_SKIP, encode_frame, side_records
from encmodel.cavlc import block_bound
from encmodel.encoder import wrap_qp_delta
from encmodel.tables import LAMBDA
from scenes import regs


def flat(width, height, value=128):
    return np.full((height, width), value, dtype=np.uint8), np.full((height // 2, width), 128, dtype=np.uint8)


@pytest.mark.parametrize("qp", [0, 20, 26, 51])
def test_flat_intra_ties_go_to_the_lowest_mode(qp):
    """Every prediction of a flat frame is exact, so J is the rate term alone and ties decide"""
    frame = encode_frame(*flat(32, 32), regs(width=32, height=32, qp=qp))
    lam = LAMBDA[qp]
    assert all(mb.kind == I16X16 and mb.cost == 4 * lam for mb in frame.mbs)

    # MB 0 has DC alone, MB 1 has horizontal, MB 2 vertical, MB 3 all four
    assert [mb.i16_mode for mb in frame.mbs] == [2, 1, 0, 0]
    assert [mb.chroma_mode for mb in frame.mbs] == [0, 0, 0, 0]
    assert frame.done.cost == 16 * lam


def test_flat_p_frame_codes_skip_at_the_rate_of_a_zero_mvd():
    planes = flat(48, 32)
    first = encode_frame(*planes, regs(width=48, height=32, qp=26))
    side = side_records(6)
    side["flags"] = FLAG_CANDIDATE
    side["mv_x"] = 4
    second = encode_frame(*planes, regs(frame_type=P_FRAME, frame_num=1, width=48, height=32, qp=26,
                                        side_enable=True),
                          side=side, ref=(first.rec_y, first.rec_uv))
    lam = LAMBDA[26]
    assert all(mb.kind == P_SKIP and mb.vector == (0, 0) and mb.cost == 3 * lam for mb in second.mbs)
    assert second.done.skip == 6 and second.done.cost == 18 * lam and second.dropped == 0


def test_intra_penalty_is_added_in_p_frames_only():
    planes = flat(16, 16)
    first = encode_frame(*planes, regs(width=16, height=16, qp=30, intra_penalty=1000))
    side = side_records(1)
    side["flags"] = 2
    second = encode_frame(*planes, regs(frame_type=P_FRAME, frame_num=1, width=16, height=16, qp=30,
                                        intra_penalty=1000, side_enable=True),
                          side=side, ref=(first.rec_y, first.rec_uv))
    assert first.mbs[0].cost == 4 * LAMBDA[30]
    assert second.mbs[0].kind == I16X16 and second.mbs[0].cost == 4 * LAMBDA[30] + 1000


def test_out_of_reach_candidates_are_counted():
    planes = flat(64, 16)
    first = encode_frame(*planes, regs(width=64, height=16, qp=26))
    side = side_records(4)
    side["flags"] = FLAG_CANDIDATE
    side["mv_x"] = [127, 128, -129, 0]
    side["mv_y"] = [95, 0, -96, -97]
    second = encode_frame(*planes, regs(frame_type=P_FRAME, frame_num=1, width=64, height=16, qp=26,
                                        side_enable=True),
                          side=side, ref=(first.rec_y, first.rec_uv))
    assert second.dropped == 3


@pytest.mark.parametrize("current, predicted, delta", [(51, 0, -1), (0, 51, 1), (26, 0, 26 - 52), (25, 0, 25),
                                                       (0, 26, -26), (40, 14, -26), (10, 10, 0)])
def test_qp_delta_wraps(current, predicted, delta):
    assert wrap_qp_delta(current - predicted) == delta
    assert (predicted + delta + 52) % 52 == current


@pytest.mark.parametrize("levels, bits", [
    ([0] * 16, 6),
    ([1] + [0] * 15, 38 + 2 + 2),
    ([5, -5] + [0] * 14, 38 + 4 + 10 + 10),
    ([2063] + [0] * 3, 38 + 2 + 28),
    ([1] * 16, 38 + 32 + 16 * 2),
    ([1, 9] + [0] * 14, 38 + 4 + 3 + 19),
])
def test_block_bound_examples(levels, bits):
    assert block_bound(np.array(levels)) == bits


def test_bit_limit_assertion_is_live(monkeypatch):
    """Without the I_PCM fallback, noise at QP 0 must trip the model's own 3,200-bit check"""
    import encmodel.encoder

    monkeypatch.setattr(encmodel.encoder, "block_bound", lambda levels: 0)
    rng = np.random.default_rng(2)
    luma = rng.integers(0, 256, (16, 16), dtype=np.uint8)
    chroma = rng.integers(0, 256, (8, 16), dtype=np.uint8)
    with pytest.raises(AssertionError, match="bits"):
        encode_frame(luma, chroma, regs(width=16, height=16, qp=0))
